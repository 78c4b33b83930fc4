// OLT registration and deregistration sequencer

module gep_mpcp_reg
  import gep_pkg::*;
  import gep_mpcp_pkg::*;
#(
    parameter int unsigned DEPTH = 12
) (
    input logic clk,
    input logic rst_n,

    input  notify_t       notify,
    input  logic          notify_valid,
    output logic    [4:0] notify_free,
    output logic          reg_done,

    output frame_desc_t reg_desc,
    output logic        reg_desc_valid,
    input  logic        reg_desc_ready,

    output gep_ltim_t    ltim,
    input  logic         ltim_ack,
    output gep_reg_msg_t reg_msg,
    output gep_qctl_t    qctl,
    output gep_cnt_evt_t cnt_evt,
    output logic         irq_deregistered
);

  localparam int unsigned CW = $clog2(DEPTH + 1);

  notify_t          head;
  logic             empty;
  logic             pop;
  logic    [CW-1:0] fill;
  logic             waiting;  // REGISTER sent, waiting for ltim_ack
  logic             start;
  logic             unused_full;

  gep_fifo #(
      .WIDTH($bits(notify_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (notify_valid),
      .wdata(notify),
      .pop  (pop),
      .rdata(head),
      .empty(empty),
      .full (unused_full),
      .count(fill)
  );

  assign notify_free = 5'(DEPTH) - 5'(fill);

  // Describe the REGISTER for the head
  always_comb begin
    reg_desc           = '0;
    reg_desc.kind      = FRAME_REGISTER;
    reg_desc.llid      = head.llid;
    reg_desc.da        = head.mac;
    reg_desc.flags     = head.dereg ? REG_FLAG_DEREGISTER : REG_FLAG_ACK;
    reg_desc.pending   = head.dereg ? 8'd0 : head.pending;
    reg_desc.laser_on  = head.dereg ? 8'd0 : head.laser_on;
    reg_desc.laser_off = head.dereg ? 8'd0 : head.laser_off;
    reg_desc.rate      = head.rate;
  end

  assign reg_desc_valid = !empty && !waiting;
  assign start          = reg_desc_valid && reg_desc_ready;
  assign pop            = (start && head.dereg) || (waiting && ltim_ack);

  // Step through the head entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting          <= 1'b0;
      reg_done         <= 1'b0;
      ltim             <= '0;
      reg_msg          <= '0;
      qctl             <= '0;
      cnt_evt          <= '0;
      irq_deregistered <= 1'b0;
    end else begin
      ltim.valid         <= start && !head.dereg;
      ltim.llid          <= head.llid;
      ltim.rtt           <= head.rtt;
      ltim.laser_on      <= 16'(head.laser_on);
      ltim.laser_off     <= 16'(head.laser_off);
      ltim.rate          <= head.rate;

      qctl.valid         <= start;
      qctl.llid          <= head.llid;
      qctl.open          <= !head.dereg;

      reg_msg.valid      <= pop;
      reg_msg.llid       <= head.llid;
      reg_msg.gen        <= head.gen;
      reg_msg.registered <= !head.dereg;
      reg_msg.rate       <= head.rate;

      reg_done           <= waiting && ltim_ack;

      cnt_evt.valid      <= start && head.dereg;
      cnt_evt.id         <= CNT_MPCP_DEREG;
      cnt_evt.llid       <= head.llid;
      cnt_evt.amount     <= '0;
      irq_deregistered   <= start && head.dereg;

      if (start && !head.dereg) waiting <= 1'b1;
      else if (ltim_ack) waiting <= 1'b0;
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

  a_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ltim_ack |-> waiting);
  a_reg_msg_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    reg_msg.valid && reg_msg.registered |-> $past(
      ltim_ack
  ));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) notify_valid |-> fill < CW'(DEPTH) || pop);
`endif

endmodule
