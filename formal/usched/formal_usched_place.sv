// Window placement proof harness

module formal_usched_place
  import gep_pkg::*;
(
    input logic clk,

    // Free inputs
    input logic                                  in_valid,
    input gep_len_t                              lead,
    input logic      [  LEN_W:0]                 proc_gate,
    input gep_time_t                             start_tq,
    input gep_len_t                              in_rtt,
    input logic      [  LEN_W:0]                 in_guard,
    input logic      [  LEN_W:0]                 in_body,
    input gep_len_t                              in_length,
    input gep_len_t                              in_off,
    input gep_rate_e                             in_rate,
    input gep_len_t                              in_gap,
    input logic      [RATES-1:0][RX_DELAY_W-1:0] delay
);

  // Reset in the first cycle only, grants from the third, as after table initialisation
  logic       rst_n;
  logic [1:0] age;
  logic       grant_ok;

  initial age = '0;

  always_ff @(posedge clk) if (age != 2'd3) age <= age + 1'b1;

  assign rst_n = (age != 2'd0);
  assign grant_ok = (age == 2'd3);

  // Local time, one TQ every five clocks, from any start
  gep_time_t now_tq;
  logic [2:0] phase;

  initial phase = '0;

  always_ff @(posedge clk) begin
    if (age == 2'd0) begin
      now_tq <= start_tq;
    end else if (phase == 3'd4) begin
      phase  <= '0;
      now_tq <= now_tq + 1'b1;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  logic                  out_valid;
  gep_time_t             out_win_start;
  gep_time_t             out_win_end;
  gep_time_t             out_arrival;
  gep_time_t             out_start;
  gep_time_t             out_deadline;
  logic      [LEN_W+1:0] out_gate_len;
  gep_time_t             next_free;

  // Give each window any gap that covers the difference of the delays, which
  // the delay proof shows of the unit's gap
  localparam int unsigned WIDE_W = TIME_W + 4;

  gep_rate_e                prev_rate;
  gep_rate_e                rate_s1;
  gep_rate_e                rate_s2;
  gep_rate_e                rate_s3;
  logic signed [WIDE_W-1:0] gap_cover;

  always_ff @(posedge clk) begin
    if (!rst_n) prev_rate <= RATE_10G;
    else if (in_valid && grant_ok) prev_rate <= in_rate;
  end

  assign gap_cover = 5 * $signed(
      WIDE_W'(in_gap)
  ) + $signed(
      WIDE_W'(delay[in_rate])
  ) - $signed(
      WIDE_W'(delay[prev_rate])
  );

  // Hold every window at 10 Gb/s with no gap in the single-rate task, which
  // keeps the depth of the proof without rates
  always_comb begin
    if (in_valid && grant_ok) begin
      assume ((gap_cover >= 0) && (in_gap <= gep_len_t'(4096)));
`ifndef FORMAL_RATES
      assume ((in_rate == RATE_10G) && (in_gap == '0));
`endif
    end
  end

  gep_usched_place u_place (
      .clk          (clk),
      .rst_n        (rst_n),
      .now_tq       (now_tq),
      .now_loaded   (1'b0),
      .lead         (lead),
      .proc_gate    (proc_gate),
      .in_valid     (in_valid && grant_ok),
      .in_rtt       (in_rtt),
      .in_guard     (in_guard),
      .in_body      (in_body),
      .in_length    (in_length),
      .in_off       (in_off),
      .in_gap       (in_gap),
      .out_valid    (out_valid),
      .out_win_start(out_win_start),
      .out_win_end  (out_win_end),
      .out_arrival  (out_arrival),
      .out_start    (out_start),
      .out_deadline (out_deadline),
      .out_gate_len (out_gate_len),
      .next_free    (next_free)
  );

  // Hold the registers constant for the run
  gep_len_t                             lead_q;
  logic     [  LEN_W:0]                 proc_gate_q;
  logic     [RATES-1:0][RX_DELAY_W-1:0] delay_q;

  always_ff @(posedge clk) begin
    lead_q      <= lead;
    proc_gate_q <= proc_gate;
    delay_q     <= delay;
  end

  always_comb begin
    if (age != 2'd0) assume ((lead == lead_q) && (proc_gate == proc_gate_q) && (delay == delay_q));
  end

  // The allocator issues no grant while the timeline runs far ahead
  gep_time_t free_ahead;

  assign free_ahead = next_free - now_tq;

  always_comb begin
    if (in_valid && grant_ok) assume (!free_ahead[TIME_W-1] && (free_ahead < 32'h0008_0000));
  end

  // Remember the end of the previous window
  gep_time_t last_end;
  gep_rate_e last_rate;
  logic      have_last;

  gep_time_t since_last;

  assign since_last = now_tq - last_end;

  // Forget a window that ended 2^30 TQ ago, past any modular comparison
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_last <= 1'b0;
      last_end  <= '0;
      last_rate <= RATE_10G;
    end else if (out_valid) begin
      have_last <= 1'b1;
      last_end  <= out_win_end;
      last_rate <= rate_s3;
    end else if (!since_last[TIME_W-1] && since_last[TIME_W-2]) begin
      have_last <= 1'b0;
    end
  end

  // Keep next_free close to local time and after the last window
  gep_time_t free_after_last;

  assign free_after_last = next_free - last_end;

  always_ff @(posedge clk) begin
    if (grant_ok) begin
      assert ((free_ahead == 32'hffff_ffff) || (!free_ahead[TIME_W-1] &&
                                                (free_ahead < 32'h0100_0000)));
      assert (phase <= 3'd4);
    end
    if (grant_ok && have_last) begin
      assert ((free_ahead == 32'hffff_ffff) || (!free_ahead[TIME_W-1] &&
                                                (free_ahead < 32'h0020_0000)));
      assert (!free_after_last[TIME_W-1]);
      assert (!since_last[TIME_W-1] || (since_last > 32'hffe0_0000));
    end
  end

  // No two windows overlap, guards included
  gep_time_t gap;

  assign gap = out_win_start - last_end;

  always_ff @(posedge clk) begin
    if (rst_n && out_valid && have_last) assert (!gap[TIME_W-1]);
  end

  // Every GATE request leaves at least lead less the allowance and one GATE
  gep_time_t room;
  logic signed [TIME_W+1:0] room_wide;
  logic signed [TIME_W+1:0] floor_wide;

  assign room = out_deadline - now_tq;
  assign room_wide = (TIME_W + 2)'($signed(room));
  assign floor_wide = $signed((TIME_W + 2)'(lead)) - $signed((TIME_W + 2)'(proc_gate));

  always_ff @(posedge clk) begin
    if (rst_n && out_valid) assert (room_wide >= floor_wide);
  end


  // The first data TQ follows laser-on and sync from the window start
  logic [LEN_W:0] guard_s1;
  logic [LEN_W:0] guard_s2;
  logic [LEN_W:0] guard_s3;

  always_ff @(posedge clk) begin
    guard_s1 <= in_guard;
    guard_s2 <= guard_s1;
    guard_s3 <= guard_s2;
    rate_s1  <= in_rate;
    rate_s2  <= rate_s1;
    rate_s3  <= rate_s2;
  end

  // The start plus its D is no earlier than the previous end plus its D
  logic signed [TIME_W+3:0] drain_room;

  assign drain_room = 5 * $signed(
      (TIME_W + 4)'($signed(gap))
  ) + $signed(
      (TIME_W + 4)'(delay[rate_s3])
  ) - $signed(
      (TIME_W + 4)'(delay[last_rate])
  );

  always_ff @(posedge clk) begin
    if (rst_n && out_valid && have_last) assert (drain_room >= 0);
  end

  always_ff @(posedge clk) begin
    if (rst_n && out_valid) assert (out_arrival - out_win_start == TIME_W'(guard_s3));
  end

endmodule
