// Ethernet CRC-32 step over one word

module gep_crc32 (
    input  logic [31:0] crc_in,
    input  logic [31:0] data,
    input  logic [ 2:0] bytes,
    output logic [31:0] crc_out
);

  localparam logic [31:0] POLY = 32'hedb88320;

  // Fold the first bytes of the word, lane 0 first, least significant bit first
  function automatic logic [31:0] fold(logic [31:0] state, logic [31:0] word, int unsigned count);
    logic feedback;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (bit_index < 8 * count) begin
        feedback = state[0] ^ word[bit_index];
        state    = {1'b0, state[31:1]};
        if (feedback) state = state ^ POLY;
      end
    end
    return state;
  endfunction

  always_comb begin
    unique case (bytes)
      3'd1:    crc_out = fold(crc_in, data, 1);
      3'd2:    crc_out = fold(crc_in, data, 2);
      3'd3:    crc_out = fold(crc_in, data, 3);
      3'd4:    crc_out = fold(crc_in, data, 4);
      default: crc_out = crc_in;
    endcase
  end

endmodule
