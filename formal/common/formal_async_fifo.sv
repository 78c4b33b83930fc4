// Asynchronous FIFO proof harness

module formal_async_fifo (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_en,
    input logic rd_pop,
    input logic wr_rst_in_n,
    input logic rd_rst_in_n
);

  localparam int unsigned DEPTH = 4;

  // Count words modulo 8, which still tells a word from the one a lap earlier
  // and keeps the proof short.
  typedef logic [2:0] word_t;

  // Hold each reset until its side's first clock edge, then leave it free
  logic  wr_started;
  logic  rd_started;
  logic  wr_rst_n;
  logic  rd_rst_n;
  word_t wr_count;
  word_t rd_count;
  logic  lapped;

  initial begin
    wr_started = 1'b0;
    rd_started = 1'b0;
  end

  always_ff @(posedge wr_clk) wr_started <= 1'b1;

  always_ff @(posedge rd_clk) rd_started <= 1'b1;

  assign wr_rst_n = wr_started && wr_rst_in_n;
  assign rd_rst_n = rd_started && rd_rst_in_n;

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

  // Restart the counts with the side resets of the FIFO
  logic wr_side_rst_n;
  logic rd_side_rst_n;

  assign wr_side_rst_n = u_fifo.wr_side_rst_n;
  assign rd_side_rst_n = u_fifo.rd_side_rst_n;

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) wr_count <= '0;
    else if (wr_en && !wr_full) wr_count <= wr_count + 1'b1;
  end

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_count <= '0;
      lapped   <= 1'b0;
    end else if (rd_pop && rd_valid) begin
      rd_count <= rd_count + 1'b1;
      if (rd_count == '1) lapped <= 1'b1;
    end
  end

  // Check order, loss, duplication and capacity in every step, resets included
  always_comb begin
    if (wr_started && rd_started) begin
      assert (!rd_valid || rd_data == rd_count);
      assert (word_t'(wr_count - rd_count) <= word_t'(DEPTH));
      assert (wr_drop == (wr_en && wr_full));
      assert (u_fifo.wr_gray == (u_fifo.wr_bin ^ (u_fifo.wr_bin >> 1)));
      assert (u_fifo.rd_gray == (u_fifo.rd_bin ^ (u_fifo.rd_bin >> 1)));
    end
  end

  // Either reset puts both sides into reset at once
  always_comb begin
    if (!(wr_rst_n && rd_rst_n)) begin
      assert (!wr_side_rst_n && !rd_side_rst_n);
      assert (wr_full && !rd_valid);
    end
  end

  // Reach a full FIFO, a word read after the pointers wrapped, and a word read
  // after a reset in mid-traffic
  logic rd_was_up;
  logic reset_seen;

  initial begin
    rd_was_up  = 1'b0;
    reset_seen = 1'b0;
  end

  always_ff @(posedge rd_clk) begin
    if (rd_side_rst_n) rd_was_up <= 1'b1;
    if (rd_was_up && !rd_side_rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    cover (word_t'(wr_count - rd_count) == word_t'(DEPTH));
    cover (lapped && rd_valid);
    cover (reset_seen && rd_valid && rd_count == 3'd2);
  end

endmodule
