// Downstream transmit selection

module gep_dss_tx
  import gep_pkg::*;
#(
    parameter type tx_beat_t = gep_tx_beat_t,
    parameter int unsigned STAMP_TQ = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             core_ready,
    input logic      [31:0] now_tq,
    input gep_phase_t       now_phase,
    input logic             now_loaded,

    input  tx_beat_t mpcp_beat,
    input  logic     mpcp_valid,
    output logic     mpcp_ready,
    input  tx_beat_t host_beat,
    input  logic     host_valid,
    output logic     host_ready,
    input  tx_beat_t data_beat,
    input  logic     data_valid,
    output logic     data_ready,

    output tx_beat_t mac_beat,
    output logic     mac_valid,
    input  logic     mac_ready,

    output gep_gate_late_t gate_late,
    output logic           late_evt,
    output gep_llid_t      late_llid,

    // Announcement state
    input  logic data_ok,
    output logic data_alone,
    output logic data_busy,
    output logic control_start
);

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_MPCP,
    TX_HOST,
    TX_DATA,
    TX_DISCARD
  } tx_sel_e;

  localparam gep_phase_t LastPhase = gep_phase_t'(CLOCKS_PER_TQ - 1);

  tx_sel_e        sel;
  logic    [31:0] slack;
  logic           late;
  logic           late_next;
  logic           late_q;
  logic           gate_first;
  logic           gate_hold;

  // Mark a GATE late once the time its DA would leave, its timestamp, is past the deadline
  assign slack = mpcp_beat.deadline - now_tq - 32'(STAMP_TQ);
  assign late  = mpcp_beat.has_deadline && (signed'(slack) < 0);

  // Judge the GATE for the next clock as well, so that the handshake waits on a flop
  assign late_next = mpcp_beat.has_deadline && (signed'(slack - 32'(now_phase == LastPhase)) < 0);

  // Withdraw a GATE's first beat once it could no longer leave by its deadline, and in the clock of
  // a load, when the judgement of the clock before is stale
  assign gate_hold = (sel == TX_MPCP) && gate_first && (late_q || now_loaded);

  always_comb begin
    mac_beat   = data_beat;
    mac_valid  = 1'b0;
    mpcp_ready = 1'b0;
    host_ready = 1'b0;
    data_ready = 1'b0;
    case (sel)
      TX_MPCP: begin
        mac_beat      = mpcp_beat;
        mac_beat.data = 1'b0;
        mac_valid     = mpcp_valid && !gate_hold;
        mpcp_ready    = mac_ready && !gate_hold;
      end
      TX_HOST: begin
        mac_beat      = host_beat;
        mac_beat.data = 1'b0;
        mac_valid     = host_valid;
        host_ready    = mac_ready;
      end
      TX_DATA: begin
        mac_beat      = data_beat;
        mac_beat.data = 1'b1;
        mac_valid     = data_valid;
        data_ready    = mac_ready;
      end
      TX_DISCARD: mpcp_ready = 1'b1;
      default: ;
    endcase
  end

  // Report a boundary at which only data is offered, and the start of a control frame. The
  // discard of a late GATE counts as a start, because data waits out its beats as well.
  assign data_alone = (sel == TX_IDLE) && core_ready && !mpcp_valid && !host_valid && data_valid;
  assign data_busy = (sel == TX_DATA);
  assign control_start = (mac_valid && mac_ready && mac_beat.beat.sof && (sel == TX_MPCP || sel == TX_HOST))
      || late_evt;

  // Choose the next frame's source at each boundary
  logic taken_eof;

  assign taken_eof = (sel == TX_MPCP && mpcp_valid && mpcp_ready && mpcp_beat.beat.eof)
      || (sel == TX_HOST && host_valid && mac_ready && host_beat.beat.eof)
      || (sel == TX_DATA && data_valid && mac_ready && data_beat.beat.eof)
      || (sel == TX_DISCARD && mpcp_valid && mpcp_beat.beat.eof);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel        <= TX_IDLE;
      gate_late  <= '0;
      late_evt   <= 1'b0;
      late_llid  <= '0;
      late_q     <= 1'b0;
      gate_first <= 1'b0;
    end else begin
      gate_late <= '0;
      late_evt  <= 1'b0;
      late_q    <= late_next;
      if (mpcp_valid && mpcp_ready) gate_first <= 1'b0;

      if (sel == TX_IDLE) begin
        if (!core_ready) begin
          sel <= TX_IDLE;
        end else if (mpcp_valid) begin
          if (late) begin
            sel             <= TX_DISCARD;
            gate_late.valid <= 1'b1;
            gate_late.slot  <= mpcp_beat.slot;
            gate_late.llid  <= mpcp_beat.llid;
            late_evt        <= 1'b1;
            late_llid       <= mpcp_beat.llid;
          end else begin
            sel        <= TX_MPCP;
            gate_first <= mpcp_beat.has_deadline;
          end
        end else if (host_valid) begin
          sel <= TX_HOST;
        end else if (data_valid && data_ok) begin
          sel <= TX_DATA;
        end
      end else if (gate_hold && late_q && mpcp_valid) begin
        // Discard a GATE that the MAC held past its deadline
        sel             <= TX_DISCARD;
        gate_first      <= 1'b0;
        gate_late.valid <= 1'b1;
        gate_late.slot  <= mpcp_beat.slot;
        gate_late.llid  <= mpcp_beat.llid;
        late_evt        <= 1'b1;
        late_llid       <= mpcp_beat.llid;
      end else if (taken_eof) begin
        sel <= TX_IDLE;
      end
    end
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check that sources start frames only at a boundary
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sel == TX_IDLE && mpcp_valid |-> mpcp_beat.beat.sof);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sel == TX_IDLE && host_valid |-> host_beat.beat.sof);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sel == TX_IDLE && data_valid |-> data_beat.beat.sof);

  // Check that the MAC sees held beats, but for the first beat of a GATE, which can be withdrawn
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) mac_valid && !mac_ready
      && !(sel == TX_MPCP && mac_beat.beat.sof && mac_beat.has_deadline) |=> mac_valid && $stable(
      mac_beat
  ));

  // Check that every GATE the MAC takes leaves by its deadline, and that every other one is counted
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) mac_valid && mac_ready && sel == TX_MPCP
      && mac_beat.beat.sof && mac_beat.has_deadline |-> signed'(mac_beat.deadline - now_tq - 32'(STAMP_TQ)) >= 0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sel != TX_DISCARD |=> sel != TX_DISCARD || late_evt);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) mac_valid |-> core_ready);

  // Check the source order at every frame boundary
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sel == TX_IDLE && core_ready && mpcp_valid
      |=> (sel == TX_MPCP && !$past(
      late
  )) || (sel == TX_DISCARD && $past(
      late
  )));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sel == TX_IDLE && core_ready && !mpcp_valid
      && host_valid |=> sel == TX_HOST);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) data_alone && data_ok |=> sel == TX_DATA);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) data_alone && !data_ok |=> sel == TX_IDLE);

  // Check that frames reach the MAC whole, one source at a time
  logic mac_in_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mac_in_frame <= 1'b0;
    else if (mac_valid && mac_ready) mac_in_frame <= !mac_beat.beat.eof;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(
      {mpcp_ready, host_ready, data_ready}
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) mac_valid |-> mac_beat.beat.sof == !mac_in_frame);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sel == TX_IDLE || sel == TX_DISCARD |-> !mac_in_frame);

  // Check that a GATE is withdrawn only before its first beat is taken
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) gate_first |-> sel == TX_MPCP && !mac_in_frame);

  // Check that only frames of the queues carry the data flag
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) mac_valid |-> mac_beat.data == (sel == TX_DATA));
`endif

endmodule
