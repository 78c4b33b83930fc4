// Transmit selection proof harness

module formal_dss_tx
  import gep_pkg::*;
(
    input logic clk,

    // Free inputs
    input logic                core_ready,
    input logic         [31:0] now_tq,
    input gep_phase_t          now_phase,
    input logic                now_loaded,
    input gep_tx_beat_t        mpcp_beat,
    input logic                mpcp_valid,
    input gep_tx_beat_t        host_beat,
    input logic                host_valid,
    input gep_tx_beat_t        data_beat,
    input logic                data_valid,
    input logic                mac_ready,
    input logic                data_ok
);

  // Reset in the first cycle only
  logic rst_n;
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  // Unit under proof

  logic           mpcp_ready;
  logic           host_ready;
  logic           data_ready;
  gep_tx_beat_t   mac_beat;
  logic           mac_valid;
  gep_gate_late_t gate_late;
  logic           late_evt;
  gep_llid_t      late_llid;
  logic           data_alone;
  logic           data_busy;
  logic           control_start;

  gep_dss_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_ready   (core_ready),
      .now_tq       (now_tq),
      .now_phase    (now_phase),
      .now_loaded   (now_loaded),
      .mpcp_beat    (mpcp_beat),
      .mpcp_valid   (mpcp_valid),
      .mpcp_ready   (mpcp_ready),
      .host_beat    (host_beat),
      .host_valid   (host_valid),
      .host_ready   (host_ready),
      .data_beat    (data_beat),
      .data_valid   (data_valid),
      .data_ready   (data_ready),
      .mac_beat     (mac_beat),
      .mac_valid    (mac_valid),
      .mac_ready    (mac_ready),
      .gate_late    (gate_late),
      .late_evt     (late_evt),
      .late_llid    (late_llid),
      .data_ok      (data_ok),
      .data_alone   (data_alone),
      .data_busy    (data_busy),
      .control_start(control_start)
  );

  // Sources hold a beat until it is taken, and start frames with sof
  logic         mpcp_stall;
  logic         host_stall;
  logic         data_stall;
  gep_tx_beat_t mpcp_held;
  gep_tx_beat_t host_held;
  gep_tx_beat_t data_held;
  logic         mpcp_in_frame;
  logic         host_in_frame;
  logic         data_in_frame;
  logic         core_last;

  always_ff @(posedge clk) begin
    mpcp_stall <= rst_n && mpcp_valid && !mpcp_ready;
    host_stall <= rst_n && host_valid && !host_ready;
    data_stall <= rst_n && data_valid && !data_ready;
    mpcp_held  <= mpcp_beat;
    host_held  <= host_beat;
    data_held  <= data_beat;
    core_last  <= core_ready;
    if (!rst_n) begin
      mpcp_in_frame <= 1'b0;
      host_in_frame <= 1'b0;
      data_in_frame <= 1'b0;
    end else begin
      if (mpcp_valid && mpcp_ready) mpcp_in_frame <= !mpcp_beat.beat.eof;
      if (host_valid && host_ready) host_in_frame <= !host_beat.beat.eof;
      if (data_valid && data_ready) data_in_frame <= !data_beat.beat.eof;
    end
  end

  initial begin
    mpcp_stall = 1'b0;
    host_stall = 1'b0;
    data_stall = 1'b0;
  end

  // Local time counts a TQ every five clocks, or holds any value in the clock that flags a load
  localparam int unsigned STAMP_TQ = 3;

  logic [31:0] now_last;
  gep_phase_t  phase_last;

  always_ff @(posedge clk) begin
    now_last   <= now_tq;
    phase_last <= now_phase;
  end

  always_comb begin
    assume (now_phase < 3'(CLOCKS_PER_TQ));
    if (rst_n && !now_loaded) begin
      if (phase_last == 3'(CLOCKS_PER_TQ - 1)) assume (now_tq == now_last + 1'b1 && now_phase == '0);
      else assume (now_tq == now_last && now_phase == phase_last + 1'b1);
    end
  end

  always_comb begin
    if (mpcp_stall) assume (mpcp_valid && mpcp_beat == mpcp_held);
    if (host_stall) assume (host_valid && host_beat == host_held);
    if (data_stall) assume (data_valid && data_beat == data_held);
    if (mpcp_valid) assume (mpcp_beat.beat.sof == !mpcp_in_frame);
    if (host_valid) assume (host_beat.beat.sof == !host_in_frame);
    if (data_valid) assume (data_beat.beat.sof == !data_in_frame);
    if (rst_n && core_last) assume (core_ready);
  end

  // Source codes of the selection register
  localparam logic [2:0] SEL_IDLE = 3'd0;
  localparam logic [2:0] SEL_MPCP = 3'd1;
  localparam logic [2:0] SEL_HOST = 3'd2;
  localparam logic [2:0] SEL_DATA = 3'd3;
  localparam logic [2:0] SEL_DISCARD = 3'd4;

  logic [2:0] sel;

  assign sel = 3'(u_tx.sel);

  // Remember the sources waiting at a frame boundary
  logic idle_last;
  logic mpcp_waiting;
  logic host_waiting;
  logic data_waiting;
  logic data_allowed;
  logic mpcp_late;

  always_ff @(posedge clk) begin
    idle_last    <= rst_n && core_ready && (sel == SEL_IDLE);
    mpcp_waiting <= mpcp_valid;
    host_waiting <= host_valid;
    data_waiting <= data_valid;
    data_allowed <= data_ok;
    mpcp_late    <= mpcp_beat.has_deadline && signed'(mpcp_beat.deadline - now_tq - STAMP_TQ) < 0;
  end

  initial idle_last = 1'b0;

  // An MPCPDU waiting at a boundary goes first, then host frames, then data that the announcement
  // allows
  always_ff @(posedge clk) begin
    if (rst_n && idle_last && mpcp_waiting)
      assert ((sel == SEL_MPCP && !mpcp_late) || (sel == SEL_DISCARD && mpcp_late));
    if (rst_n && idle_last && !mpcp_waiting && host_waiting) assert (sel == SEL_HOST);
    if (rst_n && idle_last && !mpcp_waiting && !host_waiting && data_waiting)
      assert (sel == (data_allowed ? SEL_DATA : SEL_IDLE));
  end

  // Frames reach the MAC whole, one source at a time
  logic mac_in_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) mac_in_frame <= 1'b0;
    else if (mac_valid && mac_ready) mac_in_frame <= !mac_beat.beat.eof;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (32'(mpcp_ready) + 32'(host_ready) + 32'(data_ready) <= 1);
      if (mac_valid) assert (mac_beat.beat.sof == !mac_in_frame);
      if (mac_valid && mac_in_frame) assert (sel != SEL_IDLE);
    end
  end

  // Every GATE leaves by its deadline, its DA leaving STAMP_TQ after the handshake, or is discarded
  // and counted
  always_ff @(posedge clk) begin
    if (rst_n && mac_valid && mac_ready && sel == SEL_MPCP && mac_beat.beat.sof
        && mac_beat.has_deadline)
      assert (signed'(mac_beat.deadline - now_tq - STAMP_TQ) >= 0);
    if (rst_n && mpcp_valid && mpcp_ready && mpcp_beat.beat.sof)
      assert ((sel == SEL_MPCP && mac_valid && mac_ready)
              || (sel == SEL_DISCARD && late_evt && gate_late.valid && late_llid == mpcp_beat.llid
                  && gate_late.slot == mpcp_beat.slot));
  end

  // The block reports a lone data boundary, a data frame in progress and a control frame start,
  // the first clock of a late GATE's discard included
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (data_alone == (sel == SEL_IDLE && core_ready && !mpcp_valid && !host_valid && data_valid));
      assert (data_busy == (sel == SEL_DATA));
      assert (control_start == ((mac_valid && mac_ready && mac_beat.beat.sof && !mac_beat.data) || late_evt));
    end
  end

  // Only the selected source can be inside a frame
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (sel <= SEL_DISCARD);
      assert (!mpcp_in_frame || sel == SEL_MPCP || sel == SEL_DISCARD);
      assert (!host_in_frame || sel == SEL_HOST);
      assert (!data_in_frame || sel == SEL_DATA);
      if (sel == SEL_MPCP) assert (mac_in_frame == mpcp_in_frame);
      if (sel == SEL_HOST) assert (mac_in_frame == host_in_frame);
      if (sel == SEL_DATA) assert (mac_in_frame == data_in_frame);
      if (sel == SEL_IDLE || sel == SEL_DISCARD) assert (!mac_in_frame);
      if (u_tx.gate_first) assert (sel == SEL_MPCP && !mac_in_frame && !mpcp_in_frame);
      if (sel == SEL_DISCARD && !mpcp_in_frame) assert (late_evt);
      if (sel == SEL_MPCP && !mpcp_in_frame) assert (mpcp_valid);
      if (sel == SEL_MPCP && !mpcp_in_frame && mpcp_valid)
        assert (u_tx.gate_first == mpcp_beat.has_deadline);
    end
  end

endmodule
