// Window placement

module gep_usched_place
  import gep_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input gep_time_t           now_tq,
    input logic                now_loaded,
    input gep_len_t            lead,
    input logic      [LEN_W:0] proc_gate,

    // Window to place
    input logic               in_valid,
    input gep_len_t           in_rtt,
    input logic     [LEN_W:0] in_guard,   // laser-on plus sync
    input logic     [LEN_W:0] in_body,    // granted length, plus the largest RTT for discovery
    input gep_len_t           in_length,  // granted length
    input gep_len_t           in_off,     // laser-off
    input gep_len_t           in_gap,     // rate-change gap after next_free

    // Placed window
    output logic                  out_valid,
    output gep_time_t             out_win_start,  // A, start of laser-on at the receiver
    output gep_time_t             out_win_end,    // end of laser-off at the receiver
    output gep_time_t             out_arrival,    // first data TQ at the receiver
    output gep_time_t             out_start,      // GATE start, ONU time
    output gep_time_t             out_deadline,
    output logic      [LEN_W+1:0] out_gate_len,

    output gep_time_t next_free
);

  localparam int unsigned FAR_BIT = 24;

  // Sample local time plus lead, with one TQ for the pipeline
  gep_time_t now_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_lead <= '0;
    else now_lead <= now_tq + TIME_W'(lead) + 1'b1;
  end

  // Size the window and find its earliest arrival
  //
  // The sums against the candidate are formed here, ahead of the comparison
  // with next_free, because a compare followed by an add misses the cycle.
  // The sizes are narrow, so each of these is one 32-bit add.
  logic                  s1_valid;
  gep_time_t             s1_cand;
  gep_time_t             s1_cand_end;
  gep_time_t             s1_cand_arrival;
  gep_time_t             s1_cand_start;
  logic      [LEN_W+1:0] s1_gate_len;
  gep_time_t             s1_cand_less_gap;
  gep_len_t              s1_gap;
  logic      [LEN_W+1:0] s1_guard_gap;
  logic      [LEN_W+3:0] s1_total_gap;
  logic      [LEN_W+1:0] s1_rtt_less_gap;
  logic      [LEN_W+3:0] in_reach;
  logic      [LEN_W+1:0] in_first;
  logic      [LEN_W+1:0] in_rtt_less_gap;

  assign in_reach = (LEN_W + 4)'(in_rtt) + (LEN_W + 4)'(in_guard) + (LEN_W + 4)'(in_body) +
                    (LEN_W + 4)'(in_off);
  assign in_first = (LEN_W + 2)'(in_rtt) + (LEN_W + 2)'(in_guard);
  assign in_rtt_less_gap = (LEN_W + 2)'(in_rtt) - (LEN_W + 2)'(in_gap);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_cand <= now_lead + TIME_W'(in_rtt);
      s1_cand_end <= now_lead + TIME_W'(in_reach);
      s1_cand_arrival <= now_lead + TIME_W'(in_first);
      s1_cand_start <= now_lead;
      s1_gate_len <= (LEN_W + 2)'(in_guard) + (LEN_W + 2)'(in_length) + (LEN_W + 2)'(in_off);
      s1_cand_less_gap <= now_lead + TIME_W'($signed(in_rtt_less_gap));
      s1_gap <= in_gap;
      s1_guard_gap <= (LEN_W + 2)'(in_guard) + (LEN_W + 2)'(in_gap);
      s1_total_gap    <= (LEN_W + 4)'(in_guard) + (LEN_W + 4)'(in_body) + (LEN_W + 4)'(in_off) +
                         (LEN_W + 4)'(in_gap);
      s1_rtt_less_gap <= in_rtt_less_gap;
    end
  end

  // Place it against next_free plus the gap
  //
  // The gap is taken off the candidate a stage early, so the comparison with
  // next_free stays one subtraction.
  gep_time_t cand_ahead;
  logic      take_free;
  gep_time_t arrival_a;
  gep_time_t free_start;
  gep_time_t free_end;
  gep_time_t win_end;
  gep_time_t free_ahead;
  logic      free_behind;
  logic      free_far;

  assign cand_ahead = s1_cand_less_gap - next_free;
  assign take_free = cand_ahead[TIME_W-1];
  assign free_start = next_free + TIME_W'(s1_gap);
  assign arrival_a = take_free ? free_start : s1_cand;
  assign free_end = next_free + TIME_W'(s1_total_gap);
  assign win_end = take_free ? free_end : s1_cand_end;

  // Move next_free to local time when it falls behind, when local time is
  // loaded, and when it runs implausibly far ahead. The last only follows a
  // load that met a placement.
  assign free_ahead = next_free - now_tq;
  assign free_behind = free_ahead[TIME_W-1];
  assign free_far = !free_ahead[TIME_W-1] && (free_ahead[TIME_W-2:FAR_BIT] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_free <= '0;
    else if (s1_valid) next_free <= win_end;
    else if (now_loaded || free_behind || free_far) next_free <= now_tq;
  end

  logic                  s2_valid;
  gep_time_t             s2_win_start;
  gep_time_t             s2_win_end;
  gep_time_t             s2_arrival;
  gep_time_t             s2_start;
  logic      [LEN_W+1:0] s2_gate_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_win_start <= arrival_a;
      s2_win_end   <= win_end;
      s2_arrival   <= take_free ? next_free + TIME_W'(s1_guard_gap) : s1_cand_arrival;
      s2_start     <= take_free ? next_free - TIME_W'($signed(s1_rtt_less_gap)) : s1_cand_start;
      s2_gate_len  <= s1_gate_len;
    end
  end

  // Compute the GATE deadline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out_win_start <= s2_win_start;
      out_win_end   <= s2_win_end;
      out_arrival   <= s2_arrival;
      out_start     <= s2_start;
      out_deadline  <= s2_start - TIME_W'(proc_gate);
      out_gate_len  <= s2_gate_len;
    end
  end

`ifdef FORMAL
  // Relate the sampled time to local time
  logic      formal_settled;
  gep_time_t formal_lead_gap;
  gep_time_t formal_cand_gap;
  gep_len_t  s1_rtt;

  always_ff @(posedge clk) begin
    if (in_valid) s1_rtt <= in_rtt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) formal_settled <= 1'b0;
    else formal_settled <= 1'b1;
  end

  assign formal_lead_gap = now_lead - now_tq - TIME_W'(lead);
  assign formal_cand_gap = s1_cand - now_tq - TIME_W'(lead) - TIME_W'(s1_rtt);

  always_comb begin
    if (formal_settled) begin
      assert ((formal_lead_gap == 32'd0) || (formal_lead_gap == 32'd1));
      if (s1_valid) assert ((formal_cand_gap == 32'd0) || (formal_cand_gap == 32'd1));
    end
  end
`endif

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check placement after next_free and its gap
  a_after_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s1_valid |-> $signed(
      gep_time_t'(arrival_a - free_start)
  ) >= 0);

  // Check window sizes
  a_end_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_valid |-> $signed(
      gep_time_t'(out_win_end - out_win_start)
  ) >= 0);
`endif

endmodule
