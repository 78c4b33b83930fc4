// Asynchronous FIFO

module gep_async_fifo #(
    parameter type data_t = gep_pkg::gep_xgmii_t,
    parameter int unsigned DEPTH = 4
) (
    // Write side
    input  logic  wr_clk,
    input  logic  wr_rst_n,
    input  logic  wr_en,
    input  data_t wr_data,
    output logic  wr_full,
    output logic  wr_drop,

    // Read side
    input  logic  rd_clk,
    input  logic  rd_rst_n,
    output logic  rd_valid,
    output data_t rd_data,
    input  logic  rd_pop
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [PTR_W-1:0] ptr_t;

  // Check the depth
  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("gep_async_fifo: DEPTH must be a power of two of at least 4");
  end

  function automatic ptr_t to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // Reset both sides on either reset, each side released by its own clock
  logic both_rst_n;
  logic wr_side_rst_n;
  logic rd_side_rst_n;

  // The AND reaches only the clears of the two synchronizers, so a glitch on
  // it can put a side into reset but never release one.
  assign both_rst_n = wr_rst_n & rd_rst_n;

  gep_rst_sync u_wr_side_rst (
      .clk      (wr_clk),
      .rst_in_n (both_rst_n),
      .rst_out_n(wr_side_rst_n)
  );

  gep_rst_sync u_rd_side_rst (
      .clk      (rd_clk),
      .rst_in_n (both_rst_n),
      .rst_out_n(rd_side_rst_n)
  );

  // Storage and pointers
  data_t entries[DEPTH];
  ptr_t wr_bin;
  ptr_t wr_gray;
  ptr_t wr_bin_next;
  ptr_t wr_gray_next;
  ptr_t wr_gray_at_rd;
  ptr_t full_gray;
  logic wr_full_q;
  logic wr_accept;
  ptr_t rd_bin;
  ptr_t rd_gray;
  ptr_t rd_bin_next;
  ptr_t rd_gray_next;
  ptr_t rd_gray_at_wr;
  logic rd_empty_q;
  logic rd_take;

  // Write pointer and full flag
  assign wr_full      = wr_full_q | !wr_side_rst_n;
  assign wr_accept    = wr_en & !wr_full;
  assign wr_drop      = wr_en & wr_full;
  assign wr_bin_next  = wr_bin + PTR_W'(wr_accept);
  assign wr_gray_next = to_gray(wr_bin_next);

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin    <= '0;
      wr_gray   <= '0;
      wr_full_q <= 1'b0;
    end else begin
      wr_bin    <= wr_bin_next;
      wr_gray   <= wr_gray_next;
      wr_full_q <= (wr_gray_next == full_gray);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_accept) entries[addr_t'(wr_bin)] <= wr_data;
  end

  // Pass the read pointer to the writer
  gep_sync #(
      .WIDTH(PTR_W)
  ) u_rd_gray_sync (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_at_wr)
  );

  // Full when the writer leads by one lap, which inverts the top two gray bits
  assign full_gray = {~rd_gray_at_wr[PTR_W-1-:2], rd_gray_at_wr[PTR_W-3:0]};

  // Pass the write pointer to the reader
  gep_sync #(
      .WIDTH(PTR_W)
  ) u_wr_gray_sync (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wr_gray),
      .q    (wr_gray_at_rd)
  );

  // Read pointer and valid flag
  assign rd_valid     = !rd_empty_q;
  assign rd_take      = rd_pop & rd_valid;
  assign rd_bin_next  = rd_bin + PTR_W'(rd_take);
  assign rd_gray_next = to_gray(rd_bin_next);
  assign rd_data      = entries[addr_t'(rd_bin)];

  always_ff @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin     <= '0;
      rd_gray    <= '0;
      rd_empty_q <= 1'b1;
    end else begin
      rd_bin     <= rd_bin_next;
      rd_gray    <= rd_gray_next;
      rd_empty_q <= (rd_gray_next == wr_gray_at_rd);
    end
  end

`ifndef SYNTHESIS
  function automatic ptr_t to_bin(ptr_t gray);
    ptr_t bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int index = PTR_W - 2; index >= 0; index--) begin
      bin[index] = bin[index+1] ^ gray[index];
    end
    return bin;
  endfunction

  // Occupancy as each side sees it
  ptr_t wr_used;
  ptr_t rd_used;
  logic rd_held;

  assign wr_used = wr_bin - to_bin(rd_gray_at_wr);
  assign rd_used = to_bin(wr_gray_at_rd) - rd_bin;
  assign rd_held = rd_valid && !rd_pop;

  // Check each side from its first reset on
  bit wr_checks_on;
  bit rd_checks_on;

  gep_checks_on u_wr_checks_on (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .on   (wr_checks_on)
  );

  gep_checks_on u_rd_checks_on (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .on   (rd_checks_on)
  );

  logic wr_unchecked;
  logic rd_unchecked;

  assign wr_unchecked = !wr_side_rst_n || !wr_checks_on;
  assign rd_unchecked = !rd_side_rst_n || !rd_checks_on;

  // Enter reset with either input and leave it two own-clock edges after both
  a_wr_enter_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_checks_on) !both_rst_n |-> !wr_side_rst_n);

  a_rd_enter_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_checks_on) !both_rst_n |-> !rd_side_rst_n);

  a_wr_leave_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_checks_on) $rose(
      wr_side_rst_n
  ) |-> $past(
      both_rst_n
  ) && $past(
      both_rst_n, 2
  ));

  a_rd_leave_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_checks_on) $rose(
      rd_side_rst_n
  ) |-> $past(
      both_rst_n
  ) && $past(
      both_rst_n, 2
  ));

  // Check the write side
  a_wr_refused :
  assert property (@(posedge wr_clk) disable iff (wr_unchecked) wr_full |=> $stable(wr_bin));

  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (wr_unchecked) $onehot0(wr_gray ^ $past(wr_gray)));

  a_wr_gray_match :
  assert property (@(posedge wr_clk) disable iff (wr_unchecked) wr_gray == to_gray(wr_bin));

  a_wr_no_overwrite :
  assert property (@(posedge wr_clk) disable iff (wr_unchecked) wr_used <= ptr_t'(DEPTH));

  // Check the read side
  a_rd_pop_valid :
  assert property (@(posedge rd_clk) disable iff (rd_unchecked) rd_pop |-> rd_valid);

  a_rd_hold_valid :
  assert property (@(posedge rd_clk) disable iff (rd_unchecked) rd_held |=> rd_valid);

  a_rd_hold_data :
  assert property (@(posedge rd_clk) disable iff (rd_unchecked) rd_held |=> $stable(rd_data));

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (rd_unchecked) $onehot0(rd_gray ^ $past(rd_gray)));

  a_rd_no_overread :
  assert property (@(posedge rd_clk) disable iff (rd_unchecked) rd_used <= ptr_t'(DEPTH));
`endif

endmodule
