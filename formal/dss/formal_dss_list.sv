// Scheduler list proof harness

module formal_dss_list
  import gep_pkg::*;
  import gep_dss_pkg::*;
(
    input logic clk,

    // Free inputs
    input logic     [31:0] now_tq,
    input logic            now_loaded,
    input logic     [ 3:0] cal_shift,
    input logic            end_valid,
    input list_op_e        end_kind,
    input logic     [ 1:0] end_idx,
    input logic            end_owes,
    input logic     [ 4:0] end_offset,
    input logic            ne_valid,
    input logic     [ 1:0] ne_idx,
    input logic            ne_head_hold,
    input logic            ne_direct_hold,
    input logic            slot_free,
    input logic            deq_req,
    input logic            cfg_req,
    input logic     [ 1:0] cfg_idx
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned IDX_W = 2;

  // Give the list step tables of 3 LLIDs, so that index 3 is its broadcast entry in registers
  localparam int unsigned TABLE_ENTRIES = 3;

  typedef logic [IDX_W-1:0] idx_t;

  // Reset in the first cycle only
  logic rst_n;
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  // Unit under proof

  logic             init_done;
  idx_t             ne_head;
  logic             op_req;
  list_op_e         op_kind;
  idx_t             op_idx;
  logic             op_owes;
  logic     [  4:0] op_offset;
  logic             op_grant;
  logic             bypass_valid;
  idx_t             bypass_idx;
  logic             deq_grant;
  logic             deq_rsp_valid;
  logic             deq_rsp_found;
  idx_t             deq_rsp_idx;
  logic             active_valid;
  logic             cfg_grant;
  logic             cfg_rsp_valid;
  logic     [127:0] cfg_rsp_data;

  gep_dss_list #(
      .ENTRIES(TABLE_ENTRIES),
      .IDX_W  (IDX_W)
  ) u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_tq        (now_tq),
      .now_loaded    (now_loaded),
      .cal_shift     (cal_shift),
      .init_done     (init_done),
      .op_req        (op_req),
      .op_kind       (op_kind),
      .op_idx        (op_idx),
      .op_owes       (op_owes),
      .op_offset     (op_offset),
      .op_grant      (op_grant),
      .ne_valid      (ne_valid),
      .ne_idx        (ne_idx),
      .ne_head       (ne_head),
      .ne_head_hold  (ne_head_hold),
      .ne_direct_hold(ne_direct_hold),
      .slot_free     (slot_free),
      .bypass_valid  (bypass_valid),
      .bypass_idx    (bypass_idx),
      .deq_req       (deq_req),
      .deq_grant     (deq_grant),
      .deq_rsp_valid (deq_rsp_valid),
      .deq_rsp_found (deq_rsp_found),
      .deq_rsp_idx   (deq_rsp_idx),
      .active_valid  (active_valid),
      .cfg_req       (cfg_req),
      .cfg_idx       (cfg_idx),
      .cfg_grant     (cfg_grant),
      .cfg_rsp_valid (cfg_rsp_valid),
      .cfg_rsp_data  (cfg_rsp_data)
  );

  // Let local time creep forward, or jump to any value in a clock that flags the load, and keep the
  // slot width fixed
  logic [31:0] now_last;
  logic [ 3:0] shift_last;

  always_ff @(posedge clk) begin
    now_last   <= now_tq;
    shift_last <= cal_shift;
  end

  always_comb begin
    assume (cal_shift <= 4'd1);
    if (rst_n) assume (cal_shift == shift_last);
    if (rst_n && !now_loaded) assume (now_tq == now_last || now_tq == now_last + 1'b1);
`ifdef CREEP_ONLY
    assume (!now_loaded);
`endif
  end

  // Reference lists: the active list, the calendar slots, and the LLIDs the scheduler holds
  logic                 ref_valid;
  idx_t                 ref_head;
  idx_t                 ref_tail;
  idx_t                 ref_next   [  ENTRIES];
  logic [CAL_SLOTS-1:0] slot_valid;
  idx_t                 slot_head  [CAL_SLOTS];
  idx_t                 slot_tail  [CAL_SLOTS];
  logic [  ENTRIES-1:0] member;
  logic [  ENTRIES-1:0] held;

  // Watch the list step's last stage
  logic                 s2_visit;
  logic                 s2_ne;
  logic                 s2_release;
  logic                 s2_deq;
  idx_t                 s2_idx;
  logic                 s2_bypass;
  logic                 s2_listed;
  logic                 deq_due;
  logic                 deq_found;
  idx_t                 deq_idx;

  // List step kinds: 1 visit end, 2 non-empty, 3 calendar release, 4 dequeue
  logic [          2:0] s2_kind;

  assign s2_kind = 3'(u_list.s2.kind);
  assign s2_visit = s2_kind == 3'd1;
  assign s2_ne = s2_kind == 3'd2;
  assign s2_release = s2_kind == 3'd3;
  assign s2_deq = s2_kind == 3'd4;
  assign s2_idx = u_list.s2.idx;
  assign s2_listed = u_list.flags2.listed;
  assign s2_bypass  = s2_ne && !s2_listed && slot_free && !u_list.bypass_s3 && !u_list.list_valid
      && !u_list.flags2.owes;

  // End a visit only for an LLID the scheduler holds, one at a time
  logic pending;
  logic [ENTRIES-1:0] ending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending   <= 1'b0;
      op_kind   <= LIST_APPEND;
      op_idx    <= '0;
      op_owes   <= 1'b0;
      op_offset <= 5'd1;
      ending    <= '0;
    end else begin
      if (op_grant) pending <= 1'b0;
      if (s2_visit) ending[s2_idx] <= 1'b0;
      if (!pending && end_valid && held[end_idx] && !ending[end_idx]) begin
        pending         <= 1'b1;
        op_kind         <= end_kind;
        op_idx          <= end_idx;
        op_owes         <= end_owes;
        op_offset       <= end_offset;
        ending[end_idx] <= 1'b1;
      end
    end
  end

  assign op_req = pending;

  always_comb begin
    assume (end_kind != 2'd3);
    assume (end_offset != '0 && 32'(end_offset) <= CAL_MAX_OFFSET);
    // A free prefetch slot leaves at most the LLID in service held, besides visits that end
    if (slot_free) assume ($countones(held & ~ending) <= 1);
  end

  // Apply every list step to the reference in the same order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid  <= 1'b0;
      slot_valid <= '0;
      member     <= '0;
      held       <= '0;
      deq_due    <= 1'b0;
    end else begin
      deq_due <= 1'b0;

      // Append at a visit end, to the list or to a calendar slot
      if (s2_visit) begin
        held[s2_idx] <= 1'b0;
        if (u_list.s2.visit == LIST_APPEND) begin
          member[s2_idx] <= 1'b1;
          if (ref_valid) ref_next[ref_tail] <= s2_idx;
          else ref_head <= s2_idx;
          ref_valid <= 1'b1;
          ref_tail  <= s2_idx;
        end
        if (u_list.s2.visit == LIST_CAL) begin
          member[s2_idx] <= 1'b1;
          if (slot_valid[u_list.cal_slot]) ref_next[slot_tail[u_list.cal_slot]] <= s2_idx;
          else slot_head[u_list.cal_slot] <= s2_idx;
          slot_valid[u_list.cal_slot] <= 1'b1;
          slot_tail[u_list.cal_slot]  <= s2_idx;
        end
      end

      // Link a queue that became non-empty, or hand it straight to the scheduler
      if (s2_ne && !(member[s2_idx] || held[s2_idx])) begin
        if (s2_bypass) begin
          held[s2_idx] <= 1'b1;
        end else begin
          member[s2_idx] <= 1'b1;
          if (ref_valid) ref_next[ref_tail] <= s2_idx;
          else ref_head <= s2_idx;
          ref_valid <= 1'b1;
          ref_tail  <= s2_idx;
        end
      end

      // Move a due calendar slot behind the list
      if (s2_release && slot_valid[u_list.s2.slot]) begin
        slot_valid[u_list.s2.slot] <= 1'b0;
        if (ref_valid) ref_next[ref_tail] <= slot_head[u_list.s2.slot];
        else ref_head <= slot_head[u_list.s2.slot];
        ref_valid <= 1'b1;
        ref_tail  <= slot_tail[u_list.s2.slot];
      end

      // Take the head
      if (s2_deq) begin
        deq_due   <= 1'b1;
        deq_found <= ref_valid;
        deq_idx   <= ref_head;
        if (ref_valid) begin
          member[ref_head] <= 1'b0;
          held[ref_head]   <= 1'b1;
          if (ref_head == ref_tail) ref_valid <= 1'b0;
          else ref_head <= ref_next[ref_head];
        end
      end
    end
  end

  // The listed flag says exactly whether the LLID is listed, on the calendar or held
  always_ff @(posedge clk) begin
    if (rst_n && s2_ne) assert (s2_listed == (member[s2_idx] || held[s2_idx]));
  end

  // No LLID is linked twice
  always_ff @(posedge clk) begin
    if (rst_n && s2_visit && u_list.s2.visit != LIST_LEAVE) assert (!member[s2_idx]);
    if (rst_n) assert ((member & held) == '0);
  end

  // Every dequeue returns the reference head, so no append was lost
  always_ff @(posedge clk) begin
    if (rst_n && deq_due)
      assert (deq_rsp_valid && deq_rsp_found == deq_found && (!deq_found || deq_rsp_idx == deq_idx));
  end

  // A bypass only passes an empty list
  always_ff @(posedge clk) begin
    if (rst_n && s2_bypass) assert (!ref_valid);
    if (rst_n && s2_bypass) assert (bypass_valid && bypass_idx == s2_idx);
    if (rst_n && bypass_valid) assert (s2_bypass);
  end

  // A load restarts the current slot at the loaded time with no release due, so the calendar never
  // runs ahead of local time after a load backwards and never walks the slots of a load forwards
  logic        loaded_last;
  logic [31:0] loaded_tq;

  always_ff @(posedge clk) begin
    loaded_last <= rst_n && now_loaded && !u_list.init_busy;
    loaded_tq   <= now_tq;
  end

  initial loaded_last = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n && loaded_last) assert (u_list.cal_time == loaded_tq && !u_list.release_due);
    if (rst_n && init_done && !now_loaded) assert (signed'(now_tq - u_list.cal_time) >= 0);
  end

  // The list is active exactly when the reference list holds an LLID
  always_ff @(posedge clk) begin
    if (rst_n && init_done && !u_list.head_pending) assert (active_valid == ref_valid);
  end

  // Reach a bypass, an append behind a held LLID and a dequeue after a calendar release
  logic released;

  always_ff @(posedge clk) begin
    if (!rst_n) released <= 1'b0;
    else if (s2_release && slot_valid[u_list.s2.slot]) released <= 1'b1;
  end

  // Remember a bypass taken while another LLID was held
  logic bypass_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) bypass_seen <= 1'b0;
    else if (s2_bypass && ((held & ~(ENTRIES'(1) << s2_idx)) != '0)) bypass_seen <= 1'b1;
  end

  // Follow design review case R1: an LLID is linked alone while another is held, the held
  // LLID's visit end appends it behind, and the linked LLID is still dequeued first
  logic r1_linked;
  logic r1_ended;
  idx_t r1_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_linked <= 1'b0;
      r1_ended  <= 1'b0;
      r1_idx    <= '0;
    end else begin
      if (!r1_linked && s2_ne && !(member[s2_idx] || held[s2_idx]) && !s2_bypass && !ref_valid
          && (held != '0)) begin
        r1_linked <= 1'b1;
        r1_idx    <= s2_idx;
      end
      if (r1_linked && s2_visit && (u_list.s2.visit == LIST_APPEND) && member[r1_idx]
          && (ref_head == r1_idx))
        r1_ended <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (deq_due && deq_found && r1_ended && (deq_idx == r1_idx));
      cover (bypass_valid);
      cover (s2_bypass && ((held & ~(ENTRIES'(1) << s2_idx)) != '0));
      cover (deq_due && deq_found && r1_ended && (deq_idx == r1_idx) && bypass_seen);
      cover (deq_due && deq_found && (deq_idx == idx_t'(TABLE_ENTRIES)) && ref_valid);
      cover (s2_ne && held[s2_idx]);
      cover (deq_due && deq_found && released);
      cover (loaded_last && (slot_valid != '0));
    end
  end

endmodule
