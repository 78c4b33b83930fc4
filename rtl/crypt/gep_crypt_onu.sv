// Receive decryption of the ONU

module gep_crypt_onu
  import gep_pkg::*;
  import gep_crypt_pkg::*;
#(
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type rx_meta_t = gep_rs_rx_meta_t
) (
    input logic     clk,
    input logic     rst_n,
    input gep_now_t now,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,
    output logic         irq_crypt,

    input  gep_xgmii_t rx_in,
    input  rx_meta_t   rx_in_meta,
    output gep_xgmii_t rx_out,
    output rx_meta_t   rx_out_meta,
    output logic       decrypt_en,
    input  logic       registered,

    // Keystream contexts
    output logic           alloc,
    input  logic           alloc_ready,
    output logic           fill,
    output gep_block_t     fill_key,
    output gep_time_t      fill_iv,
    output gep_llid_t      fill_llid,
    output logic           fill_index,
    output gep_block_t     early_key,
    output gep_time_t      early_iv,
    output gep_llid_t      early_llid,
    output logic           early_index,
    output logic           finish,
    output gep_block_idx_t finish_blocks,
    output logic           need,
    output logic           pop_block,
    output logic           release_ctx,
    input  gep_block_t     head_block,
    input  logic           head_ready
);

  localparam int unsigned STAGES = CRYPT_RX_DELAY - 2;
  localparam int unsigned IV_MARGIN = 1024;
  localparam int unsigned CARRIED_W = 14;

  typedef enum logic [15:0] {
    REG_STATUS = 16'd0,
    REG_CTRL   = 16'd1,
    REG_LAST   = 16'd2
  } reg_e;

  localparam logic [15:0] REG_KEY_FIRST = 16'd4;
  localparam logic [15:0] REG_KEY_LAST = 16'd19;

  // Hold the control bits, the keys and the last indices
  logic       [4:0] ctrl;
  gep_block_t       keys           [4];  // unicast 0 and 1, broadcast 0 and 1
  logic             last_unicast;
  logic             seen_unicast;
  logic             last_broadcast;
  logic             seen_broadcast;
  logic             registered_q;

  assign decrypt_en = ctrl[0];

  // Answer the registers in the next clock
  logic        cfg_hit;
  logic        cfg_done;
  logic        cfg_key;
  logic [31:0] reg_rdata;
  logic        reg_err;
  logic [ 1:0] key_select;
  logic [ 1:0] key_word;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_CRYPT) && !cfg_done;
  assign cfg_key = (cfg_req.index >= REG_KEY_FIRST) && (cfg_req.index <= REG_KEY_LAST);
  assign key_select = 2'((cfg_req.index - REG_KEY_FIRST) >> 2);
  assign key_word = cfg_req.index[1:0];

  always_comb begin
    reg_rdata = '0;
    reg_err   = cfg_req.is_table;
    if (!cfg_req.is_table) begin
      case (cfg_req.index)
        REG_STATUS: begin
          reg_rdata = 32'd1;
          reg_err   = cfg_req.write;
        end
        REG_CTRL: reg_rdata = 32'(ctrl);
        REG_LAST: begin
          reg_rdata = {22'd0, seen_broadcast, last_broadcast, 6'd0, seen_unicast, last_unicast};
          reg_err   = cfg_req.write;
        end
        default:  reg_err = !cfg_key;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp      <= '0;
      cfg_done     <= 1'b0;
      ctrl         <= '0;
      registered_q <= 1'b0;
      for (int key = 0; key < 4; key++) keys[key] <= '0;
    end else begin
      cfg_rsp <= '0;
      if (!cfg_req.valid) cfg_done <= 1'b0;
      if (cfg_hit) begin
        cfg_rsp.ack   <= 1'b1;
        cfg_rsp.err   <= reg_err;
        cfg_rsp.rdata <= CFG_DATA_W'(reg_rdata);
        cfg_done      <= 1'b1;
      end

      registered_q <= registered;
      if (cfg_hit && cfg_req.write && !reg_err) begin
        if (cfg_req.index == REG_CTRL) ctrl <= cfg_req.wdata[4:0];
        if (cfg_key) keys[key_select][BLOCK_W-1-32*key_word-:32] <= cfg_req.wdata[31:0];
      end

      // Drop the unicast enables when the ONU deregisters
      if (registered_q && !registered) ctrl[2:1] <= 2'b00;
    end
  end

  // Register the input with the local time of its clock
  gep_xgmii_t word_q;
  rx_meta_t   meta_q;
  gep_time_t  base_q;
  logic       start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q  <= XGMII_IDLE_WORD;
      meta_q  <= '0;
      base_q  <= '0;
      start_q <= 1'b0;
    end else begin
      word_q  <= rx_in;
      meta_q  <= rx_in_meta;
      base_q  <= now.tq + TIME_W'(IV_MARGIN);
      start_q <= rx_in.ctrl[0] && (rx_in.data[7:0] == XGMII_START);
    end
  end

  // Decode the preamble code of an accepted frame
  gep_crypt_code_e                 code;
  logic                            class_broadcast;
  logic                            key_index;
  logic                            key_enabled;
  logic                            decode;
  logic                            decrypt_now;
  logic                            discard_now;
  logic            [CARRIED_W-1:0] iv_gap;
  gep_time_t                       iv_now;

  assign code = gep_crypt_code_e'(meta_q.pre45[15:14]);
  assign class_broadcast = meta_q.mode;
  assign key_index = meta_q.pre45[14];
  assign key_enabled = ctrl[1+2*class_broadcast+key_index];
  assign decode = start_q && decrypt_en && !meta_q.rejected;
  assign decrypt_now = decode && code[1] && key_enabled;
  assign discard_now = decode && (!code[1] || !key_enabled) && (code != CRYPT_CODE_CLEAR);
  assign iv_gap = base_q[CARRIED_W-1:0] - meta_q.pre45[CARRIED_W-1:0];
  assign iv_now = base_q - TIME_W'(iv_gap);

  assign alloc = decrypt_now;

  // Hold the key and the counter fields for the fill two clocks later
  logic       sel_valid;
  gep_block_t sel_key;
  gep_time_t  sel_iv;
  gep_llid_t  sel_llid;
  logic       sel_index;
  logic       fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      fill_q    <= 1'b0;
    end else begin
      sel_valid <= decrypt_now;
      fill_q    <= sel_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decrypt_now) begin
      sel_key   <= keys[{class_broadcast, key_index}];
      sel_iv    <= iv_now;
      sel_llid  <= meta_q.llid;
      sel_index <= key_index;
    end
    if (sel_valid) begin
      fill_key   <= sel_key;
      fill_iv    <= sel_iv;
      fill_llid  <= sel_llid;
      fill_index <= sel_index;
    end
  end

  assign fill        = fill_q;
  assign early_key   = sel_key;
  assign early_iv    = sel_iv;
  assign early_llid  = sel_llid;
  assign early_index = sel_index;

  // Record the last index of each class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_unicast   <= 1'b0;
      seen_unicast   <= 1'b0;
      last_broadcast <= 1'b0;
      seen_broadcast <= 1'b0;
      irq_crypt      <= 1'b0;
      cnt_evt        <= '0;
    end else begin
      irq_crypt <= 1'b0;
      if (decrypt_now) begin
        if (class_broadcast) begin
          irq_crypt      <= !seen_broadcast || (last_broadcast != key_index);
          last_broadcast <= key_index;
          seen_broadcast <= 1'b1;
        end else begin
          irq_crypt    <= !seen_unicast || (last_unicast != key_index);
          last_unicast <= key_index;
          seen_unicast <= 1'b1;
        end
      end
      cnt_evt       <= '0;
      cnt_evt.valid <= discard_now;
      cnt_evt.id    <= CNT_CRYPT_DISCARD;
      cnt_evt.llid  <= meta_q.llid;
    end
  end

  // Follow the frame. Because gep_rs passes a line error up as an Error with
  // no Terminate, and a new Start can cut a frame short, any control
  // character ends it.
  logic       in_frame;
  logic       frame_decrypt;
  logic       frame_discard;
  logic       end_q;
  logic       span;
  logic       block_end;
  logic [1:0] sub_word;
  logic [3:0] lead_lanes;
  logic       decrypt_frame_now;
  logic       discard_frame_now;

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
      .blocks   (finish_blocks)
  );

  assign decrypt_frame_now = start_q ? decrypt_now : frame_decrypt;
  assign discard_frame_now = start_q ? discard_now : (frame_discard && in_frame);
  assign finish = end_q && frame_decrypt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_decrypt <= 1'b0;
      frame_discard <= 1'b0;
    end else if (start_q) begin
      frame_decrypt <= decrypt_now;
      frame_discard <= discard_now;
    end
  end

  // Delay every word, marking what the XOR stage needs
  typedef struct packed {
    gep_xgmii_t word;
    logic [3:0] xor_lanes;
    logic [1:0] sub_word;
    logic       span;
    logic       block_end;
    logic       release_ctx;
    logic       decrypt;
    logic       discard;
  } stage_t;

  stage_t   stage   [STAGES];
  rx_meta_t meta_line[STAGES];
  stage_t   stage_in;

  always_comb begin
    stage_in.word = word_q;
    stage_in.xor_lanes = lead_lanes;
    stage_in.sub_word = sub_word;
    stage_in.span = span;
    stage_in.block_end = block_end;
    stage_in.release_ctx = finish;
    stage_in.decrypt = decrypt_frame_now;
    stage_in.discard = discard_frame_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < STAGES; index++) begin
        stage[index]      <= '0;
        stage[index].word <= XGMII_IDLE_WORD;
        meta_line[index]  <= '0;
      end
    end else begin
      stage[0]     <= stage_in;
      meta_line[0] <= meta_q;
      for (int index = 1; index < STAGES; index++) begin
        stage[index]     <= stage[index-1];
        meta_line[index] <= meta_line[index-1];
      end
    end
  end

  // XOR in the last stage, and turn a discarded frame into idle
  stage_t     xs;
  gep_xgmii_t out_word;

  assign xs = stage[STAGES-1];
  assign need = xs.span && xs.decrypt && (xs.xor_lanes != '0);
  assign pop_block = need && head_ready && xs.block_end;
  assign release_ctx = xs.release_ctx;

  always_comb begin
    out_word = xs.word;
    if (xs.discard) begin
      out_word = XGMII_IDLE_WORD;
    end else if (need) begin
      out_word.data = keystream_xor(xs.word.data, xs.xor_lanes, head_block, xs.sub_word);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_out      <= XGMII_IDLE_WORD;
      rx_out_meta <= '0;
    end else begin
      rx_out      <= out_word;
      rx_out_meta <= meta_line[STAGES-1];
    end
  end

  // Mark unused signals
  logic unused_onu;

  assign unused_onu = ^{now.phase, cfg_req.table_id, alloc_ready};

endmodule
