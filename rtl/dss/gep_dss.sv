// Downstream scheduler

module gep_dss
  import gep_pkg::*;
  import gep_dss_pkg::*;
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
    output gep_irq_t     irq_evt,

    input gep_now_t now,

    // Queue side
    input  gep_llid_msg_t    nonempty,
    output gep_dsq_rd_req_t  rd_req,
    output logic             rd_req_valid,
    input  logic             rd_req_ready,
    input  tx_beat_t         rd_beat,
    input  logic             rd_valid,
    output logic             rd_ready,
    input  gep_dsq_rd_done_t rd_done,

    // Control frames
    input  tx_beat_t mpcp_beat,
    input  logic     mpcp_valid,
    output logic     mpcp_ready,
    input  tx_beat_t host_beat,
    input  logic     host_valid,
    output logic     host_ready,

    // MAC
    output tx_beat_t mac_beat,
    output logic     mac_valid,
    input  logic     mac_ready,

    output gep_gate_late_t gate_late
);

  localparam int unsigned LLIDS = CFG.llids;
  localparam int unsigned ENTRIES = LLIDS;
  localparam int unsigned IDX_W = CFG.llid_aw + 1;
  localparam logic [IDX_W-1:0] BCAST_IDX = IDX_W'(LLIDS);

  localparam int unsigned REG_STATUS = 0;
  localparam int unsigned REG_CAL_SHIFT = 1;
  localparam int unsigned REG_SWEEP_INTERVAL = 2;
  localparam logic [3:0] TBL_SHAPING = 4'd0;
  localparam logic [3:0] TBL_SERVICE = 4'd1;
  localparam logic [3:0] TBL_LINKS = 4'd2;

  typedef logic [IDX_W-1:0] idx_t;

  // Map the broadcast queue to the entry after the last LLID
  function automatic idx_t to_idx(gep_llid_t llid);
    return (llid == LLID_BCAST) ? BCAST_IDX : idx_t'(llid);
  endfunction

  function automatic gep_llid_t to_llid(idx_t idx);
    return (idx == BCAST_IDX) ? LLID_BCAST : gep_llid_t'(idx);
  endfunction

  function automatic logic llid_ok(gep_llid_t llid);
    return (llid == LLID_BCAST) || (32'(llid) < LLIDS);
  endfunction

  // Transmit selection

  logic      late_evt;
  gep_llid_t late_llid;

  gep_dss_tx #(
      .tx_beat_t(tx_beat_t)
  ) u_tx (
      .clk       (clk),
      .rst_n     (rst_n),
      .core_ready(core_ready),
      .now_tq    (now.tq),
      .mpcp_beat (mpcp_beat),
      .mpcp_valid(mpcp_valid),
      .mpcp_ready(mpcp_ready),
      .host_beat (host_beat),
      .host_valid(host_valid),
      .host_ready(host_ready),
      .data_beat (rd_beat),
      .data_valid(rd_valid),
      .data_ready(rd_ready),
      .mac_beat  (mac_beat),
      .mac_valid (mac_valid),
      .mac_ready (mac_ready),
      .gate_late (gate_late),
      .late_evt  (late_evt),
      .late_llid (late_llid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt <= '0;
      irq_evt <= '0;
    end else begin
      cnt_evt                <= '0;
      irq_evt                <= '0;
      cnt_evt.valid          <= late_evt;
      cnt_evt.id             <= CNT_DSS_GATE_LATE;
      cnt_evt.llid           <= late_llid;
      irq_evt[IRQ_GATE_LATE] <= late_evt;
    end
  end

  // Registers

  logic     [                 3:0] cal_shift;
  logic     [                 3:0] cfg_q_table;
  logic     [                31:0] sweep_interval;

  // Service pipeline

  logic                            svc_init_done;
  logic                            start_req;
  idx_t                            start_idx;
  logic                            start_owner;
  logic                            start_grant;
  logic                            res_valid;
  logic                            res_owner;
  idx_t                            res_idx;
  svc_t                            res_state;
  shaping_t                        res_shaping;
  logic                            end_req;
  idx_t                            end_idx;
  svc_t                            end_state;
  logic                            end_grant;
  logic                            sweep_req;
  idx_t                            sweep_idx;
  logic                            sweep_grant;
  logic                            svc_cfg_req;
  logic                            svc_cfg_grant;
  logic                            svc_cfg_valid;
  logic     [               127:0] svc_cfg_data;
  logic                            shaping_wr;
  idx_t                            cfg_idx;
  logic     [$bits(shaping_t)-1:0] cfg_wdata;

  gep_dss_svc #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_svc (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_tq        (now.tq),
      .init_done     (svc_init_done),
      .start_req     (start_req),
      .start_idx     (start_idx),
      .start_owner   (start_owner),
      .start_grant   (start_grant),
      .res_valid     (res_valid),
      .res_owner     (res_owner),
      .res_idx       (res_idx),
      .res_state     (res_state),
      .res_shaping   (res_shaping),
      .end_req       (end_req),
      .end_idx       (end_idx),
      .end_state     (end_state),
      .end_grant     (end_grant),
      .sweep_req     (sweep_req),
      .sweep_idx     (sweep_idx),
      .sweep_grant   (sweep_grant),
      .cfg_rd_req    (svc_cfg_req),
      .cfg_rd_shaping(cfg_q_table == TBL_SHAPING),
      .cfg_rd_idx    (cfg_idx),
      .cfg_rd_grant  (svc_cfg_grant),
      .cfg_rd_valid  (svc_cfg_valid),
      .cfg_rd_data   (svc_cfg_data),
      .cfg_wr        (shaping_wr),
      .cfg_wr_idx    (cfg_idx),
      .cfg_wr_data   (shaping_t'(cfg_wdata))
  );

  // List step

  logic                  list_init_done;
  logic                  lop_req;
  list_op_e              lop_kind;
  idx_t                  lop_idx;
  logic                  lop_owes;
  logic     [CAL_AW-1:0] lop_offset;
  logic                  lop_grant;
  logic                  ne_hold;
  logic                  sched_idle;
  logic                  bypass_valid;
  idx_t                  bypass_idx;
  logic                  deq_req;
  logic                  deq_grant;
  logic                  deq_rsp_valid;
  logic                  deq_rsp_found;
  idx_t                  deq_rsp_idx;
  logic                  active_valid;
  logic                  list_cfg_req;
  logic                  list_cfg_grant;
  logic                  list_cfg_valid;
  logic     [     127:0] list_cfg_data;

  gep_dss_list #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .now_tq       (now.tq),
      .cal_shift    (cal_shift),
      .init_done    (list_init_done),
      .op_req       (lop_req),
      .op_kind      (lop_kind),
      .op_idx       (lop_idx),
      .op_owes      (lop_owes),
      .op_offset    (lop_offset),
      .op_grant     (lop_grant),
      .ne_valid     (nonempty.valid && llid_ok(nonempty.llid)),
      .ne_idx       (to_idx(nonempty.llid)),
      .ne_hold      (ne_hold),
      .sched_idle   (sched_idle),
      .bypass_valid (bypass_valid),
      .bypass_idx   (bypass_idx),
      .deq_req      (deq_req),
      .deq_grant    (deq_grant),
      .deq_rsp_valid(deq_rsp_valid),
      .deq_rsp_found(deq_rsp_found),
      .deq_rsp_idx  (deq_rsp_idx),
      .active_valid (active_valid),
      .cfg_req      (list_cfg_req),
      .cfg_idx      (cfg_idx),
      .cfg_grant    (list_cfg_grant),
      .cfg_rsp_valid(list_cfg_valid),
      .cfg_rsp_data (list_cfg_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done <= 1'b0;
    else if (svc_init_done && list_init_done) init_done <= 1'b1;
  end

  // Queue visit ends towards the list step and the service write-back

  localparam int unsigned VQ_DEPTH = 4;

  typedef struct packed {
    list_op_e          kind;
    idx_t              idx;
    logic              owes;
    logic [CAL_AW-1:0] offset;
  } list_req_t;

  typedef struct packed {
    idx_t idx;
    svc_t state;
  } end_req_t;

  list_req_t       lq_head;
  logic      [2:0] lq_count;
  logic            lq_push;
  list_req_t       lq_in;
  logic            unused_lq_empty;
  logic            unused_lq_full;
  end_req_t        eq_mem          [VQ_DEPTH];
  logic      [1:0] eq_wptr;
  logic      [1:0] eq_rptr;
  logic      [2:0] eq_count;
  logic            eq_push;
  end_req_t        eq_in;

  assign lop_req    = (lq_count != '0);
  assign lop_kind   = lq_head.kind;
  assign lop_idx    = lq_head.idx;
  assign lop_owes   = lq_head.owes;
  assign lop_offset = lq_head.offset;
  assign end_req    = (eq_count != '0);
  assign end_idx    = eq_mem[eq_rptr].idx;
  assign end_state  = eq_mem[eq_rptr].state;

  gep_fifo #(
      .WIDTH($bits(list_req_t)),
      .DEPTH(VQ_DEPTH)
  ) u_list_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (lq_push),
      .wdata(lq_in),
      .pop  (lop_grant),
      .rdata(lq_head),
      .empty(unused_lq_empty),
      .full (unused_lq_full),
      .count(lq_count)
  );

  // Keep the write-back queue in place, because a visit start searches its entries
  always_ff @(posedge clk) begin
    if (eq_push) eq_mem[eq_wptr] <= eq_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_wptr  <= '0;
      eq_rptr  <= '0;
      eq_count <= '0;
    end else begin
      if (eq_push) eq_wptr <= eq_wptr + 1'b1;
      if (end_grant) eq_rptr <= eq_rptr + 1'b1;
      eq_count <= eq_count + 3'(eq_push) - 3'(end_grant);
    end
  end

  // Hold a visit start until its own write-back has left the FIFO
  logic end_queued;

  always_comb begin
    end_queued = 1'b0;
    for (int entry = 0; entry < VQ_DEPTH; entry++) begin
      if (3'(entry) < eq_count && eq_mem[2'(eq_rptr+2'(entry))].idx == start_idx) end_queued = 1'b1;
    end
  end

  // Track the LLID in service and the one prefetched

  typedef enum logic [2:0] {
    SCH_IDLE,
    SCH_SEND,
    SCH_DECIDE
  } sch_state_e;

  typedef enum logic [2:0] {
    PF_IDLE,
    PF_DEQ,
    PF_DEQ_WAIT,
    PF_START,
    PF_LOAD
  } pf_state_e;

  sch_state_e        sch;
  logic              cur_valid;
  idx_t              cur_idx;
  logic              cur_ready;
  logic              cur_start_pending;
  svc_t              cur_state;
  shaping_t          cur_shaping;

  pf_state_e         pf;
  logic              nxt_valid;
  logic              nxt_blocked;
  idx_t              nxt_idx;
  svc_t              nxt_state;
  shaping_t          nxt_shaping;
  idx_t              pf_idx;

  logic              done_pending;
  gep_len_t          done_bytes;
  logic              done_empty;

  // Retire a visit: compute the calendar slot, then queue both ops
  logic              ret_busy;
  logic              ret_stage2;
  list_op_e          ret_kind;
  idx_t              ret_idx;
  svc_t              ret_state;
  logic       [15:0] ret_inv;
  logic       [15:0] ret_owed;
  logic              ret_owes;
  logic       [31:0] ret_product;
  logic              ret_take_cur;
  list_op_e          ret_cur_kind;
  logic              ret_take_nxt;
  logic              ret_room;

  assign ret_room = !ret_busy && (lq_count <= 3'(VQ_DEPTH - 2)) && (eq_count <= 3'(VQ_DEPTH - 2));

  // Charge the visit
  logic signed [DEFICIT_W-1:0] charged_deficit;
  logic signed [ TOKENS_W-1:0] charged_tokens;
  logic                        shaped;
  logic                        alone;

  logic                        unused_now;
  logic                        unused_bucket;

  assign unused_now = ^now.phase;
  assign unused_bucket = ^cur_shaping.bucket;
  assign shaped = (cur_shaping.rate != '0);
  assign alone = !nxt_valid && (pf == PF_IDLE) && !active_valid;

  // Take the end of a frame in the cycle it arrives
  logic                        done_seen;
  gep_len_t                    done_bytes_now;
  logic                        done_empty_now;
  logic                        goes_on;
  logic signed [DEFICIT_W-1:0] renewed_deficit;

  assign done_seen = rd_done.valid || done_pending;
  assign done_bytes_now = rd_done.valid ? rd_done.bytes : done_bytes;
  assign done_empty_now = rd_done.valid ? rd_done.empty : done_empty;
  assign charged_deficit = cur_state.deficit - DEFICIT_W'(done_bytes_now);
  assign charged_tokens  = shaped ? cur_state.tokens - (TOKENS_W'(done_bytes_now) << TOKEN_FRAC) : cur_state.tokens;
  assign renewed_deficit = charged_deficit + DEFICIT_W'(cur_shaping.quantum);
  assign goes_on         = !done_empty_now && !(shaped && charged_tokens < 0) && (charged_deficit > 0 || alone);

  assign sched_idle = !cur_valid && !nxt_valid && (pf == PF_IDLE);
  assign ne_hold    = rd_done.valid || done_pending || (sch == SCH_DECIDE) || ret_busy || (lq_count != '0);

  // Start visits, bypass first, then the prefetch
  logic start_req_ok;

  assign start_idx    = cur_start_pending ? cur_idx : pf_idx;
  assign start_owner  = cur_start_pending;
  assign start_req_ok = !end_queued && !(ret_busy && ret_idx == start_idx);
  assign start_req    = (cur_start_pending || (pf == PF_START)) && start_req_ok;

  assign deq_req = (pf == PF_DEQ);

  logic rq_valid;
  idx_t rq_idx;

  // A bypass requests its first frame in the cycle it arrives
  logic bypass_now;

  assign bypass_now   = bypass_valid && (sch == SCH_IDLE);
  assign rd_req_valid = rq_valid || bypass_now;
  assign rd_req.llid  = to_llid(rq_valid ? rq_idx : bypass_idx);

  // Compute the calendar offset from the token debt
  logic signed [TOKENS_W-1:0] take_tokens;
  logic [TOKENS_W-1:0] debt;
  logic [15:0] owed_bytes;
  logic [23:0] wait_tq;
  logic [23:0] wait_slots;
  logic [CAL_AW-1:0] offset;

  // Round the debt up to whole bytes as the visit is taken, so that the multiply starts from a register
  assign take_tokens = ret_take_cur ? cur_state.tokens : nxt_state.tokens;
  assign debt = (take_tokens >= 0) ? '0 : TOKENS_W'(-take_tokens) >> TOKEN_FRAC;
  assign owed_bytes = (take_tokens >= 0) ? '0 : (debt >= 32'hffff) ? 16'hffff : 16'(debt) + 16'd1;
  assign wait_tq = 24'(ret_product >> INV_FRAC);
  assign wait_slots = (wait_tq + ((24'd1 << cal_shift) - 24'd1)) >> cal_shift;
  assign offset     = (wait_slots == '0) ? CAL_AW'(1)
      : (wait_slots > 24'(CAL_MAX_OFFSET)) ? CAL_AW'(CAL_MAX_OFFSET) : CAL_AW'(wait_slots);

  always_comb begin
    lq_push = 1'b0;
    eq_push = 1'b0;
    lq_in   = '{kind: ret_kind, idx: ret_idx, owes: ret_owes, offset: offset};
    eq_in   = '{idx: ret_idx, state: ret_state};
    if (ret_stage2) begin
      lq_push = 1'b1;
      eq_push = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch               <= SCH_IDLE;
      cur_valid         <= 1'b0;
      cur_idx           <= '0;
      cur_ready         <= 1'b0;
      cur_start_pending <= 1'b0;
      cur_state         <= '0;
      cur_shaping       <= '0;
      pf                <= PF_IDLE;
      pf_idx            <= '0;
      nxt_valid         <= 1'b0;
      nxt_blocked       <= 1'b0;
      nxt_idx           <= '0;
      nxt_state         <= '0;
      nxt_shaping       <= '0;
      done_pending      <= 1'b0;
      done_bytes        <= '0;
      done_empty        <= 1'b0;
      rq_valid          <= 1'b0;
      rq_idx            <= '0;
      ret_busy          <= 1'b0;
      ret_stage2        <= 1'b0;
      ret_kind          <= LIST_APPEND;
      ret_idx           <= '0;
      ret_state         <= '0;
      ret_inv           <= '0;
      ret_owed          <= '0;
      ret_owes          <= 1'b0;
      ret_product       <= '0;
    end else begin
      if (rq_valid && rd_req_ready) rq_valid <= 1'b0;
      if (start_req && start_grant && cur_start_pending) cur_start_pending <= 1'b0;

      // Latch the end of a frame
      if (rd_done.valid) begin
        done_pending <= 1'b1;
        done_bytes   <= rd_done.bytes;
        done_empty   <= rd_done.empty;
      end

      // Load the state of a bypassed visit
      if (res_valid && res_owner) begin
        cur_state   <= res_state;
        cur_shaping <= res_shaping;
        cur_ready   <= 1'b1;
      end

      // Queue the list op and the write-back
      ret_stage2 <= 1'b0;
      if (ret_stage2) ret_busy <= 1'b0;
      if (ret_busy && !ret_stage2) begin
        ret_product <= 32'(ret_owed) * 32'(ret_inv);
        ret_stage2  <= 1'b1;
      end

      case (sch)
        SCH_IDLE: begin
          if (bypass_valid) begin
            cur_valid         <= 1'b1;
            cur_idx           <= bypass_idx;
            cur_ready         <= 1'b0;
            cur_start_pending <= 1'b1;
            rq_valid          <= !rd_req_ready;
            rq_idx            <= bypass_idx;
            sch               <= SCH_SEND;
          end else if (nxt_valid && !nxt_blocked) begin
            cur_valid   <= 1'b1;
            cur_idx     <= nxt_idx;
            cur_ready   <= 1'b1;
            cur_state   <= nxt_state;
            cur_shaping <= nxt_shaping;
            nxt_valid   <= 1'b0;
            rq_valid    <= 1'b1;
            rq_idx      <= nxt_idx;
            sch         <= SCH_SEND;
          end
        end

        // Post-charge the frame, and request the next one at once when the visit goes on
        SCH_SEND: begin
          if (done_seen && cur_ready && !rq_valid) begin
            done_pending      <= 1'b0;
            cur_state.deficit <= charged_deficit;
            cur_state.tokens  <= charged_tokens;
            if (goes_on) begin
              if (charged_deficit <= 0) cur_state.deficit <= renewed_deficit;
              rq_valid <= 1'b1;
              rq_idx   <= cur_idx;
            end else begin
              sch <= SCH_DECIDE;
            end
          end
        end

        SCH_DECIDE: begin
          if (ret_take_cur) begin
            cur_valid <= 1'b0;
            cur_ready <= 1'b0;
            sch       <= SCH_IDLE;
          end else if (!done_empty && !(shaped && cur_state.tokens < 0) && (cur_state.deficit > 0 || alone)) begin
            // Nobody else waits, so a spent visit goes on with a new quantum
            if (cur_state.deficit <= 0)
              cur_state.deficit <= cur_state.deficit + DEFICIT_W'(cur_shaping.quantum);
            rq_valid <= 1'b1;
            rq_idx   <= cur_idx;
            sch      <= SCH_SEND;
          end
        end

        default: sch <= SCH_IDLE;
      endcase

      if (ret_take_cur) begin
        ret_busy  <= 1'b1;
        ret_kind  <= ret_cur_kind;
        ret_idx   <= cur_idx;
        ret_state <= cur_state;
        ret_inv   <= cur_shaping.inv_rate;
        ret_owed  <= owed_bytes;
        ret_owes  <= shaped && (cur_state.tokens < 0);
        if (ret_cur_kind == LIST_LEAVE) ret_state.deficit <= '0;
      end else if (ret_take_nxt) begin
        ret_busy  <= 1'b1;
        ret_kind  <= LIST_CAL;
        ret_idx   <= nxt_idx;
        ret_state <= nxt_state;
        ret_inv   <= nxt_shaping.inv_rate;
        ret_owed  <= owed_bytes;
        ret_owes  <= 1'b1;
        nxt_valid <= 1'b0;
      end

      // Prefetch the head of the active list
      case (pf)
        PF_IDLE: begin
          if (!nxt_valid && active_valid && !bypass_valid) pf <= PF_DEQ;
        end
        PF_DEQ: begin
          if (deq_grant) pf <= PF_DEQ_WAIT;
        end
        PF_DEQ_WAIT: begin
          if (deq_rsp_valid) begin
            pf_idx <= deq_rsp_idx;
            pf     <= deq_rsp_found ? PF_START : PF_IDLE;
          end
        end
        PF_START: begin
          if (start_grant && !cur_start_pending) pf <= PF_LOAD;
        end
        PF_LOAD: begin
          if (res_valid && !res_owner) begin
            nxt_valid   <= 1'b1;
            nxt_idx     <= res_idx;
            nxt_state   <= res_state;
            nxt_shaping <= res_shaping;
            nxt_blocked <= (res_shaping.rate != '0) && (res_state.tokens < 0);
            pf          <= PF_IDLE;
          end
        end
        default: pf <= PF_IDLE;
      endcase
    end
  end

  // End the visit: queue empty, shaper out of tokens, or deficit used up
  always_comb begin
    ret_take_cur = 1'b0;
    ret_cur_kind = LIST_APPEND;
    if (sch == SCH_DECIDE && ret_room) begin
      if (done_empty) begin
        ret_take_cur = 1'b1;
        ret_cur_kind = LIST_LEAVE;
      end else if (shaped && cur_state.tokens < 0) begin
        ret_take_cur = 1'b1;
        ret_cur_kind = LIST_CAL;
      end else if (cur_state.deficit <= 0 && !alone) begin
        ret_take_cur = 1'b1;
        ret_cur_kind = LIST_APPEND;
      end
    end
  end

  // A shaper-blocked prefetch goes to the calendar when the retire path is free
  assign ret_take_nxt = !ret_take_cur && ret_room && nxt_valid && nxt_blocked;

  // Refresh sweep

  logic [31:0] sweep_timer;

  // Count up so that a new interval applies at once
  assign sweep_req = init_done && (sweep_timer >= sweep_interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_timer <= '0;
      sweep_idx   <= '0;
    end else if (sweep_grant) begin
      sweep_timer <= '0;
      sweep_idx   <= (sweep_idx == BCAST_IDX) ? '0 : sweep_idx + 1'b1;
    end else if (!sweep_req) begin
      sweep_timer <= sweep_timer + 1'b1;
    end
  end

  // Configuration bus

  typedef enum logic [1:0] {
    CFG_IDLE,
    CFG_EXEC,
    CFG_READ,
    CFG_WAIT
  } cfg_state_e;

  cfg_state_e                  cfg_state;
  logic                        cfg_done;
  logic                        cfg_is_table;
  logic                        cfg_write;
  logic       [          15:0] cfg_index;
  logic                        cfg_index_ok;
  logic                        cfg_table_read;
  logic                        cfg_ack;
  logic                        cfg_err;
  logic       [CFG_DATA_W-1:0] cfg_rdata;

  assign cfg_index_ok = (cfg_index == 16'(LLID_BCAST)) || (32'(cfg_index) < LLIDS);
  assign cfg_idx = to_idx(gep_llid_t'(cfg_index));
  assign cfg_table_read = cfg_is_table && !cfg_write && cfg_index_ok
      && (cfg_q_table == TBL_SHAPING || cfg_q_table == TBL_SERVICE || cfg_q_table == TBL_LINKS);
  assign svc_cfg_req = (cfg_state == CFG_READ) && (cfg_q_table != TBL_LINKS);
  assign list_cfg_req = (cfg_state == CFG_READ) && (cfg_q_table == TBL_LINKS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state      <= CFG_IDLE;
      cfg_done       <= 1'b0;
      cfg_is_table   <= 1'b0;
      cfg_write      <= 1'b0;
      cfg_index      <= '0;
      cfg_q_table    <= '0;
      cfg_wdata      <= '0;
      cfg_ack        <= 1'b0;
      cfg_err        <= 1'b0;
      cfg_rdata      <= '0;
      shaping_wr     <= 1'b0;
      cal_shift      <= 4'd6;
      sweep_interval <= 32'd1000000;
    end else begin
      cfg_ack    <= 1'b0;
      cfg_err    <= 1'b0;
      cfg_rdata  <= '0;
      shaping_wr <= 1'b0;
      if (!cfg_req.valid) cfg_done <= 1'b0;

      case (cfg_state)
        CFG_IDLE: begin
          if (cfg_req.valid && cfg_req.unit == GEP_U_DSS && !cfg_done) begin
            cfg_is_table <= cfg_req.is_table;
            cfg_write    <= cfg_req.write;
            cfg_index    <= cfg_req.index;
            cfg_q_table  <= cfg_req.table_id;
            cfg_wdata    <= cfg_req.wdata[$bits(shaping_t)-1:0];
            cfg_state    <= CFG_EXEC;
          end
        end

        CFG_EXEC: begin
          if (init_done && cfg_table_read) begin
            cfg_state <= CFG_READ;
          end else begin
            cfg_state <= CFG_IDLE;
            cfg_done  <= 1'b1;
            cfg_ack   <= 1'b1;
            if (!init_done) begin
              cfg_err <= 1'b1;
            end else if (cfg_is_table) begin
              if (cfg_q_table == TBL_SHAPING && cfg_index_ok && cfg_write) shaping_wr <= 1'b1;
              else cfg_err <= 1'b1;
            end else begin
              case (32'(cfg_index))
                REG_STATUS: begin
                  cfg_rdata <= CFG_DATA_W'({active_valid, cur_valid, init_done});
                  if (cfg_write) cfg_err <= 1'b1;
                end
                REG_CAL_SHIFT: begin
                  cfg_rdata <= CFG_DATA_W'(cal_shift);
                  if (cfg_write) cal_shift <= cfg_wdata[3:0];
                end
                REG_SWEEP_INTERVAL: begin
                  cfg_rdata <= CFG_DATA_W'(sweep_interval);
                  if (cfg_write) sweep_interval <= cfg_wdata[31:0];
                end
                default: cfg_err <= 1'b1;
              endcase
            end
          end
        end

        CFG_READ: begin
          if (svc_cfg_grant || list_cfg_grant) cfg_state <= CFG_WAIT;
        end

        CFG_WAIT: begin
          if (svc_cfg_valid || list_cfg_valid) begin
            cfg_state <= CFG_IDLE;
            cfg_done  <= 1'b1;
            cfg_ack   <= 1'b1;
            cfg_rdata <= svc_cfg_valid ? svc_cfg_data : list_cfg_data;
          end
        end

        default: cfg_state <= CFG_IDLE;
      endcase
    end
  end

  always_comb begin
    cfg_rsp       = '0;
    cfg_rsp.ack   = cfg_ack;
    cfg_rsp.err   = cfg_err;
    cfg_rsp.rdata = cfg_rdata;
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check that requests hold and run one frame at a time
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) bypass_valid |-> sch == SCH_IDLE && !rq_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_done.valid |-> cur_valid && (rd_done.llid == to_llid(
      cur_idx
  )));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_done.valid |-> !done_pending);

  // Check FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(lq_push && lq_count == 3'(VQ_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(eq_push && eq_count == 3'(VQ_DEPTH)));

  // Check that a visit never starts before its write-back
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) start_grant |-> start_req_ok);

  // Check that one LLID is in service and differs from the prefetched one
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cur_valid && nxt_valid |-> cur_idx != nxt_idx);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) bypass_valid |-> !cur_valid && !nxt_valid);
`endif

endmodule
