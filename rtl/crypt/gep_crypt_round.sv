// AES-128 round with its key step

module gep_crypt_round
  import gep_crypt_pkg::*;
(
    input  gep_block_t state_in,
    input  gep_block_t key_in,
    input  gep_byte_t  rcon,
    input  logic       last,
    output gep_block_t state_out,
    output gep_block_t key_out
);

  // Bytes are numbered as in FIPS-197, byte 0 in bits 127:120
  function automatic gep_byte_t get_byte(gep_block_t value, int unsigned index);
    return value[BLOCK_W-1-8*index-:8];
  endfunction

  // Step the key schedule
  logic [31:0] key_word [4];
  logic [31:0] rot_word;
  logic [31:0] sub_word;
  logic [31:0] next_word[4];

  always_comb begin
    for (int word = 0; word < 4; word++) key_word[word] = key_in[BLOCK_W-1-32*word-:32];
    rot_word = {key_word[3][23:0], key_word[3][31:24]};
    for (int lane = 0; lane < 4; lane++) sub_word[8*lane+:8] = sub_byte(rot_word[8*lane+:8]);
    next_word[0] = key_word[0] ^ sub_word ^ {rcon, 24'h0};
    next_word[1] = key_word[1] ^ next_word[0];
    next_word[2] = key_word[2] ^ next_word[1];
    next_word[3] = key_word[3] ^ next_word[2];
    key_out = {next_word[0], next_word[1], next_word[2], next_word[3]};
  end

  // Substitute and shift the rows
  gep_byte_t shifted[16];

  always_comb begin
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        shifted[4*column+row] = sub_byte(get_byte(state_in, 4 * ((column + row) % 4) + row));
      end
    end
  end

  // Mix the columns, skipped in the last round
  gep_byte_t mixed[16];

  always_comb begin
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        mixed[4*column+row] = xtime(shifted[4*column+row]) ^ xtime(shifted[4*column+(row+1)%4]) ^
            shifted[4*column+(row+1)%4] ^ shifted[4*column+(row+2)%4] ^ shifted[4*column+(row+3)%4];
      end
    end
  end

  // Add the round key
  always_comb begin
    for (int index = 0; index < 16; index++) begin
      state_out[BLOCK_W-1-8*index-:8] = (last ? shifted[index] : mixed[index]) ^
          key_out[BLOCK_W-1-8*index-:8];
    end
  end

endmodule
