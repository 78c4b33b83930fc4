// AES-128 engine, one round a clock

module gep_crypt_engine
  import gep_crypt_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic       [1:0] preload,
    input  logic             load,
    input  logic             kill,
    input  gep_block_t [1:0] first_state,
    input  gep_block_t [1:0] first_key,
    output logic             busy,
    output logic             final_round,
    output gep_block_t       result
);

  gep_block_t               state;
  gep_block_t               round_key;
  logic       [ROUND_W-1:0] round;

  // Take the first state (the block with the first round key added) and that
  // key in the clock before the load, which may be the last round of the
  // block before. Both candidates arrive formed, and the one-hot preload
  // chooses between them at the register to keep the pick out of any wide
  // mux. The round reads only registers, so no load decision reaches it. A
  // block holds the engine for exactly ten clocks, and its result is taken
  // straight from the last round.
  logic       [ROUND_W-1:0] round_next;
  gep_block_t               state_next;
  gep_block_t               key_next;

  assign round_next = round + 1'b1;

  gep_crypt_round u_round (
      .state_in (state),
      .key_in   (round_key),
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
    if (preload[0]) begin
      state     <= first_state[0];
      round_key <= first_key[0];
    end else if (preload[1]) begin
      state     <= first_state[1];
      round_key <= first_key[1];
    end else if (load || busy) begin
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

  a_preload_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(preload));

  a_preload_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (preload != '0) |-> !load && (!busy || final_round || kill));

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
