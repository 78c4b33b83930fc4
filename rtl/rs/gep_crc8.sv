// EPON preamble CRC-8

module gep_crc8 (
    input  logic [39:0] data,
    output logic [ 7:0] crc
);

  // Take bytes from bits 7:0 up, each least significant bit first
  always_comb begin
    logic [7:0] state;
    logic       feedback;
    state = 8'h00;
    for (int bit_index = 0; bit_index < 40; bit_index++) begin
      feedback = state[0] ^ data[bit_index];
      state    = {1'b0, state[7:1]};
      if (feedback) state = state ^ 8'he0;
    end
    crc = state;
  end

endmodule
