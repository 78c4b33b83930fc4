// Announcement queue of the OLT

module gep_crypt_olt_ann
  import gep_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input gep_now_t now,
    input logic     init_done,
    input logic     alloc_ready,

    input gep_llid_msg_t ann,
    input gep_llid_msg_t ann_cancel,

    output logic      take,
    output gep_llid_t take_llid,
    output logic      drop_taken
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Hold announcements not yet taken, oldest at the head
  gep_llid_t entries     [DEPTH];
  ptr_t      head;
  count_t    count;

  // Cancel the youngest announcement taken before the cancel, one clock
  // later, which keeps the cancel off the keystream paths. An announcement in
  // the cycle of the cancel is queued rather than taken, so the cancelled one
  // is still the youngest queued or the youngest taken.
  logic      cancel_now;
  logic      cancel_q;
  logic      newer_q;
  logic      drop_queued;
  ptr_t      drop_slot;
  logic      drop_at_head;

  assign cancel_now   = ann_cancel.valid;
  assign drop_queued  = cancel_q && (count > COUNT_W'(newer_q));
  assign drop_taken   = cancel_q && !drop_queued;
  assign drop_slot    = head + PTR_W'(count) - PTR_W'(1) - PTR_W'(newer_q);
  assign drop_at_head = drop_queued && (drop_slot == head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
      newer_q  <= 1'b0;
    end else begin
      cancel_q <= cancel_now;
      newer_q  <= cancel_now && ann.valid;
    end
  end

  // Take at most one announcement per TQ, never the one being cancelled
  logic      taken_any;
  gep_time_t taken_tq;
  logic      tq_free;
  logic      queue_ready;
  logic      direct;
  logic      push;
  logic      pop;
  ptr_t      push_slot;

  assign tq_free = !taken_any || (now.tq != taken_tq);
  assign queue_ready = (count != '0) && !drop_at_head;
  assign direct = (count == '0) && ann.valid && !cancel_now;
  assign take = init_done && alloc_ready && tq_free && (queue_ready || direct);
  assign take_llid = (count == '0) ? ann.llid : entries[head];
  assign pop = take && (count != '0);
  assign push = ann.valid && !(take && (count == '0));
  assign push_slot = head + PTR_W'(count) - PTR_W'(drop_queued);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head      <= '0;
      count     <= '0;
      taken_any <= 1'b0;
      taken_tq  <= '0;
    end else begin
      if (pop) head <= head + 1'b1;
      count <= count + COUNT_W'(push) - COUNT_W'(pop) - COUNT_W'(drop_queued);
      if (take) begin
        taken_any <= 1'b1;
        taken_tq  <= now.tq;
      end
    end
  end

  // Close the gap of a cancelled entry that has the newer one behind it
  always_ff @(posedge clk) begin
    if (drop_queued && newer_q) entries[drop_slot] <= entries[drop_slot+1'b1];
    if (push) entries[push_slot] <= ann.llid;
  end
  // Mark unused signals
  logic unused_ann;

  assign unused_ann = ^now.phase;

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Remember the youngest announcement not cancelled
  logic      youngest_live;
  gep_llid_t youngest_llid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      youngest_live <= 1'b0;
      youngest_llid <= '0;
    end else if (ann.valid) begin
      youngest_live <= 1'b1;
      youngest_llid <= ann.llid;
    end else if (cancel_now) begin
      youngest_live <= 1'b0;
    end
  end

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    push && !pop && !drop_queued |-> count < COUNT_W'(DEPTH));

  a_cancel_has_announcement :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cancel_now |-> youngest_live);

  a_cancel_matches_youngest :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    cancel_now |-> ann_cancel.llid == youngest_llid);

  a_drop_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    drop_queued && newer_q |-> count >= COUNT_W'(2));

  a_one_take_per_tq :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    take && taken_any |-> now.tq != taken_tq);
`endif

endmodule
