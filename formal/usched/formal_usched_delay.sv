// Receive delay split proof harness

module formal_usched_delay
  import gep_pkg::*;
(
    input logic                             clk,
    input logic [RATES-1:0][RX_DELAY_W-1:0] delay
);

  // Reset in the first cycle only
  logic       rst_n;
  logic [1:0] age;

  initial age = '0;

  always_ff @(posedge clk) if (age != 2'd3) age <= age + 1'b1;

  assign rst_n = (age != 2'd0);

  gep_rx_delays_t                        rx_delay;
  logic           [RATES-1:0][LEN_W-1:0] gap_before;

  gep_usched_delay u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .delay     (delay),
      .rx_delay  (rx_delay),
      .gap_before(gap_before)
  );

  // Keep the delays of the last two clocks, as D may change in any clock
  logic [RATES-1:0][RX_DELAY_W-1:0] delay_1;
  logic [RATES-1:0][RX_DELAY_W-1:0] delay_2;

  always_ff @(posedge clk) begin
    delay_1 <= delay;
    delay_2 <= delay_1;
  end

  // The split gives D exactly, two clocks after the register holds it
  always_comb begin
    if (age == 2'd3) begin
      for (int rate = 0; rate < RATES; rate++) begin
        assert (rx_delay[rate].clocks == delay_2[rate]);
        assert (rx_delay[rate].phase <= 3'd4);
        assert (RX_DELAY_W'(5 * rx_delay[rate].tq) + RX_DELAY_W'(rx_delay[rate].phase) ==
                delay_2[rate]);
      end
    end
  end

endmodule
