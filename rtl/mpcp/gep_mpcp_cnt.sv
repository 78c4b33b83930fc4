// Counter event merge

module gep_mpcp_cnt
  import gep_pkg::*;
#(
    parameter int unsigned SOURCES = 4,
    parameter int unsigned DEPTH   = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  gep_cnt_evt_t [SOURCES-1:0] events,
    output gep_cnt_evt_t               cnt_evt
);

  localparam int unsigned AW = $clog2(DEPTH);

  gep_cnt_evt_t   queue[DEPTH];
  logic [AW-1:0]  rd_ptr;
  logic [AW-1:0]  wr_ptr;
  logic [AW:0]    fill;
  logic [AW:0]    pushes;

  always_comb begin
    pushes = '0;
    for (int source = 0; source < SOURCES; source++) pushes += (AW + 1)'(events[source].valid);
  end

  // Queue every valid event in source order
  always_ff @(posedge clk) begin
    logic [AW-1:0] slot;
    slot = wr_ptr;
    for (int source = 0; source < SOURCES; source++) begin
      if (events[source].valid) begin
        queue[slot] <= events[source];
        slot = slot + 1'b1;
      end
    end
  end

  // Hand out one event a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr  <= '0;
      wr_ptr  <= '0;
      fill    <= '0;
      cnt_evt <= '0;
    end else begin
      wr_ptr  <= wr_ptr + AW'(pushes);
      cnt_evt <= '0;
      if (fill != '0) begin
        cnt_evt <= queue[rd_ptr];
        rd_ptr  <= rd_ptr + 1'b1;
      end
      fill <= fill + pushes - (AW + 1)'(fill != '0);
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

  a_power_of_two :
  assert property (@(posedge clk) (1 << AW) == DEPTH);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) fill + pushes <= (AW + 1)'(DEPTH));
`endif

endmodule
