// Asynchronous FIFO proof harness

module formal_async_fifo (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_en,
    input logic rd_pop
);

  localparam int unsigned DEPTH = 4;

  // Count words modulo 8, which still tells a word from the one a lap earlier
  // and keeps the proof short.
  typedef logic [2:0] word_t;

  // Release each reset at its own first clock edge
  logic  wr_rst_n;
  logic  rd_rst_n;
  word_t wr_count;
  word_t rd_count;
  logic  lapped;

  initial begin
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wr_count = '0;
    rd_count = '0;
    lapped   = 1'b0;
  end

  always_ff @(posedge wr_clk) wr_rst_n <= 1'b1;

  always_ff @(posedge rd_clk) rd_rst_n <= 1'b1;

  // Write the count of accepted words, so the reader knows the next one
  logic  wr_full;
  logic  wr_drop;
  logic  rd_valid;
  word_t rd_data;

  gep_async_fifo #(
      .data_t(word_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_count),
      .wr_full (wr_full),
      .wr_drop (wr_drop),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_data (rd_data),
      .rd_pop  (rd_pop)
  );

  always_ff @(posedge wr_clk) begin
    if (wr_en && !wr_full) wr_count <= wr_count + 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    if (rd_pop && rd_valid) rd_count <= rd_count + 1'b1;
    if (rd_pop && rd_valid && rd_count == '1) lapped <= 1'b1;
  end

  // Check order, loss, duplication and capacity once both resets were seen
  always_comb begin
    if (wr_rst_n && rd_rst_n) begin
      assert (!rd_valid || rd_data == rd_count);
      assert (word_t'(wr_count - rd_count) <= word_t'(DEPTH));
      assert (wr_drop == (wr_en && wr_full));
      assert (u_fifo.wr_gray == (u_fifo.wr_bin ^ (u_fifo.wr_bin >> 1)));
      assert (u_fifo.rd_gray == (u_fifo.rd_bin ^ (u_fifo.rd_bin >> 1)));
    end
  end

  // Reach a full FIFO and a word read after the pointers wrapped
  always_comb begin
    cover (word_t'(wr_count - rd_count) == word_t'(DEPTH));
    cover (lapped && rd_valid);
  end

endmodule
