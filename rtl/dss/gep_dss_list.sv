// Downstream scheduler list step

module gep_dss_list
  import gep_pkg::*;
  import gep_dss_pkg::*;
#(
    parameter int unsigned ENTRIES = 512,
    parameter int unsigned IDX_W   = 10
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] now_tq,
    input  logic        now_loaded,
    input  logic [ 3:0] cal_shift,
    output logic        init_done,

    // Visit end
    input  logic                  op_req,
    input  list_op_e              op_kind,
    input  logic     [ IDX_W-1:0] op_idx,
    input  logic                  op_owes,
    input  logic     [CAL_AW-1:0] op_offset,
    output logic                  op_grant,

    // Queues that became non-empty
    input  logic             ne_valid,
    input  logic [IDX_W-1:0] ne_idx,
    output logic [IDX_W-1:0] ne_head,
    input  logic             ne_head_hold,
    input  logic             ne_direct_hold,
    input  logic             slot_free,
    output logic             bypass_valid,
    output logic [IDX_W-1:0] bypass_idx,

    // Head of the active list
    input  logic             deq_req,
    output logic             deq_grant,
    output logic             deq_rsp_valid,
    output logic             deq_rsp_found,
    output logic [IDX_W-1:0] deq_rsp_idx,
    output logic             active_valid,

    // Software read of the links
    input  logic             cfg_req,
    input  logic [IDX_W-1:0] cfg_idx,
    output logic             cfg_grant,
    output logic             cfg_rsp_valid,
    output logic [    127:0] cfg_rsp_data
);

  typedef enum logic [2:0] {
    LS_NONE,
    LS_VISIT,
    LS_NONEMPTY,
    LS_RELEASE,
    LS_DEQ,
    LS_CFG
  } ls_op_e;

  typedef struct packed {
    ls_op_e            kind;
    list_op_e          visit;
    logic [IDX_W-1:0]  idx;
    logic              owes;
    logic [CAL_AW-1:0] slot;
  } ls_op_t;

  localparam int unsigned NE_DEPTH = 8;
  localparam int unsigned NE_AW = 3;
  localparam int unsigned TABLE_AW = $clog2(ENTRIES);

  // Keep the entry just past the tables, where the index reaches it, in registers
  localparam bit BCAST_ENTRY = (ENTRIES < 2 ** IDX_W);
  localparam int unsigned LAST_ENTRY = BCAST_ENTRY ? ENTRIES : ENTRIES - 1;
  localparam int unsigned INDEXES = LAST_ENTRY + 1;

  function automatic logic in_registers(logic [IDX_W-1:0] idx);
    return BCAST_ENTRY && (32'(idx) == ENTRIES);
  endfunction

  // Queue non-empty messages in order

  logic [IDX_W-1:0] ne_mem    [NE_DEPTH];
  logic [NE_AW-1:0] ne_wptr;
  logic [NE_AW-1:0] ne_rptr;
  logic [  NE_AW:0] ne_count;
  logic             ne_pop;
  logic             ne_direct;
  logic             ne_push;

  // Skip the FIFO when nothing waits ahead
  assign ne_push = ne_valid && !ne_direct;
  assign ne_head = ne_mem[ne_rptr];

  always_ff @(posedge clk) begin
    if (ne_push) ne_mem[ne_wptr] <= ne_idx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ne_wptr  <= '0;
      ne_rptr  <= '0;
      ne_count <= '0;
    end else begin
      if (ne_push) ne_wptr <= ne_wptr + 1'b1;
      if (ne_pop) ne_rptr <= ne_rptr + 1'b1;
      ne_count <= ne_count + (NE_AW + 1)'(ne_push) - (NE_AW + 1)'(ne_pop);
    end
  end

  // Calendar wheel

  logic [CAL_SLOTS-1:0] slot_valid;
  logic [   CAL_AW-1:0] cursor;
  logic [         31:0] cal_time;
  logic [         31:0] slot_width;
  logic                 release_due;
  logic                 release_take;
  logic [         31:0] slot_end;
  logic [         31:0] next_end;
  logic [         31:0] stay_diff;
  logic [         31:0] advance_diff;

  // Judge the next release a cycle ahead, for the calendar as it stays and as it advances
  assign slot_width   = 32'(1) << cal_shift;
  assign stay_diff    = now_tq - slot_end;
  assign advance_diff = now_tq - next_end;

  // Keep the active list's head and tail
  logic             list_valid;
  logic [IDX_W-1:0] head;
  logic [IDX_W-1:0] tail;
  logic             head_pending;

  assign active_valid = list_valid;

  // Pick one operation a cycle
  ls_op_t sel;
  ls_op_t s1;
  ls_op_t s2;
  logic   init_busy;
  logic   deq_in_flight;

  assign deq_in_flight = (s1.kind == LS_DEQ) || (s2.kind == LS_DEQ) || head_pending;

  // Decode a release apart from the selection, so the next judgement never waits on the requests
  assign release_take  = !init_busy && !op_req && release_due;

  always_comb begin
    sel       = '0;
    op_grant  = 1'b0;
    ne_pop    = 1'b0;
    ne_direct = 1'b0;
    deq_grant = 1'b0;
    cfg_grant = 1'b0;
    if (init_busy) begin
      sel = '0;
    end else if (op_req) begin
      op_grant  = 1'b1;
      sel.kind  = LS_VISIT;
      sel.visit = op_kind;
      sel.idx   = op_idx;
      sel.owes  = op_owes;
      // Fix the slot here, because its word is read from the slot RAM now
      sel.slot  = cursor + op_offset;
    end else if (release_due) begin
      sel.kind = LS_RELEASE;
      sel.slot = cursor;
    end else if ((ne_count != '0) && !ne_head_hold) begin
      ne_pop   = 1'b1;
      sel.kind = LS_NONEMPTY;
      sel.idx  = ne_head;
    end else if ((ne_count == '0) && ne_valid && !ne_direct_hold) begin
      ne_direct = 1'b1;
      sel.kind  = LS_NONEMPTY;
      sel.idx   = ne_idx;
    end else if (cfg_req && (s2.kind != LS_DEQ)) begin
      cfg_grant = 1'b1;
      sel.kind  = LS_CFG;
      sel.idx   = cfg_idx;
    end else if (deq_req && !deq_in_flight) begin
      deq_grant = 1'b1;
      sel.kind  = LS_DEQ;
    end
  end

  // Links tables, written only here, with the broadcast entry beside them

  flags_t             flag_rdata;
  flags_t             flag_rdata_q;
  logic               flag_re;
  logic               flag_we;
  logic   [IDX_W-1:0] flag_waddr;
  flags_t             flag_wdata;
  logic               next_re;
  logic   [IDX_W-1:0] next_raddr;
  logic   [IDX_W-1:0] next_rdata;
  logic   [IDX_W-1:0] next_rdata_q;
  logic               next_we;
  logic   [IDX_W-1:0] next_waddr;
  logic   [IDX_W-1:0] next_wdata;
  logic   [IDX_W-1:0] init_index;
  flags_t             bcast_flags;
  logic   [IDX_W-1:0] bcast_next;
  logic               next_from_bcast;

  assign flag_re = (sel.kind == LS_NONEMPTY || sel.kind == LS_CFG) && !in_registers(sel.idx);

  gep_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(flags_t))
  ) u_flags (
      .clk  (clk),
      .re   (flag_re),
      .raddr(sel.idx[TABLE_AW-1:0]),
      .rdata(flag_rdata),
      .we   (flag_we && !in_registers(flag_waddr)),
      .waddr(flag_waddr[TABLE_AW-1:0]),
      .wdata(flag_wdata)
  );

  gep_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(IDX_W)
  ) u_next (
      .clk  (clk),
      .re   (next_re && !in_registers(next_raddr)),
      .raddr(next_raddr[TABLE_AW-1:0]),
      .rdata(next_rdata),
      .we   (next_we && !in_registers(next_waddr)),
      .waddr(next_waddr[TABLE_AW-1:0]),
      .wdata(next_wdata)
  );

  // Write the broadcast entry with the tables' write ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_flags     <= '0;
      bcast_next      <= '0;
      next_from_bcast <= 1'b0;
    end else begin
      if (flag_we && in_registers(flag_waddr)) bcast_flags <= flag_wdata;
      if (next_we && in_registers(next_waddr)) bcast_next <= next_wdata;
      next_from_bcast <= in_registers(next_raddr);
    end
  end

  // Read the broadcast entry a cycle after its address, where the tables return theirs
  always_ff @(posedge clk) begin
    flag_rdata_q <= in_registers(s1.idx) ? bcast_flags : flag_rdata;
    next_rdata_q <= next_from_bcast ? bcast_next : next_rdata;
  end

  // Remember the writes of the last three cycles
  logic               w3_flag;
  logic   [IDX_W-1:0] w3_flag_idx;
  flags_t             w3_flag_data;
  logic               w3_next;
  logic   [IDX_W-1:0] w3_next_idx;
  logic   [IDX_W-1:0] w3_next_data;
  logic               h1_flag;
  logic   [IDX_W-1:0] h1_flag_idx;
  flags_t             h1_flag_data;
  logic               h2_flag;
  logic   [IDX_W-1:0] h2_flag_idx;
  flags_t             h2_flag_data;

  flags_t             flags2;

  always_comb begin
    flags2 = flag_rdata_q;
    if (h2_flag && h2_flag_idx == s2.idx) flags2 = h2_flag_data;
    if (h1_flag && h1_flag_idx == s2.idx) flags2 = h1_flag_data;
    if (w3_flag && w3_flag_idx == s2.idx) flags2 = w3_flag_data;
  end

  // Calendar slot heads and tails

  typedef struct packed {
    logic [IDX_W-1:0] head;
    logic [IDX_W-1:0] tail;
  } slot_t;

  slot_t              slot_rdata;
  slot_t              slot_rdata_q;
  logic               slot_re;
  slot_t              slot2;
  logic               w3_slot;
  logic  [CAL_AW-1:0] w3_slot_idx;
  slot_t              w3_slot_data;
  logic               h1_slot;
  logic  [CAL_AW-1:0] h1_slot_idx;
  slot_t              h1_slot_data;
  logic               h2_slot;
  logic  [CAL_AW-1:0] h2_slot_idx;
  slot_t              h2_slot_data;

  assign slot_re = (sel.kind == LS_VISIT && sel.visit == LIST_CAL) || (sel.kind == LS_RELEASE);

  gep_ram_1r1w #(
      .DEPTH(CAL_SLOTS),
      .WIDTH($bits(slot_t))
  ) u_slots (
      .clk  (clk),
      .re   (slot_re),
      .raddr(sel.slot),
      .rdata(slot_rdata),
      .we   (w3_slot),
      .waddr(w3_slot_idx),
      .wdata(w3_slot_data)
  );

  always_ff @(posedge clk) begin
    slot_rdata_q <= slot_rdata;
  end

  // Forward the slot writes that the read missed
  always_comb begin
    slot2 = slot_rdata_q;
    if (h2_slot && h2_slot_idx == s2.slot) slot2 = h2_slot_data;
    if (h1_slot && h1_slot_idx == s2.slot) slot2 = h1_slot_data;
    if (w3_slot && w3_slot_idx == s2.slot) slot2 = w3_slot_data;
  end

  // Apply one list change
  logic             bypass_s3;
  logic             deq_fwd;
  logic [IDX_W-1:0] deq_fwd_data;
  logic [      1:0] head_wait;

  // Hand a bypass to the scheduler from the last stage, which saves a cycle of its latency
  assign bypass_valid = (s2.kind == LS_NONEMPTY) && !flags2.listed && slot_free && !bypass_s3
      && !list_valid && !flags2.owes;
  assign bypass_idx = s2.idx;

  // Place a calendar visit in the slot chosen at selection
  logic [CAL_AW-1:0] cal_slot;
  assign cal_slot = s2.slot;

  // Read the head's successor, back two cycles after a dequeue
  assign next_re    = (s2.kind == LS_DEQ) && list_valid && (head != tail) || (sel.kind == LS_CFG);
  assign next_raddr = (s2.kind == LS_DEQ) ? head : sel.idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1            <= '0;
      s2            <= '0;
      list_valid    <= 1'b0;
      head          <= '0;
      tail          <= '0;
      head_pending  <= 1'b0;
      head_wait     <= '0;
      deq_fwd       <= 1'b0;
      deq_fwd_data  <= '0;
      slot_valid    <= '0;
      cursor        <= '0;
      cal_time      <= '0;
      slot_end      <= '0;
      next_end      <= '0;
      release_due   <= 1'b0;
      w3_flag       <= 1'b0;
      w3_flag_idx   <= '0;
      w3_flag_data  <= '0;
      w3_next       <= 1'b0;
      w3_next_idx   <= '0;
      w3_next_data  <= '0;
      h1_flag       <= 1'b0;
      h1_flag_idx   <= '0;
      h1_flag_data  <= '0;
      h2_flag       <= 1'b0;
      h2_flag_idx   <= '0;
      h2_flag_data  <= '0;
      w3_slot       <= 1'b0;
      w3_slot_idx   <= '0;
      w3_slot_data  <= '0;
      h1_slot       <= 1'b0;
      h1_slot_idx   <= '0;
      h1_slot_data  <= '0;
      h2_slot       <= 1'b0;
      h2_slot_idx   <= '0;
      h2_slot_data  <= '0;
      bypass_s3     <= 1'b0;
      deq_rsp_valid <= 1'b0;
      deq_rsp_found <= 1'b0;
      deq_rsp_idx   <= '0;
      cfg_rsp_valid <= 1'b0;
      cfg_rsp_data  <= '0;
      init_busy     <= 1'b1;
      init_index    <= '0;
      init_done     <= 1'b0;
    end else begin
      s1            <= sel;
      s2            <= s1;

      w3_flag       <= 1'b0;
      w3_next       <= 1'b0;
      h1_flag       <= w3_flag;
      h1_flag_idx   <= w3_flag_idx;
      h1_flag_data  <= w3_flag_data;
      h2_flag       <= h1_flag;
      h2_flag_idx   <= h1_flag_idx;
      h2_flag_data  <= h1_flag_data;

      w3_slot       <= 1'b0;
      h1_slot       <= w3_slot;
      h1_slot_idx   <= w3_slot_idx;
      h1_slot_data  <= w3_slot_data;
      h2_slot       <= h1_slot;
      h2_slot_idx   <= h1_slot_idx;
      h2_slot_data  <= h1_slot_data;

      bypass_s3     <= 1'b0;
      deq_rsp_valid <= 1'b0;
      cfg_rsp_valid <= 1'b0;

      // Walk the tables after reset
      if (init_busy) begin
        init_index <= init_index + 1'b1;
        if (32'(init_index) == LAST_ENTRY) begin
          init_busy <= 1'b0;
          init_done <= 1'b1;
        end
      end

      // Advance the calendar when its slot is released
      if (release_take) begin
        cursor      <= cursor + 1'b1;
        cal_time    <= cal_time + slot_width;
        release_due <= signed'(advance_diff) >= 0;
      end else begin
        release_due <= signed'(stay_diff) >= 0;
      end

      // Keep the ends of this slot and the next, a cycle behind a new slot width
      if (release_take) begin
        slot_end <= cal_time + (slot_width << 1);
        next_end <= cal_time + (slot_width | (slot_width << 1));
      end else begin
        slot_end <= cal_time + slot_width;
        next_end <= cal_time + (slot_width << 1);
      end

      // Start the current slot at local time during the walk, and restart it at a loaded time, so that
      // every LLID keeps the slots it still waits. Walking the wheel to the new time would hold the
      // list step for one cycle a slot.
      if (init_busy || now_loaded) begin
        cal_time    <= now_tq;
        slot_end    <= now_tq + slot_width;
        next_end    <= now_tq + (slot_width << 1);
        release_due <= 1'b0;
      end

      // Take the head's successor
      if (head_pending) begin
        head_wait <= head_wait - 1'b1;
        if (head_wait == 2'd1) begin
          head_pending <= 1'b0;
          head         <= deq_fwd ? deq_fwd_data : next_rdata_q;
        end
      end

      case (s2.kind)
        LS_VISIT: begin
          case (s2.visit)
            LIST_APPEND: begin
              if (list_valid) begin
                w3_next      <= 1'b1;
                w3_next_idx  <= tail;
                w3_next_data <= s2.idx;
              end else begin
                list_valid <= 1'b1;
                head       <= s2.idx;
              end
              tail <= s2.idx;
            end
            LIST_CAL: begin
              w3_slot     <= 1'b1;
              w3_slot_idx <= cal_slot;
              if (slot_valid[cal_slot]) begin
                w3_next      <= 1'b1;
                w3_next_idx  <= slot2.tail;
                w3_next_data <= s2.idx;
                w3_slot_data <= '{head: slot2.head, tail: s2.idx};
              end else begin
                slot_valid[cal_slot] <= 1'b1;
                w3_slot_data         <= '{head: s2.idx, tail: s2.idx};
              end
            end
            default: begin
              w3_flag      <= 1'b1;
              w3_flag_idx  <= s2.idx;
              w3_flag_data <= '{owes: s2.owes, listed: 1'b0};
            end
          endcase
        end

        LS_RELEASE: begin
          if (slot_valid[s2.slot]) begin
            slot_valid[s2.slot] <= 1'b0;
            if (list_valid) begin
              w3_next      <= 1'b1;
              w3_next_idx  <= tail;
              w3_next_data <= slot2.head;
            end else begin
              list_valid <= 1'b1;
              head       <= slot2.head;
            end
            tail <= slot2.tail;
          end
        end

        LS_NONEMPTY: begin
          // Never link an LLID that is listed, in service or on the calendar
          if (!flags2.listed) begin
            w3_flag      <= 1'b1;
            w3_flag_idx  <= s2.idx;
            w3_flag_data <= '{owes: 1'b0, listed: 1'b1};
            if (slot_free && !bypass_s3 && !list_valid && !flags2.owes) begin
              bypass_s3 <= 1'b1;
            end else begin
              if (list_valid) begin
                w3_next      <= 1'b1;
                w3_next_idx  <= tail;
                w3_next_data <= s2.idx;
              end else begin
                list_valid <= 1'b1;
                head       <= s2.idx;
              end
              tail <= s2.idx;
            end
          end
        end

        LS_DEQ: begin
          deq_rsp_valid <= 1'b1;
          deq_rsp_found <= list_valid;
          deq_rsp_idx   <= head;
          if (list_valid) begin
            if (head == tail) begin
              list_valid <= 1'b0;
            end else begin
              head_pending <= 1'b1;
              head_wait    <= 2'd2;
              deq_fwd      <= w3_next && (w3_next_idx == head);
              deq_fwd_data <= w3_next_data;
            end
          end
        end

        LS_CFG: begin
          cfg_rsp_valid <= 1'b1;
          cfg_rsp_data  <= 128'({flags2.owes, flags2.listed, 10'(next_rdata_q)});
        end

        default: ;
      endcase
    end
  end

  assign flag_we    = init_busy || w3_flag;
  assign flag_waddr = init_busy ? init_index : w3_flag_idx;
  assign flag_wdata = init_busy ? '0 : w3_flag_data;
  assign next_we    = init_busy || w3_next;
  assign next_waddr = init_busy ? init_index : w3_next_idx;
  assign next_wdata = init_busy ? '0 : w3_next_data;

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check the FIFO bound
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(ne_push && !ne_pop && ne_count == (NE_AW + 1)'(NE_DEPTH)));

  // Check that no entry links to itself
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) w3_next |-> w3_next_idx != w3_next_data);

  // Check that a dequeue never meets a head still on its way
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2.kind == LS_DEQ |-> !head_pending);

  // Check that the release decode follows the selection
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) release_take == (sel.kind == LS_RELEASE));

  // Check that a load of local time restarts the current slot at once, with no walk of the wheel
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) now_loaded && !init_busy |=> cal_time == $past(
      now_tq
  ) && !release_due);

  // Check the calendar offset range
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) op_grant && op_kind == LIST_CAL |-> op_offset != '0 && 32'(op_offset) <= CAL_MAX_OFFSET);

  // Keep reference lists beside the tables
  logic                 ref_valid;
  logic [    IDX_W-1:0] ref_head;
  logic [    IDX_W-1:0] ref_tail;
  logic [    IDX_W-1:0] ref_next       [  INDEXES];
  logic [CAL_SLOTS-1:0] ref_slot_valid;
  logic [    IDX_W-1:0] ref_slot_head  [CAL_SLOTS];
  logic [    IDX_W-1:0] ref_slot_tail  [CAL_SLOTS];
  logic [  INDEXES-1:0] ref_member;
  logic [  INDEXES-1:0] ref_held;
  logic                 ref_deq_found;
  logic [    IDX_W-1:0] ref_deq_idx;
  logic                 s2_bypass;

  assign s2_bypass = (s2.kind == LS_NONEMPTY) && !flags2.listed && slot_free && !bypass_s3
      && !list_valid && !flags2.owes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid      <= 1'b0;
      ref_slot_valid <= '0;
      ref_member     <= '0;
      ref_held       <= '0;
      ref_deq_found  <= 1'b0;
      ref_deq_idx    <= '0;
    end else begin
      case (s2.kind)
        LS_VISIT: begin
          ref_held[s2.idx] <= 1'b0;
          if (s2.visit == LIST_APPEND) begin
            ref_member[s2.idx] <= 1'b1;
            if (ref_valid) ref_next[ref_tail] <= s2.idx;
            else ref_head <= s2.idx;
            ref_valid <= 1'b1;
            ref_tail  <= s2.idx;
          end
          if (s2.visit == LIST_CAL) begin
            ref_member[s2.idx] <= 1'b1;
            if (ref_slot_valid[cal_slot]) ref_next[ref_slot_tail[cal_slot]] <= s2.idx;
            else ref_slot_head[cal_slot] <= s2.idx;
            ref_slot_valid[cal_slot] <= 1'b1;
            ref_slot_tail[cal_slot]  <= s2.idx;
          end
        end

        LS_NONEMPTY: begin
          if (!ref_member[s2.idx] && !ref_held[s2.idx]) begin
            if (s2_bypass) begin
              ref_held[s2.idx] <= 1'b1;
            end else begin
              ref_member[s2.idx] <= 1'b1;
              if (ref_valid) ref_next[ref_tail] <= s2.idx;
              else ref_head <= s2.idx;
              ref_valid <= 1'b1;
              ref_tail  <= s2.idx;
            end
          end
        end

        LS_RELEASE: begin
          if (ref_slot_valid[s2.slot]) begin
            ref_slot_valid[s2.slot] <= 1'b0;
            if (ref_valid) ref_next[ref_tail] <= ref_slot_head[s2.slot];
            else ref_head <= ref_slot_head[s2.slot];
            ref_valid <= 1'b1;
            ref_tail  <= ref_slot_tail[s2.slot];
          end
        end

        LS_DEQ: begin
          ref_deq_found <= ref_valid;
          ref_deq_idx   <= ref_head;
          if (ref_valid) begin
            ref_member[ref_head] <= 1'b0;
            ref_held[ref_head]   <= 1'b1;
            if (ref_head == ref_tail) ref_valid <= 1'b0;
            else ref_head <= ref_next[ref_head];
          end
        end

        default: ;
      endcase
    end
  end

  // Check the slot RAM and its forwarding against the reference slots
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2.kind == LS_RELEASE || (s2.kind == LS_VISIT && s2.visit == LIST_CAL) |-> slot_valid[s2.slot] == ref_slot_valid[s2.slot]);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2.kind == LS_RELEASE && ref_slot_valid[s2.slot] |-> slot2.head == ref_slot_head[s2.slot] && slot2.tail == ref_slot_tail[s2.slot]);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2.kind == LS_VISIT && s2.visit == LIST_CAL && ref_slot_valid[s2.slot] |-> slot2.tail == ref_slot_tail[s2.slot]);

  // Check that the listed flag means listed, on the calendar or held by the scheduler
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2.kind == LS_NONEMPTY |-> flags2.listed == (ref_member[s2.idx] || ref_held[s2.idx]));

  // Check that no LLID is linked twice
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2.kind == LS_VISIT && s2.visit != LIST_LEAVE |-> !ref_member[s2.idx]);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (ref_member & ref_held) == '0);

  // Check that every dequeue returns the reference head, so no append was lost
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2.kind == LS_DEQ |=> deq_rsp_valid && deq_rsp_found == ref_deq_found && (!ref_deq_found || deq_rsp_idx == ref_deq_idx));

  // Check that a bypass passes only an empty list
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_bypass |-> !ref_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_bypass == bypass_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) bypass_valid |-> bypass_idx == s2.idx);
`endif

endmodule
