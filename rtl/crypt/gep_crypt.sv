// Downstream encryption

module gep_crypt
  import gep_pkg::*;
  import gep_crypt_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type tx_meta_t = gep_tx_meta_t,
    parameter type rx_meta_t = gep_rs_rx_meta_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  gep_now_t now,
    output logic     init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,
    output logic         irq_crypt,

    // OLT transmit. A testbench that leaves ann_cancel open gets no cancellation.
    input  gep_llid_msg_t    ann,
    input  gep_llid_msg_t    ann_cancel = '0,
    input  gep_xgmii_t       tx_in,
    input  tx_meta_t         tx_in_meta,
    output gep_xgmii_t       tx_out,
    output tx_meta_t         tx_out_meta,
    output logic             any_enabled,
    input  gep_llid_msg_t    retire,
    output gep_llid_msg_t    retire_ack,

    // ONU receive
    input  gep_xgmii_t rx_in,
    input  rx_meta_t   rx_in_meta,
    output gep_xgmii_t rx_out,
    output rx_meta_t   rx_out_meta,
    output logic       decrypt_en,
    input  logic       registered
);

  localparam int unsigned ANSWER_BOUND = 57;
  localparam int unsigned DEPARTURE_BOUND = 2048;
  localparam int unsigned ANNOUNCE_LEAD = 7;

  // The keystream schedule needs its announcement, registered once, 6 clocks
  // ahead of a Start word at the transmit path, while a resumed broadcast
  // read reaches the port 5 clocks after its request. Three input stages take
  // the rest of the fixed latency and give that margin.
  localparam int unsigned TX_IN_STAGES = CRYPT_TX_LATENCY - 4;

  // Keystream contexts
  logic           alloc;
  logic           alloc_started;
  logic           alloc_ready;
  logic           fill;
  logic           fill_encrypt;
  logic           fill_blank;
  gep_block_t     fill_key;
  gep_time_t      fill_iv;
  gep_llid_t      fill_llid;
  logic           fill_index;
  gep_block_t     early_key;
  gep_time_t      early_iv;
  gep_llid_t      early_llid;
  logic           early_index;
  logic           cancel;
  logic           drop;
  logic           start;
  logic           finish;
  gep_block_idx_t finish_blocks;
  logic           need;
  logic           pop_block;
  logic           release_ctx;
  gep_block_t     head_block;
  logic           head_ready;
  logic           next_valid;
  logic           next_encrypt;
  logic           next_blank;
  gep_time_t      next_iv;
  logic           next_index;
  gep_llid_t      next_llid;
  logic           ks_idle;

  if (CFG.variant == GEP_ONU) begin : g_onu
    gep_crypt_onu #(
        .cfg_req_t(cfg_req_t),
        .cfg_rsp_t(cfg_rsp_t),
        .rx_meta_t(rx_meta_t)
    ) u_onu (
        .clk          (clk),
        .rst_n        (rst_n),
        .now          (now),
        .cfg_req      (cfg_req),
        .cfg_rsp      (cfg_rsp),
        .cnt_evt      (cnt_evt),
        .irq_crypt    (irq_crypt),
        .rx_in        (rx_in),
        .rx_in_meta   (rx_in_meta),
        .rx_out       (rx_out),
        .rx_out_meta  (rx_out_meta),
        .decrypt_en   (decrypt_en),
        .registered   (registered),
        .alloc        (alloc),
        .alloc_ready  (alloc_ready),
        .fill         (fill),
        .fill_key     (fill_key),
        .fill_iv      (fill_iv),
        .fill_llid    (fill_llid),
        .fill_index   (fill_index),
        .early_key    (early_key),
        .early_iv     (early_iv),
        .early_llid   (early_llid),
        .early_index  (early_index),
        .finish       (finish),
        .finish_blocks(finish_blocks),
        .need         (need),
        .pop_block    (pop_block),
        .release_ctx  (release_ctx),
        .head_block   (head_block),
        .head_ready   (head_ready)
    );

    gep_crypt_ks u_ks (
        .clk          (clk),
        .rst_n        (rst_n),
        .alloc        (alloc),
        .alloc_started(1'b1),
        .alloc_ready  (alloc_ready),
        .fill         (fill),
        .fill_encrypt (1'b1),
        .fill_blank   (1'b0),
        .fill_key     (fill_key),
        .fill_iv      (fill_iv),
        .fill_llid    (fill_llid),
        .fill_index   (fill_index),
        .early_key    (early_key),
        .early_iv     (early_iv),
        .early_llid   (early_llid),
        .early_index  (early_index),
        .cancel       (1'b0),
        .drop         (1'b0),
        .start        (1'b0),
        .finish       (finish),
        .finish_blocks(finish_blocks),
        .need         (need),
        .pop_block    (pop_block),
        .release_ctx  (release_ctx),
        .head_block   (head_block),
        .head_ready   (head_ready),
        .next_valid   (next_valid),
        .next_encrypt (next_encrypt),
        .next_blank   (next_blank),
        .next_iv      (next_iv),
        .next_index   (next_index),
        .next_llid    (next_llid),
        .idle         (ks_idle)
    );

    // Keep no tables, so be ready from the first clock after reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) init_done <= 1'b0;
      else init_done <= 1'b1;
    end

    // Tie off the transmit side

    assign tx_out        = XGMII_IDLE_WORD;
    assign tx_out_meta   = '0;
    assign any_enabled   = 1'b0;
    assign retire_ack    = '0;
    assign alloc_started = 1'b1;
    assign fill_encrypt  = 1'b1;
    assign fill_blank    = 1'b0;
    assign cancel        = 1'b0;
    assign drop          = 1'b0;
    assign start         = 1'b0;

    logic unused_onu;
    assign unused_onu = ^{ann, ann_cancel, tx_in, tx_in_meta, retire, alloc_ready, next_valid,
                          next_encrypt, next_blank, next_iv, next_index, next_llid, ks_idle,
                          alloc_started, fill_encrypt, fill_blank, cancel, drop, start};
  end else begin : g_olt
    // Register the announcement with its time and the cancels, because
    // gep_dss makes the announcement late in its cycle. The tables then see
    // exactly what they would have seen a clock earlier.
    gep_llid_msg_t ann_q;
    gep_llid_msg_t ann_cancel_q;
    gep_now_t      now_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ann_q        <= '0;
        ann_cancel_q <= '0;
        now_q        <= '0;
      end else begin
        ann_q        <= ann;
        ann_cancel_q <= ann_cancel;
        now_q        <= now;
      end
    end

    gep_crypt_olt_tables #(
        .CFG      (CFG),
        .cfg_req_t(cfg_req_t),
        .cfg_rsp_t(cfg_rsp_t)
    ) u_tables (
        .clk         (clk),
        .rst_n       (rst_n),
        .now         (now_q),
        .init_done   (init_done),
        .cfg_req     (cfg_req),
        .cfg_rsp     (cfg_rsp),
        .irq_crypt   (irq_crypt),
        .ann         (ann_q),
        .ann_cancel  (ann_cancel_q),
        .retire      (retire),
        .retire_ack  (retire_ack),
        .any_enabled (any_enabled),
        .alloc       (alloc),
        .alloc_ready (alloc_ready),
        .fill        (fill),
        .fill_encrypt(fill_encrypt),
        .fill_blank  (fill_blank),
        .fill_key    (fill_key),
        .fill_iv     (fill_iv),
        .fill_llid   (fill_llid),
        .fill_index  (fill_index),
        .early_key   (early_key),
        .early_iv    (early_iv),
        .early_llid  (early_llid),
        .early_index (early_index),
        .cancel      (cancel),
        .drop        (drop)
    );

    gep_crypt_ks #(
        .START_LEAD      (7),
        .NEXT_AFTER_NOW  (5),
        .NEXT_AFTER_START(21)
    ) u_ks (
        .clk          (clk),
        .rst_n        (rst_n),
        .alloc        (alloc),
        .alloc_started(1'b0),
        .alloc_ready  (alloc_ready),
        .fill         (fill),
        .fill_encrypt (fill_encrypt),
        .fill_blank   (fill_blank),
        .fill_key     (fill_key),
        .fill_iv      (fill_iv),
        .fill_llid    (fill_llid),
        .fill_index   (fill_index),
        .early_key    (early_key),
        .early_iv     (early_iv),
        .early_llid   (early_llid),
        .early_index  (early_index),
        .cancel       (cancel),
        .drop         (drop),
        .start        (start),
        .finish       (finish),
        .finish_blocks(finish_blocks),
        .need         (need),
        .pop_block    (pop_block),
        .release_ctx  (release_ctx),
        .head_block   (head_block),
        .head_ready   (head_ready),
        .next_valid   (next_valid),
        .next_encrypt (next_encrypt),
        .next_blank   (next_blank),
        .next_iv      (next_iv),
        .next_index   (next_index),
        .next_llid    (next_llid),
        .idle         (ks_idle)
    );

    logic frame_mismatch;

    // Delay the transmit input
    gep_xgmii_t tx_stage     [TX_IN_STAGES];
    tx_meta_t   tx_meta_stage[TX_IN_STAGES];
    gep_xgmii_t tx_path;
    tx_meta_t   tx_path_meta;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int index = 0; index < TX_IN_STAGES; index++) begin
          tx_stage[index]      <= XGMII_IDLE_WORD;
          tx_meta_stage[index] <= '0;
        end
      end else begin
        tx_stage[0]      <= tx_in;
        tx_meta_stage[0] <= tx_in_meta;
        for (int index = 1; index < TX_IN_STAGES; index++) begin
          tx_stage[index]      <= tx_stage[index-1];
          tx_meta_stage[index] <= tx_meta_stage[index-1];
        end
      end
    end

    assign tx_path      = tx_stage[TX_IN_STAGES-1];
    assign tx_path_meta = tx_meta_stage[TX_IN_STAGES-1];

    gep_crypt_olt_tx #(
        .tx_meta_t(tx_meta_t)
    ) u_tx (
        .clk           (clk),
        .rst_n         (rst_n),
        .tx_in         (tx_path),
        .tx_in_meta    (tx_path_meta),
        .tx_out        (tx_out),
        .tx_out_meta   (tx_out_meta),
        .start         (start),
        .finish        (finish),
        .finish_blocks (finish_blocks),
        .need          (need),
        .pop_block     (pop_block),
        .release_ctx   (release_ctx),
        .head_block    (head_block),
        .head_ready    (head_ready),
        .next_valid    (next_valid),
        .next_encrypt  (next_encrypt),
        .next_blank    (next_blank),
        .next_iv       (next_iv),
        .next_index    (next_index),
        .next_llid     (next_llid),
        .cnt_evt       (cnt_evt),
        .frame_mismatch(frame_mismatch)
    );

    // Tie off the receive side
    assign rx_out        = XGMII_IDLE_WORD;
    assign rx_out_meta   = '0;
    assign decrypt_en    = 1'b0;
    assign alloc_started = 1'b0;

    logic unused_olt;
    assign unused_olt = ^{rx_in, rx_in_meta, registered, ks_idle, alloc_started};

`ifndef SYNTHESIS
    // Check from the first reset on
    bit checks_on;

    gep_checks_on u_checks_on (
        .clk  (clk),
        .rst_n(rst_n),
        .on   (checks_on)
    );

    a_announcement_matches_frame :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !frame_mismatch);

    // Bound encrypted frames only, because the IV time of a clear or blanked
    // frame is never used
    a_departure_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      start && next_encrypt |-> (now.tq - next_iv) < TIME_W'(DEPARTURE_BOUND));

    a_announcement_after_init :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ann.valid |-> init_done);

    // Stamp every announcement not cancelled, and pair the stamps with the
    // data frames in order
    localparam int unsigned LEAD_DEPTH = 8;

    int unsigned clock_count;
    int unsigned ann_stamp   [LEAD_DEPTH];
    int unsigned stamp_head;
    int unsigned stamp_count;
    logic        data_start;
    logic        rd_cancel;
    int unsigned start_lead;

    assign data_start = tx_path.ctrl[0] && (tx_path.data[7:0] == XGMII_START) && tx_path_meta.data;
    assign rd_cancel  = ann_cancel.valid;
    assign start_lead = clock_count - ann_stamp[stamp_head];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clock_count <= 0;
        stamp_head  <= 0;
        stamp_count <= 0;
      end else begin
        clock_count <= clock_count + 1;
        if (ann.valid)
          ann_stamp[(stamp_head+stamp_count-int'(rd_cancel))%LEAD_DEPTH] <= clock_count;
        if (data_start && (stamp_count != 0)) stamp_head <= (stamp_head + 1) % LEAD_DEPTH;
        stamp_count <= stamp_count + int'(ann.valid) - int'(rd_cancel && (stamp_count != 0)) -
            int'(data_start && (stamp_count != 0));
      end
    end

    a_announcement_lead :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      data_start && (stamp_count != 0) |-> start_lead >= ANNOUNCE_LEAD);
`endif
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Count the clocks of a configuration access up to its answer
  logic [5:0] answer_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answer_age <= '0;
    else if (!cfg_req.valid || (cfg_req.unit != GEP_U_CRYPT) || cfg_rsp.ack) answer_age <= '0;
    else if (answer_age != '1) answer_age <= answer_age + 1'b1;
  end

  a_config_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) answer_age < 6'(ANSWER_BOUND));
`endif

endmodule
