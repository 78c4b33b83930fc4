// Announcement proof harness

module formal_crypt_tables
  import gep_pkg::*;
  import gep_crypt_pkg::*;
(
    input logic clk,

    // Free inputs
    input logic      time_step,
    input logic      ann_valid,
    input gep_llid_t ann_llid,
    input logic      cancel_valid,
    input logic      alloc_ready
);

  localparam gep_cfg_t CFG = gep_cfg_make(GEP_OLT, 4);
  localparam int unsigned REF_DEPTH = 8;
  localparam int unsigned REF_W = 3;

  // Reset in the first cycle only
  logic rst_n;
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  // Let the local time stand or move on by one TQ in any clock
  gep_time_t now_tq;

  always_ff @(posedge clk) begin
    if (first) now_tq <= '0;
    else if (time_step) now_tq <= now_tq + 1'b1;
  end

  // Unit under proof
  logic          init_done;
  gep_cfg_rsp_t  cfg_rsp;
  logic          irq_crypt;
  gep_llid_msg_t retire_ack;
  logic          any_enabled;
  logic          alloc;
  logic          fill;
  logic          fill_encrypt;
  logic          fill_blank;
  gep_block_t    fill_key;
  gep_time_t     fill_iv;
  gep_llid_t     fill_llid;
  logic          fill_index;
  logic          cancel;
  logic          drop;
  gep_llid_t     youngest_llid;

  gep_crypt_olt_tables #(
      .CFG(CFG)
  ) u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         ('{tq: now_tq, phase: '0}),
      .init_done   (init_done),
      .cfg_req     ('0),
      .cfg_rsp     (cfg_rsp),
      .irq_crypt   (irq_crypt),
      .ann         ('{valid: ann_valid, llid: ann_llid}),
      .ann_cancel  ('{valid: cancel_valid, llid: youngest_llid}),
      .retire      ('0),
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
      .cancel      (cancel),
      .drop        (drop)
  );

  // Keep the announcements in a reference queue. A cancellation removes, a
  // clock later, the youngest one announced before it while that one has not
  // opened its frame.
  gep_llid_t             ref_llid      [REF_DEPTH];
  logic      [  REF_W:0] ref_count;
  logic      [REF_W-1:0] ref_head;
  logic      [REF_W-1:0] ref_tail;
  logic                  youngest_live;
  logic                  cancel_q;
  logic                  newer_q;
  logic                  ref_drop;
  logic      [REF_W-1:0] drop_slot;

  assign ref_drop  = cancel_q && (ref_count > (REF_W + 1)'(newer_q));
  assign drop_slot = ref_tail - REF_W'(1) - REF_W'(newer_q);

  always_ff @(posedge clk) begin
    if (first) begin
      ref_count     <= '0;
      ref_head      <= '0;
      ref_tail      <= '0;
      youngest_live <= 1'b0;
      youngest_llid <= '0;
      cancel_q      <= 1'b0;
      newer_q       <= 1'b0;
    end else begin
      cancel_q <= cancel_valid;
      newer_q  <= cancel_valid && ann_valid;
      if (ref_drop && newer_q) ref_llid[drop_slot] <= ref_llid[drop_slot+1'b1];
      if (ann_valid) begin
        ref_llid[ref_tail-REF_W'(ref_drop)] <= ann_llid;
        youngest_live <= 1'b1;
        youngest_llid <= ann_llid;
      end else if (cancel_valid) begin
        youngest_live <= 1'b0;
      end
      if (fill) ref_head <= ref_head + 1'b1;
      ref_tail <= ref_tail + REF_W'(ann_valid) - REF_W'(ref_drop);
      ref_count <= ref_count + (REF_W + 1)'(ann_valid) - (REF_W + 1)'(fill) -
          (REF_W + 1)'(ref_drop);
    end
  end

  // Remember the IV time of the last frame
  logic      have_iv;
  gep_time_t last_iv;
  logic      have_take;
  gep_time_t last_take_tq;

  always_ff @(posedge clk) begin
    if (first) begin
      have_iv   <= 1'b0;
      have_take <= 1'b0;
    end else begin
      if (fill) begin
        have_iv <= 1'b1;
        last_iv <= fill_iv;
      end
      if (alloc) begin
        have_take    <= 1'b1;
        last_take_tq <= now_tq;
      end
    end
  end

  // Announce only after the tables are walked, with room in the queue, as
  // the scheduler does
  always_comb begin
    if (!first) begin
      assume (!ann_valid || (init_done && (ref_count < 4)));
      assume (!cancel_valid || youngest_live);
`ifndef CANCEL
      assume (!cancel_valid);
`endif
    end
  end

  // Frames are opened in announcement order, each once, with a new IV time
  always_ff @(posedge clk) begin
    if (!first) begin
      a_fill_in_order : assert (!fill || ((ref_count != '0) && (fill_llid == ref_llid[ref_head])));
      a_iv_unique : assert (!fill || !have_iv || (fill_iv != last_iv));
      a_one_take_per_tq : assert (!alloc || !have_take || (now_tq != last_take_tq));
      a_fill_not_cancelled :
      assert (!(fill && ref_drop && (ref_count == (REF_W + 1)'(1 + newer_q))));
      c_two_frames : cover (fill && have_iv);
      c_cancel_queued : cover (ref_drop && newer_q && (ref_count == 3));
      c_cancel_then_fill : cover (fill && have_iv && $past(cancel_valid, 2));
    end
  end

endmodule
