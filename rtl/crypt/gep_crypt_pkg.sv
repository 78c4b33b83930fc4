// Encryption definitions

package gep_crypt_pkg;

  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned ROUNDS = 10;
  localparam int unsigned ROUND_W = 4;

  // Blocks of one frame, up to a 2,000-byte frame
  localparam int unsigned BLOCK_IDX_W = 7;

  typedef logic [BLOCK_IDX_W-1:0] gep_block_idx_t;

  typedef logic [BLOCK_W-1:0] gep_block_t;
  typedef logic [7:0] gep_byte_t;

  /* verilator coverage_off */  // elaboration-time functions of constants only

  // Build the S-box as the field inverse followed by the affine map. The
  // inverse comes from powers of the generator 0x03, which keeps the
  // elaboration short.
  function automatic logic [255:0][7:0] sbox_table();
    logic [255:0][7:0] power;
    logic [255:0][7:0] log_of;
    logic [255:0][7:0] table_out;
    gep_byte_t value;
    gep_byte_t inverse;
    gep_byte_t affine;
    value  = 8'h01;
    log_of = '0;
    for (int exponent = 0; exponent < 255; exponent++) begin
      power[exponent] = value;
      log_of[value] = 8'(exponent);
      value = value ^ {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
    end
    power[255] = 8'h01;
    for (int entry = 0; entry < 256; entry++) begin
      inverse = (entry == 0) ? 8'h00 : power[(255-int'(log_of[entry]))%255];
      affine  = 8'h63;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        affine[bit_index] = affine[bit_index] ^ inverse[bit_index] ^
            inverse[(bit_index+4)%8] ^ inverse[(bit_index+5)%8] ^
            inverse[(bit_index+6)%8] ^ inverse[(bit_index+7)%8];
      end
      table_out[entry] = affine;
    end
    return table_out;
  endfunction

  /* verilator coverage_on */

  localparam logic [255:0][7:0] SBOX = sbox_table();

  // Look up one byte
  function automatic gep_byte_t sub_byte(gep_byte_t value);
    return SBOX[value];
  endfunction

  // Multiply by x
  function automatic gep_byte_t xtime(gep_byte_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // Tell the last round, which skips MixColumns
  function automatic logic last_round(logic [ROUND_W-1:0] round);
    return round == ROUND_W'(ROUNDS);
  endfunction

  // Round constant of round 1 to 10
  function automatic gep_byte_t round_constant(logic [ROUND_W-1:0] round);
    case (round)
      4'd1: return 8'h01;
      4'd2: return 8'h02;
      4'd3: return 8'h04;
      4'd4: return 8'h08;
      4'd5: return 8'h10;
      4'd6: return 8'h20;
      4'd7: return 8'h40;
      4'd8: return 8'h80;
      4'd9: return 8'h1b;
      4'd10: return 8'h36;
      default: return 8'h00;
    endcase
  endfunction

endpackage
