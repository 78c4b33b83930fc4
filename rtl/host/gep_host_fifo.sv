// Small flop FIFO

module gep_host_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push,
    input  logic [      WIDTH-1:0] wdata,
    input  logic                   pop,
    output logic [      WIDTH-1:0] rdata,
    output logic                   empty,
    output logic                   full,
    output logic [$clog2(DEPTH):0] count
);

  localparam int unsigned AW = $clog2(DEPTH);

  logic [WIDTH-1:0] entries [DEPTH];
  logic [   AW-1:0] wr_ptr;
  logic [   AW-1:0] rd_ptr;
  logic             do_push;
  logic             do_pop;

  assign empty   = (count == '0);
  assign full    = (count == (AW + 1)'(DEPTH));
  assign do_push = push && (!full || pop);
  assign do_pop  = pop && !empty;
  assign rdata   = entries[rd_ptr];

  // Move pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (do_push) wr_ptr <= wr_ptr + 1'b1;
      if (do_pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + (AW + 1)'(do_push) - (AW + 1)'(do_pop);
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (do_push) entries[wr_ptr] <= wdata;
  end

`ifndef SYNTHESIS
  initial
    assert (DEPTH == (1 << AW))
    else $error("gep_host_fifo depth %0d is not a power of two", DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);
`endif

endmodule
