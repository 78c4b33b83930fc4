// Scheduler visit proof harness

module formal_dss_visit
  import gep_pkg::*;
  import gep_dss_pkg::*;
(
    input logic clk,

    // Free inputs
    input logic           rd_req_ready,
    input logic           done_valid,
    input gep_len_t       done_bytes,
    input logic           done_empty,
    input logic           bypass_valid,
    input logic     [1:0] bypass_idx,
    input logic           lop_grant,
    input logic           deq_grant,
    input logic           deq_rsp_valid,
    input logic           deq_rsp_found,
    input logic     [1:0] deq_rsp_idx,
    input logic           active_valid,
    input logic           start_grant,
    input svc_t           res_state,
    input shaping_t       res_shaping,
    input logic           end_grant,
    input logic     [3:0] cal_shift,
    input logic           req_open
);

  localparam int unsigned LLIDS = 3;
  localparam int unsigned IDX_W = 2;
  localparam int unsigned ENTRIES = LLIDS + 1;
  localparam int unsigned STAGES = 6;

  typedef logic [IDX_W-1:0] idx_t;

  function automatic idx_t to_idx(gep_llid_t llid);
    return (llid == LLID_BCAST) ? idx_t'(LLIDS) : idx_t'(llid);
  endfunction

  function automatic gep_llid_t to_llid(idx_t idx);
    return (32'(idx) == LLIDS) ? LLID_BCAST : gep_llid_t'(idx);
  endfunction

  // Reset in the first cycle only
  logic rst_n;
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  // Unit under proof

  gep_dsq_rd_req_t               rd_req;
  logic                          rd_req_valid;
  gep_dsq_rd_done_t              rd_done;
  logic                          ne_head_hold;
  logic                          ne_direct_hold;
  logic                          slot_free;
  logic                          lop_req;
  list_op_e                      lop_kind;
  idx_t                          lop_idx;
  logic                          lop_owes;
  logic             [CAL_AW-1:0] lop_offset;
  logic                          deq_req;
  logic                          start_req;
  idx_t                          start_idx;
  logic                          start_owner;
  logic                          res_valid;
  logic                          res_owner;
  idx_t                          res_idx;
  logic                          end_req;
  idx_t                          end_idx;
  svc_t                          end_state;
  logic                          in_service;

  gep_dss_visit #(
      .LLIDS(LLIDS),
      .IDX_W(IDX_W)
  ) u_visit (
      .clk           (clk),
      .rst_n         (rst_n),
      .cal_shift     (cal_shift),
      .rd_req        (rd_req),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_done       (rd_done),
      .req_open      (req_open),
      .bypass_valid  (bypass_valid),
      .bypass_idx    (bypass_idx),
      .ne_head       ('0),
      .ne_head_hold  (ne_head_hold),
      .ne_direct     ('0),
      .ne_direct_hold(ne_direct_hold),
      .slot_free     (slot_free),
      .lop_req       (lop_req),
      .lop_kind      (lop_kind),
      .lop_idx       (lop_idx),
      .lop_owes      (lop_owes),
      .lop_offset    (lop_offset),
      .lop_grant     (lop_grant),
      .deq_req       (deq_req),
      .deq_grant     (deq_grant),
      .deq_rsp_valid (deq_rsp_valid),
      .deq_rsp_found (deq_rsp_found),
      .deq_rsp_idx   (deq_rsp_idx),
      .active_valid  (active_valid),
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
      .in_service    (in_service)
  );

  // Buffer: one read at a time, answered by its own rd_done, idle again in that cycle
  logic reading;
  idx_t reading_idx;
  logic taken;

  assign taken = rd_req_valid && rd_req_ready;
  assign rd_done.valid = done_valid && reading;
  assign rd_done.llid = to_llid(reading_idx);
  assign rd_done.bytes = done_bytes;
  assign rd_done.empty = done_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading     <= 1'b0;
      reading_idx <= '0;
    end else if (taken) begin
      reading     <= 1'b1;
      reading_idx <= to_idx(rd_req.llid);
    end else if (rd_done.valid) begin
      reading <= 1'b0;
    end
  end

  // Service pipeline: every granted start returns its result STAGES cycles later
  logic [STAGES-1:0] flight;
  idx_t              flight_idx   [STAGES];
  logic              flight_owner [STAGES];
  logic              flight_bypass[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight <= '0;
    end else begin
      flight[0]       <= start_grant;
      flight_idx[0]   <= start_idx;
      flight_owner[0] <= start_owner;
      flight_bypass[0] <= start_owner || u_visit.pf_bypass;
      for (int stage = 1; stage < STAGES; stage++) begin
        flight[stage]        <= flight[stage-1];
        flight_idx[stage]    <= flight_idx[stage-1];
        flight_owner[stage]  <= flight_owner[stage-1];
        flight_bypass[stage] <= flight_bypass[stage-1];
      end
    end
  end

  assign res_valid = flight[STAGES-1];
  assign res_idx   = flight_idx[STAGES-1];
  assign res_owner = flight_owner[STAGES-1];

  // List step: one dequeue at a time, and never an LLID the visits still hold
  logic               deq_open;
  logic [ENTRIES-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deq_open <= 1'b0;
      held     <= '0;
    end else begin
      if (deq_grant) deq_open <= 1'b1;
      if (deq_rsp_valid) deq_open <= 1'b0;
      if (bypass_valid) held[bypass_idx] <= 1'b1;
      if (deq_rsp_valid && deq_rsp_found) held[deq_rsp_idx] <= 1'b1;
      if (lop_grant) held[lop_idx] <= 1'b0;
    end
  end

  // The request gate, once open, stays open until a request is taken
  logic open_last;

  always_ff @(posedge clk) open_last <= rst_n && req_open && !taken;

  initial open_last = 1'b0;

  always_comb begin
    if (open_last) assume (req_open);
    if (!rst_n)
      assume (!bypass_valid && !deq_rsp_valid && !start_grant && !lop_grant && !end_grant);
    if (reading && !rd_done.valid) assume (!rd_req_ready);
    if (lop_grant) assume (lop_req);
    if (end_grant) assume (end_req);
    if (start_grant) assume (start_req);
    if (deq_grant) assume (deq_req && !deq_open);
    if (deq_rsp_valid) assume (deq_open && !deq_grant);
    if (deq_rsp_valid && deq_rsp_found) assume (!held[deq_rsp_idx]);
    if (bypass_valid)
      assume (slot_free && !held[bypass_idx] && !(deq_rsp_valid && deq_rsp_idx == bypass_idx));
    assume (res_shaping.inv_rate[15:2] == '0);

    // A start adds the quantum to a deficit of at most 0, and an LLID that can be bypassed left the
    // list with its deficit cleared
    if (res_valid) assume (res_state.deficit <= visit_quantum(res_shaping.quantum));
    if (res_valid && flight_bypass[STAGES-1])
      assume (res_state.deficit == visit_quantum(res_shaping.quantum));
    assume (cal_shift <= 4'd1);
  end

  // Count the write-backs each LLID owes, from the end of its visit to the grant of its write
  logic [2:0] owed[ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) owed[entry] <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        owed[entry] <= owed[entry]
            + 3'(((u_visit.ret_take_cur || u_visit.leave_now) && u_visit.cur_idx == idx_t'(entry))
                 || (u_visit.ret_take_nxt && u_visit.nxt_idx == idx_t'(entry)))
            - 3'(end_grant && end_idx == idx_t'(entry));
      end
    end
  end

  // A frame is requested only while the deficit is positive, the first of a visit included, and a
  // prefetch in debt is taken only with the list empty
  logic take_q;

  always_ff @(posedge clk) begin
    take_q <= rst_n && u_visit.take_loaded;
    if (rst_n && u_visit.take_loaded && u_visit.nxt_state.deficit <= 0) assert (!active_valid);
    if (rst_n && take_q) assert (u_visit.cur_state.deficit > 0);
    if (rst_n && u_visit.rq_valid && u_visit.cur_ready) assert (u_visit.cur_state.deficit > 0);
  end

  // The deficit never exceeds the quantum
  always_ff @(posedge clk) begin
    if (rst_n && u_visit.cur_ready)
      assert (u_visit.cur_state.deficit <= visit_quantum(u_visit.cur_shaping.quantum));
  end

  // A visit with the list empty, nothing prefetched and no list op pending or landing goes on in the
  // cycle after its charge, whatever its deficit, unless its queue or its shaper ends it
  logic [1:0] granted;
  logic       lone_charge;
  logic       lone_spent;

  always_ff @(posedge clk) begin
    granted <= rst_n ? {granted[0], lop_grant} : '0;
    lone_charge <= rst_n && (u_visit.sch == 3'd1) && u_visit.done_seen && u_visit.cur_ready && !u_visit.rq_valid
        && !active_valid && !u_visit.nxt_valid && (u_visit.pf == 3'd0) && !u_visit.ret_busy
        && (u_visit.lq_count == '0) && (granted == '0) && !u_visit.done_empty_now
        && !(u_visit.shaped && u_visit.charged_tokens < 0);
    lone_spent <= u_visit.charged_deficit <= 0;
    if (rst_n && lone_charge) assert (u_visit.rq_valid && u_visit.cur_state.deficit > 0);
  end

  // No visit starts before its LLID's last write-back has been granted
  always_ff @(posedge clk) begin
    if (rst_n && start_grant) assert (owed[start_idx] == '0);
  end

  // One read at a time, for an LLID the visits hold, raised only through the gate and held until
  // taken
  logic        waiting;
  gep_llid_t   waiting_llid;

  always_ff @(posedge clk) begin
    waiting      <= rst_n && rd_req_valid && !rd_req_ready;
    waiting_llid <= rd_req.llid;
    if (rst_n && rd_req_valid) assert (!reading || rd_done.valid);
    if (rst_n && rd_req_valid)
      assert (held[to_idx(rd_req.llid)] || (bypass_valid && (bypass_idx == to_idx(rd_req.llid))));
    if (rst_n && rd_req_valid) assert (req_open);
    if (rst_n && waiting) assert (rd_req_valid && rd_req.llid == waiting_llid);
  end

  initial waiting = 1'b0;

  // The same properties as the unit's own assertions on the bypass and its state
  always_ff @(posedge clk) begin
    if (rst_n && u_visit.cur_valid && u_visit.nxt_valid)
      assert (u_visit.cur_idx != u_visit.nxt_idx);
    if (rst_n && u_visit.cur_valid && u_visit.pf_bypass && !u_visit.cur_from_pf)
      assert (u_visit.cur_idx != u_visit.pf_idx);
    if (rst_n && u_visit.cur_from_pf)
      assert (u_visit.pf_bypass && (u_visit.pf_idx == u_visit.cur_idx) && !u_visit.cur_ready);
    if (rst_n && u_visit.cur_from_pf) assert (!u_visit.cur_start_pending);
    if (rst_n && res_valid && !res_owner) assert (u_visit.pf == 3'd4 && res_idx == u_visit.pf_idx);
    if (rst_n && res_valid && res_owner)
      assert (u_visit.cur_valid && res_idx == u_visit.cur_idx && !u_visit.cur_from_pf);
    if (rst_n && bypass_valid && !u_visit.bypass_now)
      assert (u_visit.cur_valid && !u_visit.ret_take_cur);
    if (rst_n && u_visit.take_any) assert (!u_visit.rq_valid);
    if (rst_n && u_visit.leave_now) assert (!u_visit.ret_take_cur && !u_visit.ret_take_nxt);
    if (rst_n) assert (!(u_visit.lq_push && u_visit.lq_count == 3'd4));
    if (rst_n) assert (!(u_visit.eq_push && u_visit.eq_count == 3'd4));
  end

  // A bypass is taken into service or into the prefetch slot at once
  logic bypass_q;
  idx_t bypass_idx_q;

  always_ff @(posedge clk) begin
    bypass_q     <= rst_n && bypass_valid;
    bypass_idx_q <= bypass_idx;
    if (rst_n && bypass_q)
      assert (u_visit.cur_valid && ((u_visit.cur_idx == bypass_idx_q)
                                    || (u_visit.pf_bypass && u_visit.pf_idx == bypass_idx_q)));
  end

  // Reach a bypass taken while its state loads, and one charged after it arrived
  logic loading_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) loading_taken <= 1'b0;
    else if (u_visit.take_loading) loading_taken <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (bypass_valid && u_visit.cur_valid);
      cover (u_visit.take_loading && u_visit.ret_take_cur);
      cover (loading_taken && rd_done.valid && u_visit.cur_ready);
      cover (start_grant && bypass_q);
      cover (taken && u_visit.take_loaded);
      cover (taken && u_visit.leave_now);
      cover (u_visit.take_loaded && u_visit.nxt_spent);
      cover (lone_charge && lone_spent);
    end
  end

endmodule
