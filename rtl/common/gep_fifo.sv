// Small flop FIFO

module gep_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic [          WIDTH-1:0] wdata,
    input  logic                       pop,
    output logic [          WIDTH-1:0] rdata,
    output logic                       empty,
    output logic                       full,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CW = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] rd_ptr;

  assign empty = (count == '0);
  assign full  = (count == CW'(DEPTH));
  assign rdata = entries[rd_ptr];

  // Wrap a pointer at the depth
  function automatic logic [AW-1:0] next_ptr(logic [AW-1:0] ptr);
    if (DEPTH == (1 << AW)) return ptr + 1'b1;
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Move pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CW'(push) - CW'(pop);
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (push) entries[wr_ptr] <= wdata;
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Push and pop are not gated here, because every writer and reader already
  // holds off on full and empty. These catch one that does not.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) push |-> !full || pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pop |-> !empty);
`endif

endmodule
