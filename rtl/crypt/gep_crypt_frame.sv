// Frame position at the XOR path

module gep_crypt_frame
  import gep_pkg::*;
  import gep_crypt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gep_xgmii_t word,
    input logic       start,

    output logic                 in_frame,
    output logic                 frame_end,
    output logic                 span,
    output logic                 block_end,
    output logic           [1:0] sub_word,
    output logic           [3:0] lanes,
    output gep_block_idx_t       blocks
);

  localparam int unsigned WORD_IDX_W = 10;
  localparam int unsigned SPAN_WORD = 5;  // frame byte 12 is lane 0 of this word

  // Count the words of the frame. A frame ends at the first word after its
  // Start that holds any control character.
  logic [WORD_IDX_W-1:0] word_index;
  logic [WORD_IDX_W-1:0] index_now;

  assign frame_end = in_frame && (word.ctrl != '0);
  assign index_now = start ? '0 : word_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      word_index <= '0;
    end else begin
      if (start) begin
        in_frame   <= 1'b1;
        word_index <= WORD_IDX_W'(1);
      end else if (in_frame) begin
        if (frame_end) in_frame <= 1'b0;
        if (word_index != '1) word_index <= word_index + 1'b1;
      end
    end
  end

  // Keep the data lanes ahead of the first control lane
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      lanes[lane] = ((word.ctrl & 4'((1 << (lane + 1)) - 1)) == '0);
    end
  end

  // Place the word in the encrypted span
  logic [WORD_IDX_W-1:0] span_offset;
  logic [WORD_IDX_W-1:0] last_data_word;
  logic [WORD_IDX_W-1:0] last_offset;

  assign span_offset = index_now - WORD_IDX_W'(SPAN_WORD);
  assign sub_word = span_offset[1:0];
  assign span = in_frame && !start && (word_index >= WORD_IDX_W'(SPAN_WORD));
  assign block_end = (sub_word == 2'd3) && !frame_end;

  // Count the blocks of the frame that ends in this word
  assign last_data_word = word.ctrl[0] ? word_index - 1'b1 : word_index;
  assign last_offset = last_data_word - WORD_IDX_W'(SPAN_WORD);
  assign blocks = (last_data_word >= WORD_IDX_W'(SPAN_WORD)) ? $bits(
      gep_block_idx_t
  )'((last_offset >> 2) + 1'b1) : '0;

  // Mark unused signals
  logic unused_frame;

  assign unused_frame = ^{word.data, span_offset[WORD_IDX_W-1:2]};

endmodule
