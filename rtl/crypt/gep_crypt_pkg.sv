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

  // OLT table pipeline
  localparam int unsigned CRYPT_COUNT_W = 10;
  localparam int unsigned CRYPT_LOST_W = 8;

  typedef logic [CRYPT_COUNT_W-1:0] gep_crypt_count_t;
  typedef logic [CRYPT_LOST_W-1:0] gep_crypt_lost_t;

  typedef enum logic [2:0] {
    OP_KEY,
    OP_CMD,
    OP_READ,
    OP_RETIRE,
    OP_CHECK
  } gep_crypt_op_e;

  typedef enum logic [1:0] {
    CMD_DISABLE = 2'd0,
    CMD_ENABLE  = 2'd1,
    CMD_SWITCH  = 2'd2,
    CMD_REFUSED = 2'd3
  } gep_crypt_cmd_e;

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

  // Reference S-box, used by the simulation check of sub_byte only
  localparam logic [255:0][7:0] SBOX = sbox_table();

  function automatic gep_byte_t sub_byte_reference(gep_byte_t value);
    return SBOX[value];
  endfunction

  // Substitute in GF((2^4)^2), y^2 + y + 8 over GF(2^4) modulo x^4 + x + 1,
  // which takes about a third of the cells of a lookup table. The two basis
  // changes are constant tables printed by sbox_maps.py in this folder, the
  // second with the affine map folded in. Column i is the image of bit i.
  localparam logic [7:0][7:0] TO_COMPOSITE = {
    8'he5, 8'h34, 8'hd5, 8'h3c, 8'h4c, 8'h46, 8'h20, 8'h01
  };
  localparam logic [7:0][7:0] FROM_COMPOSITE = {
    8'h60, 8'h65, 8'h3e, 8'h52, 8'h36, 8'hab, 8'hb2, 8'h1f
  };
  localparam logic [3:0] LAMBDA = 4'h8;

  function automatic gep_byte_t map_basis(logic [7:0][7:0] columns, gep_byte_t value);
    gep_byte_t mapped;
    mapped = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[bit_index]) mapped = mapped ^ columns[bit_index];
    end
    return mapped;
  endfunction

  // Multiply in GF(2^4) modulo x^4 + x + 1
  function automatic logic [3:0] nibble_mul(logic [3:0] left, logic [3:0] right);
    logic [6:0] product;
    product = '0;
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      if (right[bit_index]) product = product ^ (7'(left) << bit_index);
    end
    for (int bit_index = 6; bit_index >= 4; bit_index--) begin
      if (product[bit_index]) product = product ^ (7'b0010011 << (bit_index - 4));
    end
    return product[3:0];
  endfunction

  // Invert in GF(2^4), a constant table printed by sbox_maps.py
  function automatic logic [3:0] nibble_inverse(logic [3:0] value);
    case (value)
      4'h1: return 4'h1;
      4'h2: return 4'h9;
      4'h3: return 4'he;
      4'h4: return 4'hd;
      4'h5: return 4'hb;
      4'h6: return 4'h7;
      4'h7: return 4'h6;
      4'h8: return 4'hf;
      4'h9: return 4'h2;
      4'ha: return 4'hc;
      4'hb: return 4'h5;
      4'hc: return 4'ha;
      4'hd: return 4'h4;
      4'he: return 4'h3;
      4'hf: return 4'h8;
      default: return 4'h0;
    endcase
  endfunction

  // Substitute one byte
  function automatic gep_byte_t sub_byte(gep_byte_t value);
    gep_byte_t mapped;
    logic [3:0] high;
    logic [3:0] low;
    logic [3:0] norm;
    logic [3:0] norm_inverse;
    mapped = map_basis(TO_COMPOSITE, value);
    high = mapped[7:4];
    low = mapped[3:0];
    norm = nibble_mul(nibble_mul(high, high), LAMBDA) ^ nibble_mul(high, low) ^
        nibble_mul(low, low);
    norm_inverse = nibble_inverse(norm);
    return map_basis(
        FROM_COMPOSITE, {nibble_mul(high, norm_inverse), nibble_mul(high ^ low, norm_inverse)}
    ) ^ 8'h63;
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

  // XOR the keystream into the data lanes of a word
  function automatic logic [31:0] keystream_xor(logic [31:0] data, logic [3:0] lanes,
                                                gep_block_t block, logic [1:0] sub_word);
    logic [31:0] key_word;
    logic [31:0] result;
    key_word = block[BLOCK_W-1-32*sub_word-:32];
    result   = data;
    for (int lane = 0; lane < 4; lane++) begin
      if (lanes[lane]) result[8*lane+:8] = data[8*lane+:8] ^ key_word[31-8*lane-:8];
    end
    return result;
  endfunction

endpackage
