// Transmit XOR path

module gep_crypt_olt_tx
  import gep_pkg::*;
  import gep_crypt_pkg::*;
#(
    parameter type tx_meta_t = gep_tx_meta_t
) (
    input logic clk,
    input logic rst_n,

    input  gep_xgmii_t tx_in,
    input  tx_meta_t   tx_in_meta,
    output gep_xgmii_t tx_out,
    output tx_meta_t   tx_out_meta,

    // Keystream contexts
    output logic           start,
    output logic           finish,
    output gep_block_idx_t finish_blocks,
    output logic           need,
    output logic           pop_block,
    output logic           release_ctx,
    input  gep_block_t     head_block,
    input  logic           head_ready,
    input  logic           next_valid,
    input  logic           next_encrypt,
    input  logic           next_blank,
    input  gep_time_t      next_iv,
    input  logic           next_index,
    input  gep_llid_t      next_llid,

    output gep_cnt_evt_t cnt_evt,
    output logic         frame_mismatch
);

  localparam int unsigned WORD_IDX_W = 10;
  localparam int unsigned SPAN_WORD = 5;  // frame byte 12 is lane 0 of this word

  // Describe a word on its way through
  typedef struct packed {
    gep_xgmii_t word;
    logic [3:0] xor_lanes;
    logic [1:0] sub_word;
    logic       span;
    logic       block_end;
    logic       frame_end;
    logic       end_ctx;
    logic       end_blank;
    logic       encrypt;
    logic       blank;
  } stage_t;

  // Register the input
  gep_xgmii_t word_q;
  tx_meta_t   meta_q;
  logic       start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q  <= XGMII_IDLE_WORD;
      meta_q  <= '0;
      start_q <= 1'b0;
    end else begin
      word_q  <= tx_in;
      meta_q  <= tx_in_meta;
      start_q <= tx_in.ctrl[0] && (tx_in.data[7:0] == XGMII_START);
    end
  end

  // Follow the frame, and send idle after a reset until the first Start. A
  // frame ends at the first word after its Start that holds any control
  // character, so an underrun Error or a new Start also closes its context.
  logic                  synced;
  logic                  in_frame;
  logic                  frame_data;
  logic                  frame_ctx;
  logic                  frame_encrypt;
  logic                  frame_blank;
  logic [WORD_IDX_W-1:0] word_index;
  logic                  end_q;
  logic [WORD_IDX_W-1:0] index_now;
  logic                  frame_encrypt_now;
  logic                  frame_blank_now;
  logic                  start_ctx;
  logic [           3:0] lead_lanes;

  assign end_q = in_frame && (word_q.ctrl != '0);
  assign index_now = start_q ? '0 : word_index;
  assign start_ctx = meta_q.data && next_valid;
  assign frame_encrypt_now = start_q ? (start_ctx && next_encrypt) : frame_encrypt;

  // A data frame without a context is blanked rather than sent in clear
  assign frame_blank_now = start_q ? (meta_q.data && (!next_valid || next_blank)) : frame_blank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced        <= 1'b0;
      in_frame      <= 1'b0;
      frame_data    <= 1'b0;
      frame_ctx     <= 1'b0;
      frame_encrypt <= 1'b0;
      frame_blank   <= 1'b0;
      word_index    <= '0;
    end else begin
      if (start_q) synced <= 1'b1;
      if (start_q) begin
        in_frame      <= 1'b1;
        frame_data    <= meta_q.data;
        frame_ctx     <= start_ctx;
        frame_encrypt <= frame_encrypt_now;
        frame_blank   <= frame_blank_now;
        word_index    <= WORD_IDX_W'(1);
      end else if (in_frame) begin
        if (end_q) in_frame <= 1'b0;
        if (word_index != '1) word_index <= word_index + 1'b1;
      end
    end
  end

  // Keep the data lanes ahead of the first control lane
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      lead_lanes[lane] = ((word_q.ctrl & 4'((1 << (lane + 1)) - 1)) == '0);
    end
  end

  // Tell the contexts where the frame is
  logic [WORD_IDX_W-1:0] span_offset;
  logic [WORD_IDX_W-1:0] last_data_word;
  logic [WORD_IDX_W-1:0] last_offset;

  assign span_offset = index_now - WORD_IDX_W'(SPAN_WORD);
  assign last_data_word = word_q.ctrl[0] ? word_index - 1'b1 : word_index;
  assign last_offset = last_data_word - WORD_IDX_W'(SPAN_WORD);

  assign start = start_q && start_ctx;
  assign finish = end_q && frame_ctx;
  assign finish_blocks = (last_data_word >= WORD_IDX_W'(SPAN_WORD)) ? $bits(
      gep_block_idx_t
  )'((last_offset >> 2) + 1'b1) : '0;

  // Build the first stage
  stage_t stage[2];
  stage_t stage_in;

  always_comb begin
    stage_in.word = synced || start_q ? word_q : XGMII_IDLE_WORD;
    stage_in.xor_lanes = lead_lanes;
    stage_in.sub_word = span_offset[1:0];
    stage_in.span = in_frame && !start_q && frame_data && (word_index >= WORD_IDX_W'(SPAN_WORD));
    stage_in.block_end = (span_offset[1:0] == 2'd3) && !end_q;
    stage_in.frame_end = end_q;
    stage_in.end_ctx = finish;
    stage_in.end_blank = end_q && frame_blank;
    stage_in.encrypt = frame_encrypt_now;
    stage_in.blank = frame_blank_now;
  end

  // Carry the sideband with the Start word and put in the preamble code
  tx_meta_t meta_stage[2];
  tx_meta_t meta_in;

  always_comb begin
    meta_in = meta_q;
    meta_in.pre45 = PRE45_CLEAR;
    if (start_q && frame_encrypt_now) begin
      meta_in.pre45 = {1'b1, next_index, next_iv[13:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 2; index++) begin
        stage[index]      <= '0;
        stage[index].word <= XGMII_IDLE_WORD;
        meta_stage[index] <= '0;
      end
    end else begin
      stage[0]      <= stage_in;
      meta_stage[0] <= meta_in;
      for (int index = 1; index < 2; index++) begin
        stage[index]      <= stage[index-1];
        meta_stage[index] <= meta_stage[index-1];
      end
    end
  end

  // XOR in the last stage. A missing block spoils the rest of the frame
  // the way an expired key does, so plaintext never leaves.
  stage_t            xs;
  logic              late;
  logic              spoiled;
  logic       [31:0] key_word;
  gep_xgmii_t        out_word;

  assign xs = stage[1];
  assign need = xs.span && xs.encrypt && (xs.xor_lanes != '0);
  assign late = need && !head_ready;
  assign key_word = head_block[BLOCK_W-1-32*xs.sub_word-:32];

  always_comb begin
    out_word = xs.word;
    if (xs.span && (xs.blank || spoiled || late)) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (xs.xor_lanes[lane]) out_word.data[8*lane+:8] = 8'h00;
      end
    end else if (need) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (xs.xor_lanes[lane]) begin
          out_word.data[8*lane+:8] = xs.word.data[8*lane+:8] ^ key_word[31-8*lane-:8];
        end
      end
    end
    if (xs.frame_end && (xs.end_blank || spoiled || late)) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (xs.word.ctrl[lane] && (xs.word.data[8*lane+:8] == XGMII_TERM)) begin
          out_word.data[8*lane+:8] = XGMII_ERROR;
        end
      end
    end
  end

  assign pop_block   = need && head_ready && xs.block_end;
  assign release_ctx = xs.end_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spoiled     <= 1'b0;
      tx_out      <= XGMII_IDLE_WORD;
      tx_out_meta <= '0;
    end else begin
      if (xs.frame_end) spoiled <= 1'b0;
      else if (late) spoiled <= 1'b1;
      tx_out      <= out_word;
      tx_out_meta <= meta_stage[1];
    end
  end

  // Count blanked frames at their Start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt <= '0;
    end else begin
      cnt_evt       <= '0;
      cnt_evt.valid <= start_q && meta_q.data && next_valid && next_blank;
      cnt_evt.id    <= CNT_CRYPT_BLANKED;
      cnt_evt.llid  <= next_llid;
    end
  end

  assign frame_mismatch = start_q && meta_q.data && (!next_valid || (next_llid != meta_q.llid));

  // Mark unused signals
  logic unused_tx;

  assign unused_tx = ^{next_iv[TIME_W-1:14], span_offset[WORD_IDX_W-1:2]};

endmodule
