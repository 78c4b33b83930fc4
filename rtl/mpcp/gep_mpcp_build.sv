// OLT MPCPDU builder

module gep_mpcp_build
  import gep_pkg::*;
  import gep_mpcp_pkg::*;
#(
    parameter int unsigned DEPTH     = 4,
    parameter type         tx_beat_t = gep_tx_beat_t
) (
    input logic      clk,
    input logic      rst_n,
    input logic      enable,
    input mpcp_cfg_t cfgv,

    input  gep_gate_req_t gate_req,
    input  logic          gate_req_valid,
    output logic          gate_req_ready,
    input  frame_desc_t   reg_desc,
    input  logic          reg_desc_valid,
    output logic          reg_desc_ready,

    output tx_beat_t     tx_beat,
    output logic         tx_valid,
    input  logic         tx_ready,
    output gep_cnt_evt_t cnt_evt
);

  localparam int unsigned FRAME_BYTES = 32;
  localparam int unsigned CW = $clog2(DEPTH + 1);

  frame_desc_t          gate_desc;
  frame_desc_t          push_desc;
  frame_desc_t          head;
  logic                 push;
  logic                 pop;
  logic                 empty;
  logic                 full;
  logic        [CW-1:0] fill;
  logic                 reg_first;

  // Turn a GATE request into a descriptor
  always_comb begin
    gate_desc          = '0;
    gate_desc.kind     = (gate_req.kind == WIN_DISCOVERY) ? FRAME_DISCOVERY : FRAME_GATE;
    gate_desc.llid     = (gate_req.kind == WIN_DISCOVERY) ? LLID_BCAST : gate_req.llid;
    gate_desc.start    = gate_req.start;
    gate_desc.length   = gate_req.length;
    gate_desc.deadline = gate_req.deadline;
    gate_desc.slot     = gate_req.slot;
    gate_desc.da       = MAC_CONTROL_DA;
    gate_desc.rate     = gate_req.rate;
  end

  // Take turns between GATE requests and REGISTERs
  assign gate_req_ready = enable && !full && !(reg_desc_valid && reg_first);
  assign reg_desc_ready = enable && !full && !(gate_req_valid && !reg_first);
  assign push           = (gate_req_valid && gate_req_ready) || (reg_desc_valid && reg_desc_ready);
  assign push_desc      = (gate_req_valid && gate_req_ready) ? gate_desc : reg_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reg_first <= 1'b0;
    else if (gate_req_valid && gate_req_ready) reg_first <= 1'b1;
    else if (reg_desc_valid && reg_desc_ready) reg_first <= 1'b0;
  end

  gep_fifo #(
      .WIDTH($bits(frame_desc_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .wdata(push_desc),
      .pop  (pop),
      .rdata(head),
      .empty(empty),
      .full (full),
      .count(fill)
  );

  // Take the sync time and the window bit of the frame's rate
  gep_len_t sync_time;
  gep_len_t disc_info;

  always_comb begin
    disc_info = cfgv.disc_info;
    disc_info[DISC_WINDOW_1G] = (head.rate == RATE_1G);
    disc_info[DISC_WINDOW_10G] = (head.rate == RATE_10G);
    sync_time = (head.rate == RATE_1G) ? cfgv.sync_time_1g : cfgv.sync_time;
  end

  // Lay out the head frame
  logic [FRAME_BYTES-1:0][7:0] frame;
  logic [            2:0]      last_beat;
  logic [            3:0]      last_keep;

  always_comb begin
    frame = '0;
    for (int index = 0; index < 6; index++) begin
      frame[index]   = head.da[8*(5-index)+:8];
      frame[6+index] = cfgv.sa[8*(5-index)+:8];
    end
    frame[12] = ETYPE_MPCP[15:8];
    frame[13] = ETYPE_MPCP[7:0];
    if (head.kind == FRAME_REGISTER) begin
      frame[15] = MPCP_OP_REGISTER[7:0];
      {frame[20], frame[21]} = 16'(head.llid);
      frame[22] = head.flags;
      {frame[23], frame[24]} = sync_time;
      frame[25] = head.pending;
      frame[26] = head.laser_on;
      frame[27] = head.laser_off;
      last_beat = 3'd6;
      last_keep = 4'b1111;
    end else begin
      frame[15] = MPCP_OP_GATE[7:0];
      frame[20] = (head.kind == FRAME_DISCOVERY) ? 8'h09 : 8'h11;
      {frame[21], frame[22], frame[23], frame[24]} = head.start;
      {frame[25], frame[26]} = head.length;
      {frame[27], frame[28]} = sync_time;
      {frame[29], frame[30]} = disc_info;
      if (head.kind == FRAME_DISCOVERY) begin
        last_beat = 3'd7;
        last_keep = 4'b0111;
      end else begin
        frame[27] = '0;
        frame[28] = '0;
        frame[29] = '0;
        frame[30] = '0;
        last_beat = 3'd6;
        last_keep = 4'b0111;
      end
    end
  end

  // Send beats back to back
  logic [2:0] beat_idx;
  logic       load;
  logic       last;

  assign load = !empty && (!tx_valid || tx_ready);
  assign last = (beat_idx == last_beat);
  assign pop  = load && last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx <= '0;
      tx_valid <= 1'b0;
    end else begin
      if (load) beat_idx <= last ? '0 : beat_idx + 1'b1;
      if (load) tx_valid <= 1'b1;
      else if (tx_ready) tx_valid <= 1'b0;
    end
  end

  gep_llid_t count_llid;

  always_ff @(posedge clk) begin
    if (load) begin
      tx_beat.beat.data <= {
        frame[4*beat_idx+3], frame[4*beat_idx+2], frame[4*beat_idx+1], frame[4*beat_idx]
      };
      tx_beat.beat.keep <= last ? last_keep : 4'b1111;
      tx_beat.beat.sof <= (beat_idx == '0);
      tx_beat.beat.eof <= last;
      tx_beat.beat.err <= 1'b0;
      tx_beat.llid <= (head.kind == FRAME_GATE) ? head.llid : LLID_BCAST;
      tx_beat.mpcpdu <= 1'b1;
      tx_beat.has_deadline <= (head.kind != FRAME_REGISTER);
      tx_beat.deadline <= head.deadline;
      tx_beat.slot <= head.slot;
      tx_beat.data <= 1'b0;
      count_llid <= head.llid;
    end
  end

  // Count frames as gep_mac takes them
  always_comb begin
    cnt_evt       = '0;
    cnt_evt.valid = tx_valid && tx_ready && tx_beat.beat.sof;
    cnt_evt.id    = CNT_MPCP_TX;
    cnt_evt.llid  = count_llid;
  end

  // Fields the builder does not use
  logic unused_inputs;
  assign unused_inputs = ^{cfgv.drift_dereg_en, cfgv.timeout_en, cfgv.timeout,
                           cfgv.drift_guard, cfgv.quarantine, cfgv.laser_on, cfgv.laser_off,
                           cfgv.scan_interval, cfgv.req_len, gate_req.gen};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) tx_valid && !tx_ready |=> tx_valid
    && $stable(
      tx_beat
  ));
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !(gate_req_valid && gate_req_ready && reg_desc_valid && reg_desc_ready));
  a_ready_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) full |-> !gate_req_ready);
  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) fill <= CW'(DEPTH));
`endif

endmodule
