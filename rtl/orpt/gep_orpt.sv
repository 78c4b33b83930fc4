// ONU priority queues and REPORT builder

module gep_orpt
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type tx_beat_t = gep_tx_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,

    input gep_now_t now,

    // Host ingress
    input  logic [31:0] s_axis_tdata,
    input  logic [ 3:0] s_axis_tkeep,
    input  logic        s_axis_tlast,
    input  logic [ 2:0] s_axis_tuser,
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,

    // Grants and REPORT values
    input  gep_grant_exec_t grant_exec,
    input  gep_llid_t       onu_llid,
    output gep_onu_report_t onu_report,

    // Frames to send
    input  tx_beat_t mpcp_beat,
    input  logic     mpcp_valid,
    output logic     mpcp_ready,
    input  tx_beat_t host_beat,
    input  logic     host_valid,
    output logic     host_ready,
    output tx_beat_t mac_beat,
    output logic     mac_valid,
    input  logic     mac_ready
);

  localparam int unsigned QUEUES = ONU_QUEUES;
  localparam int unsigned QW = $clog2(QUEUES);
  localparam int unsigned AW = CFG.orpt_aw;
  localparam int unsigned REGION_AW = AW - QW;
  localparam int unsigned REGION_WORDS = 1 << REGION_AW;
  localparam int unsigned DPTR_W = REGION_AW + 1;
  localparam int unsigned RING_AW = 7;
  localparam int unsigned RPTR_W = RING_AW + 1;
  localparam int unsigned RING_FRAMES = 1 << RING_AW;
  localparam int unsigned BYTES_W = 11;
  localparam int unsigned TQ_W = 12;
  localparam int unsigned RING_W = BYTES_W + TQ_W;
  localparam int unsigned WORD_W = 68;
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_AW = 2;
  localparam int unsigned MIN_FRAME = 60;
  localparam int unsigned MUL_A_W = BYTES_W + 2;
  localparam int unsigned CHARGE_W = MUL_A_W;

  localparam logic [9:0] REG_STRETCH = 10'd0;
  localparam logic [9:0] REG_OVERHEAD = 10'd1;
  localparam logic [9:0] REG_TAIL = 10'd2;
  localparam logic [9:0] REG_MPCP_BYTES = 10'd3;
  localparam logic [9:0] REG_HOST_BYTES = 10'd4;
  localparam logic [9:0] REG_MPCP_WAIT = 10'd5;
  localparam logic [9:0] REG_THRESHOLD = 10'd8;
  localparam logic [9:0] REG_QUEUE = 10'd16;
  localparam logic [9:0] REG_STATUS = 10'd24;

  function automatic logic [2:0] keep_bytes(logic [3:0] keep);
    return 3'(keep[0]) + 3'(keep[1]) + 3'(keep[2]) + 3'(keep[3]);
  endfunction

  // Queue pointers

  logic [QUEUES-1:0][DPTR_W-1:0] data_head;
  logic [QUEUES-1:0][DPTR_W-1:0] data_tail;
  logic [QUEUES-1:0][RPTR_W-1:0] ring_head;
  logic [QUEUES-1:0][RPTR_W-1:0] ring_tail;
  logic [QUEUES-1:0]             queue_nonempty;

  for (genvar q = 0; q < QUEUES; q++) begin : g_nonempty
    assign queue_nonempty[q] = ring_head[q] != ring_tail[q];
  end

  logic unused_inputs;

  assign unused_inputs = ^{cfg_req.table_id};

  // Configuration registers

  logic [        15:0]       stretch;
  logic [         7:0]       overhead;
  logic [         7:0]       tail_tq;
  logic [   BYTES_W:0]       mpcp_bytes;
  logic [   BYTES_W:0]       host_bytes;
  logic [         4:0]       mpcp_wait;
  logic [ONU_SETS-1:0][15:0] threshold;
  logic                      grant_open;
  logic                      cfg_hit;
  logic [      QW-1:0]       cfg_queue;

  assign cfg_hit   = cfg_req.valid && (cfg_req.unit == GEP_U_ORPT) && !cfg_rsp.ack;
  assign cfg_queue = cfg_req.index[QW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp    <= '0;
      stretch    <= 16'd3748;
      overhead   <= 8'd24;
      tail_tq    <= 8'd2;
      mpcp_bytes <= 12'd89;
      host_bytes <= 12'd1514;
      mpcp_wait  <= 5'd16;
      threshold  <= {16'd65535, 16'd6000, 16'd4000, 16'd2000};
    end else begin
      cfg_rsp <= '0;
      if (cfg_hit) begin
        cfg_rsp.ack <= 1'b1;
        if (cfg_req.is_table || (|cfg_req.index[15:10])) begin
          cfg_rsp.err <= 1'b1;
        end else if (cfg_req.index[9:2] == REG_THRESHOLD[9:2]) begin
          if (cfg_req.write) threshold[cfg_req.index[1:0]] <= cfg_req.wdata[15:0];
          cfg_rsp.rdata[15:0] <= threshold[cfg_req.index[1:0]];
        end else if (cfg_req.index[9:3] == REG_QUEUE[9:3]) begin
          cfg_rsp.rdata[RPTR_W-1:0] <= ring_tail[cfg_queue] - ring_head[cfg_queue];
          cfg_rsp.rdata[16+:DPTR_W] <= data_tail[cfg_queue] - data_head[cfg_queue];
        end else begin
          case (cfg_req.index[9:0])
            REG_STRETCH: begin
              if (cfg_req.write) stretch <= cfg_req.wdata[15:0];
              cfg_rsp.rdata[15:0] <= stretch;
            end
            REG_OVERHEAD: begin
              if (cfg_req.write) overhead <= cfg_req.wdata[7:0];
              cfg_rsp.rdata[7:0] <= overhead;
            end
            REG_TAIL: begin
              if (cfg_req.write) tail_tq <= cfg_req.wdata[7:0];
              cfg_rsp.rdata[7:0] <= tail_tq;
            end
            REG_MPCP_BYTES: begin
              if (cfg_req.write) mpcp_bytes <= cfg_req.wdata[BYTES_W:0];
              cfg_rsp.rdata[BYTES_W:0] <= mpcp_bytes;
            end
            REG_HOST_BYTES: begin
              if (cfg_req.write) host_bytes <= cfg_req.wdata[BYTES_W:0];
              cfg_rsp.rdata[BYTES_W:0] <= host_bytes;
            end
            REG_MPCP_WAIT: begin
              if (cfg_req.write) mpcp_wait <= cfg_req.wdata[4:0];
              cfg_rsp.rdata[4:0] <= mpcp_wait;
            end
            REG_STATUS: begin
              cfg_rsp.rdata[QUEUES-1:0] <= onu_report.busy;
              cfg_rsp.rdata[8]          <= grant_open;
            end
            default: cfg_rsp.err <= 1'b1;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= 1'b1;
  end

  // Share one multiply between ingress and the fixed charges
  // The operand, the product and the rounding each take one stage. A 12-bit charge and the
  // overhead reach 4,350 bytes, so the operand has 13 bits, and as the stretch is below one
  // the charge in TQ never needs more.

  typedef enum logic [1:0] {
    MUL_FRAME = 2'd0,
    MUL_MPCP  = 2'd1,
    MUL_HOST  = 2'd2
  } mul_use_e;

  logic     [ MUL_A_W-1:0] mul_bytes;
  mul_use_e                mul_use;
  logic     [ MUL_A_W-1:0] mul_wire;
  mul_use_e                mul_wire_use;
  logic     [MUL_A_W+15:0] mul_product;
  mul_use_e                mul_product_use;
  logic     [CHARGE_W-1:0] mul_tq;
  logic                    frame_mul;
  logic                    charge_toggle;
  logic     [CHARGE_W-1:0] mpcp_charge;
  logic     [CHARGE_W-1:0] host_charge;
  logic     [   BYTES_W:0] frame_total;

  always_comb begin
    if (frame_mul) begin
      mul_use   = MUL_FRAME;
      mul_bytes = MUL_A_W'(frame_total);
    end else if (charge_toggle) begin
      mul_use   = MUL_HOST;
      mul_bytes = MUL_A_W'(host_bytes);
    end else begin
      mul_use   = MUL_MPCP;
      mul_bytes = MUL_A_W'(mpcp_bytes);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_wire        <= '0;
      mul_wire_use    <= MUL_FRAME;
      mul_product     <= '0;
      mul_product_use <= MUL_FRAME;
      charge_toggle   <= 1'b0;
      mpcp_charge     <= '1;
      host_charge     <= '1;
    end else begin
      mul_wire <= ((mul_bytes < MUL_A_W'(MIN_FRAME)) ? MUL_A_W'(MIN_FRAME) : mul_bytes) +
                  MUL_A_W'(overhead);
      mul_wire_use <= mul_use;
      mul_product <= mul_wire * stretch;
      mul_product_use <= mul_wire_use;
      if (!frame_mul) charge_toggle <= !charge_toggle;
      if (mul_product_use == MUL_MPCP) mpcp_charge <= mul_tq;
      if (mul_product_use == MUL_HOST) host_charge <= mul_tq;
    end
  end

  // Round up to whole TQ
  assign mul_tq = mul_product[MUL_A_W+15:16] + CHARGE_W'(mul_product[15:0] != '0);

  // Ingress

  typedef enum logic [2:0] {
    IN_RECV   = 3'd0,
    IN_WIRE   = 3'd1,
    IN_MUL    = 3'd2,
    IN_ROUND  = 3'd3,
    IN_COMMIT = 3'd4,
    IN_DONE   = 3'd5
  } in_state_e;

  typedef struct packed {
    logic [AW-1:0]     addr;
    logic [WORD_W-1:0] word;
  } wr_entry_t;

  in_state_e                in_state;
  logic                     in_frame;
  logic                     in_drop;
  logic      [      QW-1:0] in_queue;
  logic      [  DPTR_W-1:0] in_ptr;
  logic                     half_full;
  logic      [        31:0] low_half;
  logic      [        15:0] in_bytes;
  logic      [        15:0] next_bytes;
  logic      [    TQ_W-1:0] frame_tq;
  logic                     ring_full;
  logic                     beat_take;
  logic                     beat_first;
  logic      [      QW-1:0] beat_queue;
  logic      [  DPTR_W-1:0] beat_ptr;
  logic      [         2:0] beat_bytes;
  logic                     word_emit;
  logic      [  WORD_W-1:0] word_out;
  logic                     word_room;
  logic                     in_oversize;
  logic      [         7:0] over_after;

  wr_entry_t [WQ_DEPTH-1:0] wq_mem;
  logic      [     WQ_AW:0] wq_wp;
  logic      [     WQ_AW:0] wq_rp;
  logic      [     WQ_AW:0] wq_count;
  logic                     wq_push;
  logic                     wq_pop;
  wr_entry_t                wq_head;
  logic                     write_slot;

  assign wq_count = wq_wp - wq_rp;
  assign wq_head = wq_mem[wq_rp[WQ_AW-1:0]];
  assign s_axis_tready = core_ready && (in_state == IN_RECV) && (wq_count < (WQ_AW + 1)'(WQ_DEPTH));
  assign beat_take = s_axis_tvalid && s_axis_tready;
  assign beat_first = !in_frame && !in_drop;
  assign beat_queue = beat_first ? QW'(s_axis_tuser) : in_queue;
  assign beat_ptr = beat_first ? data_tail[beat_queue] : in_ptr;
  assign beat_bytes = keep_bytes(s_axis_tkeep);
  assign next_bytes = (beat_first ? 16'd0 : in_bytes) + 16'(beat_bytes);
  assign word_room = (beat_ptr - data_head[beat_queue]) != DPTR_W'(REGION_WORDS);
  assign in_oversize = !beat_first && over_after[beat_bytes];
  assign frame_total = (BYTES_W + 1)'(in_bytes);

  // Compare the count for every beat size ahead of the beat
  // The sum with the beat's byte count is never formed here, to keep TKEEP off the adder.
  always_comb begin
    for (int k = 0; k < 8; k++) over_after[k] = in_bytes > 16'(MAX_FRAME_BYTES - k);
  end

  // Drop the rest of a frame cut by a core reset
  // The host may still be inside a frame when the core comes out of reset, so every beat up to
  // and including the first TLAST is taken and thrown away, and counted once.
  logic resync;
  logic resync_end;

  assign resync_end = resync && beat_take && s_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) resync <= 1'b1;
    else if (resync_end) resync <= 1'b0;
  end

  // Pack beats into words
  always_comb begin
    word_emit = 1'b0;
    word_out  = '0;
    if (beat_take && !resync && (in_frame || beat_first)) begin
      if (!half_full || beat_first) begin
        word_emit = s_axis_tlast;
        word_out  = {1'b1, beat_bytes - 3'd1, 32'd0, s_axis_tdata};
      end else begin
        word_emit = 1'b1;
        word_out  = {s_axis_tlast, beat_bytes + 3'd3, s_axis_tdata, low_half};
      end
    end
  end

  assign wq_push = word_emit && word_room && !in_oversize;

  always_ff @(posedge clk) begin
    if (wq_push)
      wq_mem[wq_wp[WQ_AW-1:0]] <= '{addr: {beat_queue, beat_ptr[REGION_AW-1:0]}, word: word_out};
  end

  logic ring_write;
  logic drop_event;
  logic discard_event;
  logic commit_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state   <= IN_RECV;
      in_frame   <= 1'b0;
      in_drop    <= 1'b0;
      in_queue   <= '0;
      in_ptr     <= '0;
      half_full  <= 1'b0;
      low_half   <= '0;
      in_bytes   <= '0;
      frame_tq   <= '0;
      ring_full  <= 1'b0;
      drop_event <= 1'b0;
    end else begin
      drop_event <= 1'b0;
      case (in_state)
        IN_RECV: begin
          if (beat_take && !resync) begin
            in_bytes <= next_bytes;
            if (beat_first) in_queue <= beat_queue;
            if (in_frame || beat_first) begin
              if ((word_emit && !word_room) || in_oversize) begin
                in_frame <= 1'b0;
                in_drop  <= 1'b1;
              end else begin
                in_frame <= 1'b1;
                if (wq_push) in_ptr <= beat_ptr + 1'b1;
                else in_ptr <= beat_ptr;
                if (!half_full || beat_first) low_half <= s_axis_tdata;
                half_full <= (!half_full || beat_first) && !s_axis_tlast;
              end
            end else begin
              in_drop <= 1'b1;
            end
            if (s_axis_tlast) begin
              in_frame  <= 1'b0;
              in_drop   <= 1'b0;
              half_full <= 1'b0;
              if (in_drop || (word_emit && !word_room) || in_oversize) drop_event <= 1'b1;
              else in_state <= IN_WIRE;
            end
          end
        end
        IN_WIRE: in_state <= IN_MUL;
        IN_MUL:  in_state <= IN_ROUND;
        IN_ROUND: begin
          frame_tq  <= TQ_W'(mul_tq);
          ring_full <= (ring_tail[in_queue] - ring_head[in_queue]) == RPTR_W'(RING_FRAMES);
          in_state  <= IN_COMMIT;
        end
        IN_COMMIT: begin
          if (ring_full) begin
            drop_event <= 1'b1;
            in_state   <= IN_RECV;
          end else if (ring_write) begin
            in_state <= IN_DONE;
          end
        end
        IN_DONE: in_state <= IN_RECV;
        default: in_state <= IN_RECV;
      endcase
    end
  end

  assign frame_mul = in_state == IN_WIRE;

  // Commit once every word of the frame is in the RAM and the ring entry is written
  assign ring_write = (in_state == IN_COMMIT) && !ring_full && (wq_count == '0);
  assign commit_valid = in_state == IN_DONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_event <= 1'b0;
      cnt_evt       <= '0;
    end else begin
      discard_event <= resync_end;
      cnt_evt       <= '0;
      if (drop_event) begin
        cnt_evt <= '{valid: 1'b1, id: CNT_ORPT_DROP, llid: LLID_BCAST, amount: in_bytes};
      end else if (discard_event) begin
        cnt_evt <= '{valid: 1'b1, id: CNT_DSQ_RESET_DISCARD, llid: LLID_BCAST, amount: '0};
      end
    end
  end

  // Data RAM, writes in even cycles and reads in odd cycles

  logic              read_issue;
  logic [    QW-1:0] read_queue;
  logic              read_pending;
  logic              read_valid;
  logic [WORD_W-1:0] ram_rdata;
  logic [WORD_W-1:0] read_word;
  logic              ram_en;
  logic              ram_we;
  logic [    AW-1:0] ram_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_slot <= 1'b1;
    else write_slot <= !write_slot;
  end

  assign wq_pop   = write_slot && (wq_count != '0);
  assign ram_en   = wq_pop || read_issue;
  assign ram_we   = wq_pop;
  assign ram_addr = wq_pop ? wq_head.addr : {read_queue, data_head[read_queue][REGION_AW-1:0]};

  gep_ram_sp #(
      .DEPTH(CFG.orpt_words),
      .WIDTH(WORD_W),
      .MACRO(1'b0)
  ) u_data (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(wq_head.word),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (read_pending) read_word <= ram_rdata;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wp        <= '0;
      wq_rp        <= '0;
      read_pending <= 1'b0;
      read_valid   <= 1'b0;
    end else begin
      if (wq_push) wq_wp <= wq_wp + 1'b1;
      if (wq_pop) wq_rp <= wq_rp + 1'b1;
      read_pending <= read_issue;
      read_valid   <= read_pending;
    end
  end

  // Arbitrate the frame-length ring
  // The ingress write goes first, then head refreshes, then the boundary engine.

  logic                               ring_en;
  logic                               ring_we;
  logic [QW+RING_AW-1:0]              ring_addr;
  logic [    RING_W-1:0]              ring_rdata;
  logic [    RING_W-1:0]              ring_word;
  logic                               engine_req;
  logic [QW+RING_AW-1:0]              engine_addr;
  logic                               engine_grant;
  logic                               refresh_req;
  logic [        QW-1:0]              refresh_queue;
  logic                               refresh_issue;
  logic                               refresh_pending;
  logic                               refresh_valid;
  logic [        QW-1:0]              refresh_pending_queue;
  logic [        QW-1:0]              refresh_valid_queue;
  logic                               engine_pending;
  logic                               engine_valid;
  logic                               dequeue_valid;
  logic [        QW-1:0]              dequeue_queue;

  logic [    QUEUES-1:0]              head_valid;
  logic [    QUEUES-1:0][BYTES_W-1:0] head_bytes;
  logic [    QUEUES-1:0][   TQ_W-1:0] head_tq;
  logic [    QUEUES-1:0]              refresh_busy;

  always_comb begin
    refresh_req   = 1'b0;
    refresh_queue = '0;
    for (int q = QUEUES - 1; q >= 0; q--) begin
      if (queue_nonempty[q] && !head_valid[q] && !refresh_busy[q]) begin
        refresh_req   = 1'b1;
        refresh_queue = QW'(q);
      end
    end
  end

  assign refresh_issue = refresh_req && !ring_write;
  assign engine_grant  = !ring_write && !refresh_req;
  assign ring_en       = ring_write || refresh_issue || (engine_req && engine_grant);
  assign ring_we       = ring_write;

  always_comb begin
    if (ring_write) ring_addr = {in_queue, ring_tail[in_queue][RING_AW-1:0]};
    else if (refresh_req) ring_addr = {refresh_queue, ring_head[refresh_queue][RING_AW-1:0]};
    else ring_addr = engine_addr;
  end

  gep_ram_sp #(
      .DEPTH(QUEUES * RING_FRAMES),
      .WIDTH(RING_W),
      .MACRO(1'b0)
  ) u_ring (
      .clk  (clk),
      .en   (ring_en),
      .we   (ring_we),
      .addr (ring_addr),
      .wdata({in_bytes[BYTES_W-1:0], frame_tq}),
      .rdata(ring_rdata)
  );

  always_ff @(posedge clk) begin
    if (refresh_pending || engine_pending) ring_word <= ring_rdata;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_pending       <= 1'b0;
      refresh_valid         <= 1'b0;
      refresh_pending_queue <= '0;
      refresh_valid_queue   <= '0;
      engine_pending        <= 1'b0;
      engine_valid          <= 1'b0;
      refresh_busy          <= '0;
      head_valid            <= '0;
      head_bytes            <= '0;
      head_tq               <= '0;
    end else begin
      refresh_pending       <= refresh_issue;
      refresh_pending_queue <= refresh_queue;
      refresh_valid         <= refresh_pending;
      refresh_valid_queue   <= refresh_pending_queue;
      engine_pending        <= engine_req && engine_grant;
      engine_valid          <= engine_pending;
      if (refresh_issue) refresh_busy[refresh_queue] <= 1'b1;
      if (refresh_valid) begin
        refresh_busy[refresh_valid_queue] <= 1'b0;
        head_valid[refresh_valid_queue]   <= 1'b1;
        head_bytes[refresh_valid_queue]   <= ring_word[TQ_W+:BYTES_W];
        head_tq[refresh_valid_queue]      <= ring_word[TQ_W-1:0];
      end
      if (dequeue_valid) head_valid[dequeue_queue] <= 1'b0;
    end
  end

  // Queue pointer updates

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_head <= '0;
      data_tail <= '0;
      ring_head <= '0;
      ring_tail <= '0;
    end else begin
      if (read_issue) data_head[read_queue] <= data_head[read_queue] + 1'b1;
      if (dequeue_valid) ring_head[dequeue_queue] <= ring_head[dequeue_queue] + 1'b1;
      if (commit_valid) begin
        data_tail[in_queue] <= in_ptr;
        ring_tail[in_queue] <= ring_tail[in_queue] + 1'b1;
      end
    end
  end

  // REPORT boundaries

  gep_orpt_report #(
      .QUEUES (QUEUES),
      .SETS   (ONU_SETS),
      .RING_AW(RING_AW),
      .BYTES_W(BYTES_W),
      .TQ_W   (TQ_W)
  ) u_report (
      .clk          (clk),
      .rst_n        (rst_n),
      .threshold    (threshold),
      .ring_head    (ring_head),
      .ring_tail    (ring_tail),
      .commit_valid (commit_valid),
      .commit_queue (in_queue),
      .dequeue_valid(dequeue_valid),
      .dequeue_queue(dequeue_queue),
      .dequeue_bytes(head_bytes[dequeue_queue]),
      .dequeue_tq   (head_tq[dequeue_queue]),
      .ring_req     (engine_req),
      .ring_addr    (engine_addr),
      .ring_grant   (engine_grant),
      .ring_rvalid  (engine_valid),
      .ring_rdata   (ring_word),
      .onu_report   (onu_report)
  );

  // Grant packing

  gep_orpt_tx #(
      .tx_beat_t(tx_beat_t),
      .QUEUES   (QUEUES),
      .BYTES_W  (BYTES_W),
      .TQ_W     (TQ_W),
      .CHARGE_W (CHARGE_W)
  ) u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_ready    (core_ready),
      .now           (now),
      .grant_exec    (grant_exec),
      .onu_llid      (onu_llid),
      .mpcp_charge   (mpcp_charge),
      .host_charge   (host_charge),
      .tail_tq       (tail_tq),
      .mpcp_wait     (mpcp_wait),
      .queue_nonempty(queue_nonempty),
      .head_valid    (head_valid),
      .head_bytes    (head_bytes),
      .head_tq       (head_tq),
      .dequeue_valid (dequeue_valid),
      .dequeue_queue (dequeue_queue),
      .read_slot     (!write_slot),
      .read_issue    (read_issue),
      .read_queue    (read_queue),
      .read_valid    (read_valid),
      .read_word     (read_word),
      .mpcp_beat     (mpcp_beat),
      .mpcp_valid    (mpcp_valid),
      .mpcp_ready    (mpcp_ready),
      .host_beat     (host_beat),
      .host_valid    (host_valid),
      .host_ready    (host_ready),
      .mac_beat      (mac_beat),
      .mac_valid     (mac_valid),
      .mac_ready     (mac_ready),
      .grant_open    (grant_open)
  );

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    wq_push |-> wq_count < (WQ_AW + 1)'(WQ_DEPTH));

  a_one_counter_event :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(drop_event && discard_event));

  a_no_write_while_resync :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) resync |-> !wq_push);

  a_axis_idle_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |-> !s_axis_tready);

  a_dequeue_has_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    dequeue_valid |-> queue_nonempty[dequeue_queue] && head_valid[dequeue_queue]);

  a_read_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    read_issue |-> data_head[read_queue] != data_tail[read_queue]);

  // A data frame of 2,000 bytes with the largest overhead is 2,255 TQ at most
  a_frame_tq_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (in_state == IN_ROUND) |-> (mul_tq >> TQ_W) == '0);

  a_ring_write_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ring_write |-> !refresh_issue);

  for (genvar q = 0; q < QUEUES; q++) begin : g_assert
    a_region_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      (data_tail[q] - data_head[q]) <= DPTR_W'(REGION_WORDS));

    a_ring_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      (ring_tail[q] - ring_head[q]) <= RPTR_W'(RING_FRAMES));
  end
`endif

endmodule
