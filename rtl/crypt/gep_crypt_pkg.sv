// Encryption definitions

package gep_crypt_pkg;

  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned ROUNDS = 10;
  localparam int unsigned ROUND_W = 4;

  typedef logic [BLOCK_W-1:0] gep_block_t;
  typedef logic [7:0] gep_byte_t;

  /* verilator coverage_off */  // elaboration-time functions of constants only

  // Multiply two field elements modulo x^8 + x^4 + x^3 + x + 1
  function automatic gep_byte_t gf_mul_const(gep_byte_t left, gep_byte_t right);
    gep_byte_t product;
    gep_byte_t shifted;
    product = '0;
    shifted = left;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (right[bit_index]) product = product ^ shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1b : 8'h00);
    end
    return product;
  endfunction

  // Build the S-box as the field inverse followed by the affine map
  function automatic logic [255:0][7:0] sbox_table();
    logic [255:0][7:0] table_out;
    gep_byte_t inverse;
    gep_byte_t affine;
    for (int value = 0; value < 256; value++) begin
      // Raise to the power 254, which is the inverse and maps 0 to 0
      inverse = 8'h01;
      for (int step = 0; step < 254; step++) inverse = gf_mul_const(inverse, 8'(value));
      affine = 8'h63;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        affine[bit_index] = affine[bit_index] ^ inverse[bit_index] ^
            inverse[(bit_index+4)%8] ^ inverse[(bit_index+5)%8] ^
            inverse[(bit_index+6)%8] ^ inverse[(bit_index+7)%8];
      end
      table_out[value] = affine;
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
