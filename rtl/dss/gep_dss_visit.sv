// Downstream scheduler visits

module gep_dss_visit
  import gep_pkg::*;
  import gep_dss_pkg::*;
#(
    parameter int unsigned LLIDS = 512,
    parameter int unsigned IDX_W = 10
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] cal_shift,

    // Queue side
    output gep_dsq_rd_req_t  rd_req,
    output logic             rd_req_valid,
    input  logic             rd_req_ready,
    input  gep_dsq_rd_done_t rd_done,
    input  logic             req_open,

    // List step
    input  logic                  bypass_valid,
    input  logic     [ IDX_W-1:0] bypass_idx,
    input  logic     [ IDX_W-1:0] ne_head,
    output logic                  ne_head_hold,
    input  logic     [ IDX_W-1:0] ne_direct,
    output logic                  ne_direct_hold,
    output logic                  slot_free,
    output logic                  lop_req,
    output list_op_e              lop_kind,
    output logic     [ IDX_W-1:0] lop_idx,
    output logic                  lop_owes,
    output logic     [CAL_AW-1:0] lop_offset,
    input  logic                  lop_grant,
    output logic                  deq_req,
    input  logic                  deq_grant,
    input  logic                  deq_rsp_valid,
    input  logic                  deq_rsp_found,
    input  logic     [ IDX_W-1:0] deq_rsp_idx,
    input  logic                  active_valid,

    // Service pipeline
    output logic                 start_req,
    output logic     [IDX_W-1:0] start_idx,
    output logic                 start_owner,
    input  logic                 start_grant,
    input  logic                 res_valid,
    input  logic                 res_owner,
    input  logic     [IDX_W-1:0] res_idx,
    input  svc_t                 res_state,
    input  shaping_t             res_shaping,
    output logic                 end_req,
    output logic     [IDX_W-1:0] end_idx,
    output svc_t                 end_state,
    input  logic                 end_grant,

    output logic in_service
);

  localparam logic [IDX_W-1:0] BCAST_IDX = IDX_W'(LLIDS);

  typedef logic [IDX_W-1:0] idx_t;

  function automatic gep_llid_t to_llid(idx_t idx);
    return (idx == BCAST_IDX) ? LLID_BCAST : gep_llid_t'(idx);
  endfunction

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

  list_req_t       lq_mem   [VQ_DEPTH];
  logic      [1:0] lq_wptr;
  logic      [1:0] lq_rptr;
  logic      [2:0] lq_count;
  logic            lq_push;
  list_req_t       lq_in;
  end_req_t        eq_mem   [VQ_DEPTH];
  logic      [1:0] eq_wptr;
  logic      [1:0] eq_rptr;
  logic      [2:0] eq_count;
  logic            eq_push;
  end_req_t        eq_in;

  assign lop_req    = (lq_count != '0);
  assign lop_kind   = lq_mem[lq_rptr].kind;
  assign lop_idx    = lq_mem[lq_rptr].idx;
  assign lop_owes   = lq_mem[lq_rptr].owes;
  assign lop_offset = lq_mem[lq_rptr].offset;
  assign end_req    = (eq_count != '0);
  assign end_idx    = eq_mem[eq_rptr].idx;
  assign end_state  = eq_mem[eq_rptr].state;

  // Keep the list queue in place too, because a non-empty message searches it
  always_ff @(posedge clk) begin
    if (lq_push) lq_mem[lq_wptr] <= lq_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_wptr  <= '0;
      lq_rptr  <= '0;
      lq_count <= '0;
    end else begin
      if (lq_push) lq_wptr <= lq_wptr + 1'b1;
      if (lop_grant) lq_rptr <= lq_rptr + 1'b1;
      lq_count <= lq_count + 3'(lq_push) - 3'(lop_grant);
    end
  end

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
  logic              cur_from_pf;
  svc_t              cur_state;
  shaping_t          cur_shaping;

  pf_state_e         pf;
  logic              pf_bypass;
  logic              nxt_valid;
  logic              nxt_blocked;
  logic              nxt_spent;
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

  // Count an append as on its way to the active list until active_valid shows it, which the list
  // step does two cycles after its grant
  logic [1:0] append_landing;
  logic       append_queued;
  logic       list_clear;

  always_comb begin
    append_queued = ret_busy && (ret_kind == LIST_APPEND);
    for (int entry = 0; entry < VQ_DEPTH; entry++) begin
      if (3'(entry) < lq_count && lq_mem[2'(lq_rptr+2'(entry))].kind == LIST_APPEND)
        append_queued = 1'b1;
    end
  end

  assign list_clear = !active_valid && !append_queued && (append_landing == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) append_landing <= '0;
    else append_landing <= {append_landing[0], lop_grant && (lop_kind == LIST_APPEND)};
  end

  // Charge the visit
  logic signed [DEFICIT_W-1:0] charged_deficit;
  logic signed [ TOKENS_W-1:0] charged_tokens;
  logic                        shaped;
  logic                        alone;

  // Keep the outcome of the charge for the decide cycle, so that a visit end and the request that
  // follows it start from registers rather than from the deficit and token compares
  logic                        decide_spent;
  logic                        decide_blocked;

  logic                        unused_bucket;

  assign unused_bucket = ^cur_shaping.bucket;
  assign shaped = (cur_shaping.rate != '0);
  assign alone = !nxt_valid && (pf == PF_IDLE) && list_clear;

  // Take the end of a frame in the cycle it arrives
  logic     done_seen;
  gep_len_t done_bytes_now;
  logic     done_empty_now;
  logic     goes_on;

  assign done_seen = rd_done.valid || done_pending;
  assign done_bytes_now = rd_done.valid ? rd_done.bytes : done_bytes;
  assign done_empty_now = rd_done.valid ? rd_done.empty : done_empty;
  assign charged_deficit = cur_state.deficit - DEFICIT_W'(done_bytes_now);
  assign charged_tokens  = shaped ? cur_state.tokens - (TOKENS_W'(done_bytes_now) << TOKEN_FRAC) : cur_state.tokens;
  assign goes_on         = !done_empty_now && !(shaped && charged_tokens < 0) && (charged_deficit > 0 || alone);

  // Offer a bypass whenever the prefetch slot is free, also while another LLID is in service
  assign slot_free = !nxt_valid && (pf == PF_IDLE);

  // Hold a non-empty message while its own LLID's visit is ending, so that a leave clears the
  // listed flag before the message reads it
  logic cur_ending;

  assign cur_ending = cur_valid && (rd_done.valid || done_pending || (sch == SCH_DECIDE));

  always_comb begin
    ne_head_hold   = (cur_ending && cur_idx == ne_head) || (ret_busy && ret_idx == ne_head);
    ne_direct_hold = (cur_ending && cur_idx == ne_direct) || (ret_busy && ret_idx == ne_direct);
    for (int entry = 0; entry < VQ_DEPTH; entry++) begin
      if (3'(entry) < lq_count && lq_mem[2'(lq_rptr+2'(entry))].idx == ne_head) ne_head_hold = 1'b1;
      if (3'(entry) < lq_count && lq_mem[2'(lq_rptr+2'(entry))].idx == ne_direct)
        ne_direct_hold = 1'b1;
    end
  end

  assign in_service = cur_valid;

  // Start visits, the LLID in service first, then the prefetch
  logic start_req_ok;

  assign start_idx    = cur_start_pending ? cur_idx : pf_idx;
  assign start_owner  = cur_start_pending;
  assign start_req_ok = !end_queued && !(ret_busy && ret_idx == start_idx);
  assign start_req    = (cur_start_pending || (pf == PF_START)) && start_req_ok;

  assign deq_req = (pf == PF_DEQ);

  logic rq_valid;
  idx_t rq_idx;

  // Retire a visit whose queue is reported empty in the cycle of its rd_done, which needs no arithmetic
  logic leave_now;

  assign leave_now = (sch == SCH_SEND) && rd_done.valid && rd_done.empty && cur_ready && !rq_valid && ret_room;

  // Take the next LLID into service: a bypass, a loaded prefetch, or a bypass still loading
  logic bypass_now;
  logic take_slot;
  logic take_loaded;
  logic take_loading;
  logic take_spent;

  // Take a spent prefetch as well when it will be alone, that is with the list clear and no append
  // ending the visit in service. This is decided from registers alone, because rd_done already runs
  // through take_slot to rd_req_valid.
  assign take_spent = list_clear && !(sch == SCH_DECIDE && !done_empty && !decide_blocked);

  assign take_slot = (sch == SCH_IDLE) || ret_take_cur || leave_now;
  assign bypass_now = bypass_valid && take_slot;
  assign take_loaded = take_slot && !bypass_valid && nxt_valid && !nxt_blocked && (!nxt_spent || take_spent);
  assign take_loading = take_slot && !bypass_valid && !nxt_valid && pf_bypass && !cur_from_pf
      && (pf == PF_START || pf == PF_LOAD);

  // Request the first frame of a visit in the cycle it is taken. Gate the candidates, which come
  // from registers, with take_slot last, to keep the path from rd_done to rd_req_valid short.
  logic take_offer;
  logic take_any;

  assign take_offer = bypass_valid || (nxt_valid && !nxt_blocked && (!nxt_spent || take_spent))
      || (!nxt_valid && pf_bypass && !cur_from_pf && (pf == PF_START || pf == PF_LOAD));
  assign take_any = take_slot && take_offer;

  // Raise a request only while no frame requested before waits for its selection. The gate holds
  // from then until a request is taken, so a raised request is never withdrawn.
  logic req_taken;

  assign rd_req_valid = (rq_valid || take_any) && req_open;
  assign req_taken = rd_req_valid && rd_req_ready;

  // Select the LLID from registers alone. A free prefetch slot leaves only the bypass to take, and
  // the late visit end and bypass decide only whether the request is valid.
  always_comb begin
    if (rq_valid) rd_req.llid = to_llid(rq_idx);
    else if (slot_free) rd_req.llid = to_llid(bypass_idx);
    else if (nxt_valid) rd_req.llid = to_llid(nxt_idx);
    else rd_req.llid = to_llid(pf_idx);
  end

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
      cur_from_pf       <= 1'b0;
      cur_state         <= '0;
      cur_shaping       <= '0;
      pf                <= PF_IDLE;
      pf_idx            <= '0;
      pf_bypass         <= 1'b0;
      nxt_valid         <= 1'b0;
      nxt_blocked       <= 1'b0;
      nxt_spent         <= 1'b0;
      nxt_idx           <= '0;
      nxt_state         <= '0;
      nxt_shaping       <= '0;
      done_pending      <= 1'b0;
      done_bytes        <= '0;
      done_empty        <= 1'b0;
      decide_spent      <= 1'b0;
      decide_blocked    <= 1'b0;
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
      if (rq_valid && req_taken) rq_valid <= 1'b0;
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
        // Post-charge the frame, and request the next one at once when the visit goes on
        SCH_SEND: begin
          if (done_seen && cur_ready && !rq_valid) begin
            done_pending      <= 1'b0;
            cur_state.deficit <= charged_deficit;
            cur_state.tokens  <= charged_tokens;
            decide_spent      <= (charged_deficit <= 0);
            decide_blocked    <= shaped && (charged_tokens < 0);
            if (goes_on) begin
              if (charged_deficit <= 0) cur_state.deficit <= visit_quantum(cur_shaping.quantum);
              rq_valid <= 1'b1;
              rq_idx   <= cur_idx;
            end else if (leave_now) begin
              cur_valid <= 1'b0;
              cur_ready <= 1'b0;
              sch       <= SCH_IDLE;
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
          end else if (!done_empty && !decide_blocked && (!decide_spent || alone)) begin
            // Nobody else waits, so a spent visit goes on at once with its deficit set to the quantum
            if (decide_spent) cur_state.deficit <= visit_quantum(cur_shaping.quantum);
            rq_valid <= 1'b1;
            rq_idx   <= cur_idx;
            sch      <= SCH_SEND;
          end
        end

        default: sch <= SCH_IDLE;
      endcase

      // Start the next visit in the cycle the last one is retired, or as soon as one is ready
      if (bypass_now) begin
        cur_valid         <= 1'b1;
        cur_idx           <= bypass_idx;
        cur_ready         <= 1'b0;
        cur_start_pending <= 1'b1;
        rq_valid          <= !req_taken;
        rq_idx            <= bypass_idx;
        sch               <= SCH_SEND;
      end else if (take_loaded) begin
        cur_valid   <= 1'b1;
        cur_idx     <= nxt_idx;
        cur_ready   <= 1'b1;
        cur_state   <= nxt_state;
        cur_shaping <= nxt_shaping;
        nxt_valid   <= 1'b0;
        rq_valid    <= !req_taken;
        rq_idx      <= nxt_idx;
        sch         <= SCH_SEND;
        if (nxt_spent) cur_state.deficit <= visit_quantum(nxt_shaping.quantum);
      end else if (take_loading) begin
        cur_valid   <= 1'b1;
        cur_idx     <= pf_idx;
        cur_ready   <= 1'b0;
        cur_from_pf <= 1'b1;
        rq_valid    <= !req_taken;
        rq_idx      <= pf_idx;
        sch         <= SCH_SEND;
      end

      if (leave_now) begin
        ret_busy  <= 1'b1;
        ret_kind  <= LIST_LEAVE;
        ret_idx   <= cur_idx;
        ret_state <= '{last: cur_state.last, tokens: charged_tokens, deficit: '0};
        ret_inv   <= cur_shaping.inv_rate;
        ret_owed  <= '0;
        ret_owes  <= shaped && (charged_tokens < 0);
      end else if (ret_take_cur) begin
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
        ret_kind  <= nxt_blocked ? LIST_CAL : LIST_APPEND;
        ret_idx   <= nxt_idx;
        ret_state <= nxt_state;
        ret_inv   <= nxt_shaping.inv_rate;
        ret_owed  <= owed_bytes;
        ret_owes  <= nxt_blocked;
        nxt_valid <= 1'b0;
      end

      // Prefetch the head of the active list, or take a bypass while another LLID is served
      case (pf)
        PF_IDLE: begin
          if (bypass_valid && !bypass_now) begin
            pf_idx    <= bypass_idx;
            pf_bypass <= 1'b1;
            pf        <= PF_START;
          end else if (!nxt_valid && active_valid && !bypass_valid) begin
            pf_bypass <= 1'b0;
            pf        <= PF_DEQ;
          end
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
            // Hand the state to the LLID in service when the bypass was taken while loading
            if (cur_from_pf || take_loading) begin
              cur_state   <= res_state;
              cur_shaping <= res_shaping;
              cur_ready   <= 1'b1;
              cur_from_pf <= 1'b0;
            end else begin
              nxt_valid   <= 1'b1;
              nxt_idx     <= res_idx;
              nxt_state   <= res_state;
              nxt_shaping <= res_shaping;
              nxt_blocked <= (res_shaping.rate != '0) && (res_state.tokens < 0);
              nxt_spent   <= (res_state.deficit <= 0);
            end
            pf_bypass <= 1'b0;
            pf        <= PF_IDLE;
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
      end else if (decide_blocked) begin
        ret_take_cur = 1'b1;
        ret_cur_kind = LIST_CAL;
      end else if (decide_spent && !alone) begin
        ret_take_cur = 1'b1;
        ret_cur_kind = LIST_APPEND;
      end
    end
  end

  // A prefetch blocked by its shaper goes to the calendar at once. One whose deficit is not positive
  // after its quantum goes to the tail of the list without a frame, but only once the visit in service
  // has ended, because that LLID is appended first and DRR order would be lost otherwise. With the
  // list clear it is taken into service instead.
  assign ret_take_nxt = !ret_take_cur && !leave_now && ret_room && nxt_valid
      && (nxt_blocked || (nxt_spent && !cur_valid && !list_clear));

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check that the factored take matches its three cases
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) take_any == (bypass_now || take_loaded || take_loading));

  // Check that requests hold and run one frame at a time
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) take_any |-> !rq_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_done.valid |-> cur_valid && (rd_done.llid == to_llid(
      cur_idx
  )));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_done.valid |-> !done_pending);

  // Check FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(lq_push && lq_count == 3'(VQ_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(lop_grant && lq_count == '0));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(eq_push && eq_count == 3'(VQ_DEPTH)));

  // Check that a visit retires once, in its rd_done cycle or after its charge
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) leave_now |-> !ret_take_cur && !ret_take_nxt);

  // Check that a visit never starts before its write-back
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) start_grant |-> start_req_ok);

  // Check that one LLID is in service and differs from the prefetched one
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cur_valid && nxt_valid |-> cur_idx != nxt_idx);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cur_valid && pf_bypass && !cur_from_pf
      |-> cur_idx != pf_idx);

  // Check that a bypass always finds a free slot, and is taken or prefetched at once
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) bypass_valid |-> !nxt_valid && pf == PF_IDLE && !cur_from_pf);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) bypass_valid |=> cur_valid && (cur_idx == $past(
      bypass_idx
  ) || pf_idx == $past(
      bypass_idx
  ) && pf_bypass));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) bypass_valid && !bypass_now |-> cur_valid && !ret_take_cur);

  // Check that a bypass taken while loading gets its own state, and only one visit is loading
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cur_from_pf |-> pf_bypass && pf_idx == cur_idx && !cur_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cur_from_pf |-> !cur_start_pending);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) res_valid && !res_owner |-> pf == PF_LOAD && res_idx == pf_idx);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) res_valid && res_owner |-> cur_valid && res_idx == cur_idx && !cur_from_pf);

  // Check that a frame is charged only with the state of its own visit
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sch == SCH_SEND && done_seen && !cur_ready |-> cur_start_pending || cur_from_pf || $past(
      cur_start_pending
  ));

  // Check that a frame is requested only while the deficit is positive, the first of a visit included,
  // and that a spent prefetch is taken only with the list clear
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) take_loaded |-> nxt_state.deficit > 0 || list_clear);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) take_loaded |=> cur_state.deficit > 0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) res_valid && res_owner |-> res_state.deficit > 0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) res_valid && !res_owner && (cur_from_pf || take_loading)
      |-> res_state.deficit > 0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sch == SCH_SEND && rq_valid && cur_ready
      |-> cur_state.deficit > 0);

  // Check that the deficit never exceeds the quantum
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cur_ready |-> cur_state.deficit <= visit_quantum(
      cur_shaping.quantum
  ));

  // Check that a lone visit goes on in the cycle after its charge unless its queue or shaper ends it
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sch == SCH_SEND && done_seen && cur_ready && !rq_valid
      && alone && !done_empty_now && !(shaped && charged_tokens < 0) |=> rq_valid && sch == SCH_SEND);

  // Check that the kept charge outcome matches the charged state
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sch == SCH_DECIDE |-> decide_spent == (cur_state.deficit <= 0)
      && decide_blocked == (shaped && cur_state.tokens < 0));

  // Check that a held request waits only for the gate
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rq_valid && !req_open |=> rq_valid);
`endif

endmodule
