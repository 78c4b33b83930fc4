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

  // Follow the frame, and send idle after a reset until the first Start. An
  // underrun Error or a new Start also ends a frame and closes its context.
  logic                 synced;
  logic                 in_frame;
  logic                 frame_data;
  logic                 frame_ctx;
  logic                 frame_encrypt;
  logic                 frame_blank;
  logic                 end_q;
  logic                 span;
  logic                 block_end;
  logic           [1:0] sub_word;
  logic           [3:0] lead_lanes;
  gep_block_idx_t       frame_blocks;
  logic                 frame_encrypt_now;
  logic                 frame_blank_now;
  logic                 start_ctx;

  gep_crypt_frame u_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .word     (word_q),
      .start    (start_q),
      .in_frame (in_frame),
      .frame_end(end_q),
      .span     (span),
      .block_end(block_end),
      .sub_word (sub_word),
      .lanes    (lead_lanes),
      .blocks   (frame_blocks)
  );

  assign start_ctx = meta_q.data && next_valid;
  assign frame_encrypt_now = start_q ? (start_ctx && next_encrypt) : frame_encrypt;

  // A data frame without a context is blanked rather than sent in clear
  assign frame_blank_now = start_q ? (meta_q.data && (!next_valid || next_blank)) : frame_blank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced        <= 1'b0;
      frame_data    <= 1'b0;
      frame_ctx     <= 1'b0;
      frame_encrypt <= 1'b0;
      frame_blank   <= 1'b0;
    end else if (start_q) begin
      synced        <= 1'b1;
      frame_data    <= meta_q.data;
      frame_ctx     <= start_ctx;
      frame_encrypt <= frame_encrypt_now;
      frame_blank   <= frame_blank_now;
    end
  end

  // Tell the contexts where the frame is
  assign start = start_q && start_ctx;
  assign finish = end_q && frame_ctx;
  assign finish_blocks = frame_blocks;

  // Build the first stage
  stage_t stage[2];
  stage_t stage_in;

  always_comb begin
    stage_in.word = synced || start_q ? word_q : XGMII_IDLE_WORD;
    stage_in.xor_lanes = lead_lanes;
    stage_in.sub_word = sub_word;
    stage_in.span = span && frame_data;
    stage_in.block_end = block_end;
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
  stage_t     xs;
  logic       late;
  logic       spoiled;
  gep_xgmii_t out_word;

  assign xs   = stage[1];
  assign need = xs.span && xs.encrypt && (xs.xor_lanes != '0);
  assign late = need && !head_ready;

  always_comb begin
    out_word = xs.word;
    if (xs.span && (xs.blank || spoiled || late)) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (xs.xor_lanes[lane]) out_word.data[8*lane+:8] = 8'h00;
      end
    end else if (need) begin
      out_word.data = keystream_xor(xs.word.data, xs.xor_lanes, head_block, xs.sub_word);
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

  assign unused_tx = ^{next_iv[TIME_W-1:14], in_frame};

endmodule
