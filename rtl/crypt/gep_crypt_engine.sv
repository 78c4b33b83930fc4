// AES-128 engine, one round a clock

module gep_crypt_engine
  import gep_crypt_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       load,
    input  gep_block_t block,
    input  gep_block_t key,
    output logic       busy,
    output logic       done,
    output gep_block_t result
);

  gep_block_t               state;
  gep_block_t               round_key;
  logic       [ROUND_W-1:0] round;

  // Fold the first key addition into the first round, so a block takes ten
  // clocks from load to result and the engine can load again as it finishes.
  gep_block_t               round_state_in;
  gep_block_t               round_key_in;
  logic       [ROUND_W-1:0] round_next;
  gep_block_t               state_next;
  gep_block_t               key_next;

  assign round_state_in = load ? (block ^ key) : state;
  assign round_key_in   = load ? key : round_key;
  assign round_next     = load ? ROUND_W'(1) : round + 1'b1;

  gep_crypt_round u_round (
      .state_in (round_state_in),
      .key_in   (round_key_in),
      .rcon     (round_constant(round_next)),
      .last     (round_next == ROUND_W'(ROUNDS)),
      .state_out(state_next),
      .key_out  (key_next)
  );

  // Step the rounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round <= '0;
    end else if (load) begin
      round <= ROUND_W'(1);
    end else if (busy) begin
      round <= round_next;
    end else begin
      round <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load || busy) begin
      state     <= state_next;
      round_key <= key_next;
    end
  end

  assign busy   = (round != '0) && (round != ROUND_W'(ROUNDS));
  assign done   = (round == ROUND_W'(ROUNDS));
  assign result = state;

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) load |-> !busy);

  a_round_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) round <= ROUND_W'(ROUNDS));
`endif

endmodule
