// ONU REPORT boundary engine

module gep_orpt_report
  import gep_pkg::*;
#(
    parameter int unsigned QUEUES = ONU_QUEUES,
    parameter int unsigned SETS = ONU_SETS,
    parameter int unsigned RING_AW = 7,
    parameter int unsigned BYTES_W = 11,
    parameter int unsigned TQ_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic [SETS-1:0][LEN_W-1:0] threshold,

    // Queue events and ring pointers
    input logic [        QUEUES-1:0][RING_AW:0] ring_head,
    input logic [        QUEUES-1:0][RING_AW:0] ring_tail,
    input logic                                 commit_valid,
    input logic [$clog2(QUEUES)-1:0]            commit_queue,
    input logic                                 dequeue_valid,
    input logic [$clog2(QUEUES)-1:0]            dequeue_queue,
    input logic [       BYTES_W-1:0]            dequeue_bytes,
    input logic [          TQ_W-1:0]            dequeue_tq,

    // Frame-length ring read port
    output logic                              ring_req,
    output logic [$clog2(QUEUES)+RING_AW-1:0] ring_addr,
    input  logic                              ring_grant,
    input  logic                              ring_rvalid,
    input  logic [          BYTES_W+TQ_W-1:0] ring_rdata,

    output gep_onu_report_t onu_report
);

  localparam int unsigned QW = $clog2(QUEUES);
  localparam int unsigned SW = $clog2(SETS);
  localparam int unsigned SLOTS = QUEUES * SETS;
  localparam int unsigned SLOT_W = QW + SW;
  localparam int unsigned PTR_W = RING_AW + 1;

  // Boundary state, slot = {queue, set}

  logic [SLOTS-1:0][PTR_W-1:0] bound;
  logic [SLOTS-1:0][LEN_W-1:0] sum_bytes;
  logic [SLOTS-1:0][LEN_W-1:0] sum_tq;
  logic [SLOTS-1:0]            pending;
  logic [SLOTS-1:0]            inflight;

  logic [ SETS-1:0][LEN_W-1:0] threshold_q;
  logic [ SETS-1:0]            threshold_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) threshold_q <= '0;
    else threshold_q <= threshold;
  end

  for (genvar s = 0; s < SETS; s++) begin : g_change
    assign threshold_change[s] = threshold[s] != threshold_q[s];
  end

  // Register the queue events
  // The engine works one cycle behind the queues, on registered events and pointers, to keep
  // the transmit pick out of the boundary sums. A ring entry is only rewritten after its
  // departure has reached the engine, so every entry it reads is still valid.
  logic [ QUEUES-1:0][PTR_W-1:0] ring_head_q;
  logic [ QUEUES-1:0][PTR_W-1:0] ring_tail_q;
  logic                          commit_valid_q;
  logic [     QW-1:0]            commit_queue_q;
  logic                          dequeue_valid_q;
  logic [     QW-1:0]            dequeue_queue_q;
  logic [BYTES_W-1:0]            dequeue_bytes_q;
  logic [   TQ_W-1:0]            dequeue_tq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q     <= '0;
      ring_tail_q     <= '0;
      commit_valid_q  <= 1'b0;
      commit_queue_q  <= '0;
      dequeue_valid_q <= 1'b0;
      dequeue_queue_q <= '0;
      dequeue_bytes_q <= '0;
      dequeue_tq_q    <= '0;
    end else begin
      ring_head_q     <= ring_head;
      ring_tail_q     <= ring_tail;
      commit_valid_q  <= commit_valid;
      commit_queue_q  <= commit_queue;
      dequeue_valid_q <= dequeue_valid;
      dequeue_queue_q <= dequeue_queue;
      dequeue_bytes_q <= dequeue_bytes;
      dequeue_tq_q    <= dequeue_tq;
    end
  end

  // Slots touched by an event this cycle

  logic [SLOTS-1:0] touched;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      for (int s = 0; s < SETS; s++) begin
        touched[q*SETS+s] = (commit_valid_q && (commit_queue_q == QW'(q))) ||
                            (dequeue_valid_q && (dequeue_queue_q == QW'(q))) ||
                            threshold_change[s];
      end
    end
  end

  // Pick the next slot round robin
  // A picked slot is held as a candidate for one cycle and only then sent to the ring, to
  // keep the round-robin search off the RAM enable. It counts as in flight from the pick on.

  logic [SLOT_W-1:0] rr;
  logic              pick_valid;
  logic [SLOT_W-1:0] pick;
  logic              cand_valid;
  logic [SLOT_W-1:0] cand;
  logic [    QW-1:0] cand_queue;
  logic              cand_at_tail;

  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] slot;
      slot = rr + SLOT_W'(k);
      if (pending[slot] && !inflight[slot]) begin
        pick_valid = 1'b1;
        pick       = slot;
      end
    end
  end

  assign cand_queue   = cand[SLOT_W-1:SW];
  assign cand_at_tail = bound[cand] == ring_tail_q[cand_queue];
  assign ring_req     = cand_valid && !cand_at_tail && !touched[cand];
  assign ring_addr    = {cand_queue, bound[cand][RING_AW-1:0]};

  // Read pipeline: ring RAM, then its output register

  logic              stage1_valid;
  logic [SLOT_W-1:0] stage1_slot;
  logic              stage1_stale;
  logic              stage2_valid;
  logic [SLOT_W-1:0] stage2_slot;
  logic              stage2_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr           <= '0;
      cand_valid   <= 1'b0;
      cand         <= '0;
      stage1_valid <= 1'b0;
      stage1_slot  <= '0;
      stage1_stale <= 1'b0;
      stage2_valid <= 1'b0;
      stage2_slot  <= '0;
      stage2_stale <= 1'b0;
    end else begin
      if (pick_valid) rr <= pick + 1'b1;
      cand_valid   <= pick_valid;
      cand         <= pick;
      stage1_valid <= ring_req && ring_grant;
      stage1_slot  <= cand;
      stage1_stale <= 1'b0;
      stage2_valid <= stage1_valid;
      stage2_slot  <= stage1_slot;
      stage2_stale <= stage1_stale || touched[stage1_slot];
    end
  end

  // Advance one boundary when the next frame fits its threshold

  logic [BYTES_W-1:0] next_bytes;
  logic [   TQ_W-1:0] next_tq;
  logic [    LEN_W:0] trial_bytes;
  logic               apply;
  logic               fits;
  logic [     SW-1:0] stage2_set;

  assign next_bytes  = ring_rdata[TQ_W+:BYTES_W];
  assign next_tq     = ring_rdata[TQ_W-1:0];
  assign stage2_set  = stage2_slot[SW-1:0];
  assign trial_bytes = (LEN_W + 1)'(sum_bytes[stage2_slot]) + (LEN_W + 1)'(next_bytes);
  assign fits        = trial_bytes <= (LEN_W + 1)'(threshold_q[stage2_set]);
  assign apply       = stage2_valid && ring_rvalid && !stage2_stale && !touched[stage2_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound     <= '0;
      sum_bytes <= '0;
      sum_tq    <= '0;
      pending   <= '0;
      inflight  <= '0;
    end else begin
      // Retire the read in flight, or a candidate that was not sent
      if (stage2_valid) inflight[stage2_slot] <= 1'b0;
      if (cand_valid && !(ring_req && ring_grant)) inflight[cand] <= 1'b0;
      if (pick_valid) inflight[pick] <= 1'b1;

      if (apply) begin
        if (fits) begin
          bound[stage2_slot]     <= bound[stage2_slot] + 1'b1;
          sum_bytes[stage2_slot] <= sum_bytes[stage2_slot] + LEN_W'(next_bytes);
          sum_tq[stage2_slot]    <= sum_tq[stage2_slot] + LEN_W'(next_tq);
        end else begin
          pending[stage2_slot] <= 1'b0;
        end
      end

      // Nothing left to take in at the tail
      if (cand_valid && cand_at_tail && !touched[cand]) pending[cand] <= 1'b0;

      // Move boundaries past a departing head
      for (int q = 0; q < QUEUES; q++) begin
        for (int s = 0; s < SETS; s++) begin
          if (touched[q*SETS+s]) pending[q*SETS+s] <= 1'b1;
          if (dequeue_valid_q && (dequeue_queue_q == QW'(q))) begin
            if (bound[q*SETS+s] == ring_head_q[q]) begin
              bound[q*SETS+s] <= ring_head_q[q] + 1'b1;
            end else begin
              sum_bytes[q*SETS+s] <= sum_bytes[q*SETS+s] - LEN_W'(dequeue_bytes_q);
              sum_tq[q*SETS+s]    <= sum_tq[q*SETS+s] - LEN_W'(dequeue_tq_q);
            end
          end
          if (threshold_change[s]) begin
            bound[q*SETS+s] <= ring_head_q[q] + RING_AW'(dequeue_valid_q && (dequeue_queue_q == QW'(q)));
            sum_bytes[q*SETS+s] <= '0;
            sum_tq[q*SETS+s] <= '0;
          end
        end
      end
    end
  end

  // REPORT values and busy bits

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      onu_report <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        onu_report.busy[q] <= 1'b0;
        for (int s = 0; s < SETS; s++) begin
          onu_report.qlen[s][q] <= sum_tq[q*SETS+s];
          if (pending[q*SETS+s] || inflight[q*SETS+s] || touched[q*SETS+s]) begin
            onu_report.busy[q] <= 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) stage2_valid |-> ring_rvalid);

  for (genvar q = 0; q < QUEUES; q++) begin : g_assert_queue
    for (genvar s = 0; s < SETS; s++) begin : g_assert_set
      a_bound_in_queue :
      assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        (bound[q*SETS+s] - ring_head_q[q]) <= (ring_tail_q[q] - ring_head_q[q]));
    end
  end

  a_one_read_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    ring_req |-> !(stage1_valid && (stage1_slot == cand)) && !(stage2_valid && (stage2_slot == cand)));

  a_pick_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    pick_valid && cand_valid |-> pick != cand);
`endif

endmodule
