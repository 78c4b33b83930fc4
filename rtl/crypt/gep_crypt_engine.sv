// AES-128 engine, one round a clock

module gep_crypt_engine
  import gep_crypt_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       load,
    input  logic       kill,
    input  gep_block_t block,
    input  gep_block_t key,
    output logic       busy,
    output logic       final_round,
    output gep_block_t result
);

  gep_block_t               state;
  gep_block_t               round_key;
  logic       [ROUND_W-1:0] round;

  // Fold the first key addition into the first round and take the result
  // straight from the last round, so a block holds the engine for exactly
  // ten clocks and the engine can load again in the next clock.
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
      .last     (last_round(round_next)),
      .state_out(state_next),
      .key_out  (key_next)
  );

  // Step the rounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round <= '0;
    end else if (kill) begin
      round <= '0;
    end else if (load) begin
      round <= ROUND_W'(1);
    end else if (final_round) begin
      round <= '0;
    end else if (busy) begin
      round <= round_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load || busy) begin
      state     <= state_next;
      round_key <= key_next;
    end
  end

  assign busy        = (round != '0);
  assign final_round = last_round(round + 1'b1);
  assign result      = state_next;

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

  // Compare the S-box with the reference table once
  initial begin
    for (int value = 0; value < 256; value++) begin
      if (sub_byte(8'(value)) != sub_byte_reference(8'(value)))
        $error("S-box differs at %0d", value);
    end
  end

  a_round_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !last_round(round));
`endif

endmodule
