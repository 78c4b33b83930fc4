// Receive delay split and rate-change gaps

module gep_usched_delay
  import gep_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic [RATES-1:0][RX_DELAY_W-1:0] delay,  // D of each rate in clocks

    output gep_rx_delays_t rx_delay,
    output logic [RATES-1:0][LEN_W-1:0] gap_before  // gap in TQ ahead of a window of each rate
);

  // Take D / 5 as D * ceil(2^16 / 5) / 2^16, exact for every D below 2^14
  localparam int unsigned SHIFT = 16;
  localparam int unsigned FIFTH = 13108;
  localparam int unsigned PRODUCT_W = RX_DELAY_W + SHIFT;
  localparam int unsigned DIFF_W = RX_DELAY_TQ_W + 2;

  logic [RATES-1:0][ PRODUCT_W-1:0] product;
  logic [RATES-1:0][RX_DELAY_W-1:0] delay_q;

  // Multiply by the constant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product <= '0;
      delay_q <= '0;
    end else begin
      for (int rate = 0; rate < RATES; rate++) begin
        product[rate] <= PRODUCT_W'(delay[rate]) * PRODUCT_W'(FIFTH);
        delay_q[rate] <= delay[rate];
      end
    end
  end

  // Split into whole TQ and the remaining clocks
  logic [RATES-1:0][RX_DELAY_TQ_W-1:0] whole;
  logic [RATES-1:0][   RX_DELAY_W-1:0] five_whole;

  always_comb begin
    for (int rate = 0; rate < RATES; rate++) begin
      whole[rate] = product[rate][SHIFT+:RX_DELAY_TQ_W];
      five_whole[rate] = (RX_DELAY_W'(whole[rate]) << 2) + RX_DELAY_W'(whole[rate]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_delay <= '0;
    end else begin
      for (int rate = 0; rate < RATES; rate++) begin
        rx_delay[rate].clocks <= delay_q[rate];
        rx_delay[rate].tq     <= whole[rate];
        rx_delay[rate].phase  <= gep_phase_t'(delay_q[rate] - five_whole[rate]);
      end
    end
  end

  // Find the gap ahead of each rate after a window of the other one
  //
  // ceil((D_p - D_n) / 5) is the difference of the whole TQ, plus one when the
  // remaining clocks of D_p exceed those of D_n.
  logic signed [RATES-1:0][DIFF_W-1:0] excess;

  always_comb begin
    for (int rate = 0; rate < RATES; rate++) begin
      excess[rate] =
          $signed(DIFF_W'(rx_delay[RATES-1-rate].tq)) - $signed(DIFF_W'(rx_delay[rate].tq)) +
          $signed(DIFF_W'(rx_delay[RATES-1-rate].phase > rx_delay[rate].phase));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_before <= '0;
    end else begin
      for (int rate = 0; rate < RATES; rate++) begin
        gap_before[rate] <= excess[rate][DIFF_W-1] ? '0 : LEN_W'(excess[rate]);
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

  // Check that each gap is the least whole TQ covering the excess of the other D
  localparam int unsigned WIDE_W = RX_DELAY_W + 4;

  logic signed [RATES-1:0][WIDE_W-1:0] excess_clocks;
  logic signed [RATES-1:0][WIDE_W-1:0] gap_clocks;

  always_comb begin
    for (int rate = 0; rate < RATES; rate++) begin
      excess_clocks[rate] = $signed(WIDE_W'(rx_delay[RATES-1-rate].clocks)) -
          $signed(WIDE_W'(rx_delay[rate].clocks));
      gap_clocks[rate] = 5 * $signed(WIDE_W'(gap_before[rate]));
    end
  end

  for (genvar rate = 0; rate < RATES; rate++) begin : g_gap_check
    a_gap_least :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ($signed(
        gap_clocks[rate]
    ) >= $past(
        $signed(excess_clocks[rate])
    )) && ((gap_before[rate] == '0) || ($signed(
        gap_clocks[rate]
    ) - 5 < $past(
        $signed(excess_clocks[rate])
    ))));
  end

  a_split_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (rx_delay[RATE_10G].phase <= 3'd4) && (rx_delay[RATE_1G].phase <= 3'd4));
`endif

endmodule
