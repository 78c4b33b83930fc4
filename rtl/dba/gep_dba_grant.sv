// Grant sizing pipeline

module gep_dba_grant
  import gep_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              in_valid,
    input gep_len_t                          in_gtok,        // whole guaranteed tokens
    input gep_len_t                          in_ptok,        // whole peak tokens
    input logic      [TIME_W-1:0]            in_excess,      // excess left in this cycle
    input gep_len_t                          in_max_grant,
    input gep_rate_e                         in_rate,
    input gep_len_t  [ RATES-1:0]            in_max_frame,
    input gep_len_t  [ RATES-1:0]            in_report_len,
    input logic      [       2:0]            in_sets,        // zero for a stale report
    input logic      [       3:0][LEN_W-1:0] in_total,

    output logic     out_valid,
    output gep_len_t out_length,     // granted TQ, REPORT allowance included
    output gep_len_t out_data,       // granted TQ, REPORT allowance excluded
    output gep_len_t out_gused,      // charged to guaranteed tokens
    output gep_len_t out_pused,      // charged to peak tokens and excess
    output gep_len_t out_allow,
    output gep_len_t out_report,     // largest reported total
    output gep_len_t out_report_len  // REPORT allowance of the rate
);

  localparam int unsigned LATENCY = 5;

  // Track stage valid bits
  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_pipe[LATENCY-1];

  // Form the raw allowance, drop absent sets, pick the constants of the rate
  gep_len_t                      s1_gtok;
  logic     [LEN_W:0]            s1_allow_raw;
  gep_len_t                      s1_max_grant;
  gep_len_t                      s1_max_frame;
  gep_len_t                      s1_report_len;
  logic     [    3:0][LEN_W-1:0] s1_total;
  gep_len_t                      peak_part;

  assign peak_part = (TIME_W'(in_ptok) <= in_excess) ? in_ptok : in_excess[LEN_W-1:0];

  always_ff @(posedge clk) begin
    s1_gtok       <= in_gtok;
    s1_allow_raw  <= (LEN_W + 1)'(in_gtok) + (LEN_W + 1)'(peak_part);
    s1_max_grant  <= in_max_grant;
    s1_max_frame  <= in_max_frame[in_rate];
    s1_report_len <= in_report_len[in_rate];
    for (int set = 0; set < 4; set++) begin
      s1_total[set] <= (3'(set) < in_sets) ? in_total[set] : '0;
    end
  end

  // Cap the allowance, test every set
  gep_len_t                  allow_capped;
  gep_len_t                  s2_gtok;
  gep_len_t                  s2_allow;
  logic     [3:0]            s2_fits;
  logic     [3:0][LEN_W-1:0] s2_total;
  logic                      s2_nonzero;
  gep_len_t                  s2_max_frame;
  gep_len_t                  s2_report_len;

  assign allow_capped = (s1_allow_raw <= (LEN_W + 1)'(s1_max_grant)) ?
                        s1_allow_raw[LEN_W-1:0] : s1_max_grant;

  always_ff @(posedge clk) begin
    s2_gtok       <= s1_gtok;
    s2_allow      <= allow_capped;
    s2_total      <= s1_total;
    s2_nonzero    <= (s1_total != '0);
    s2_max_frame  <= s1_max_frame;
    s2_report_len <= s1_report_len;
    for (int set = 0; set < 4; set++) begin
      s2_fits[set] <= (s1_total[set] != '0) && (s1_total[set] <= allow_capped);
    end
  end

  // Find the largest totals
  gep_len_t fit01;
  gep_len_t fit23;
  gep_len_t rep01;
  gep_len_t rep23;
  gep_len_t s3_fit;
  gep_len_t s3_report;
  logic     s3_any_fit;
  logic     s3_nonzero;
  logic     s3_allow_frame;
  gep_len_t s3_allow;
  gep_len_t s3_gtok;
  gep_len_t s3_report_len;

  function automatic gep_len_t larger(gep_len_t a, gep_len_t b);
    return (a >= b) ? a : b;
  endfunction

  assign fit01 = larger(s2_fits[0] ? s2_total[0] : '0, s2_fits[1] ? s2_total[1] : '0);
  assign fit23 = larger(s2_fits[2] ? s2_total[2] : '0, s2_fits[3] ? s2_total[3] : '0);
  assign rep01 = larger(s2_total[0], s2_total[1]);
  assign rep23 = larger(s2_total[2], s2_total[3]);

  always_ff @(posedge clk) begin
    s3_fit         <= larger(fit01, fit23);
    s3_report      <= larger(rep01, rep23);
    s3_any_fit     <= (s2_fits != '0);
    s3_nonzero     <= s2_nonzero;
    s3_allow_frame <= (s2_allow >= s2_max_frame);
    s3_allow       <= s2_allow;
    s3_gtok        <= s2_gtok;
    s3_report_len  <= s2_report_len;
  end

  // Pick the data part
  gep_len_t data;
  gep_len_t s4_data;
  logic     s4_within_g;
  gep_len_t s4_gtok;
  gep_len_t s4_allow;
  gep_len_t s4_report;
  gep_len_t s4_report_len;

  // A backlog whose smallest set exceeds the allowance gets the allowance
  // itself, once it covers a maximum frame, so the link is never starved.
  always_comb begin
    if (s3_any_fit) data = s3_fit;
    else if (s3_nonzero && s3_allow_frame) data = s3_allow;
    else data = '0;
  end

  always_ff @(posedge clk) begin
    s4_data       <= data;
    s4_within_g   <= (data <= s3_gtok);
    s4_gtok       <= s3_gtok;
    s4_allow      <= s3_allow;
    s4_report     <= s3_report;
    s4_report_len <= s3_report_len;
  end

  // Split the charge, add the REPORT allowance
  always_ff @(posedge clk) begin
    out_length <= s4_data + s4_report_len;
    out_data <= s4_data;
    out_gused <= s4_within_g ? s4_data : s4_gtok;
    out_pused <= s4_within_g ? '0 : s4_data - s4_gtok;
    out_allow <= s4_allow;
    out_report <= s4_report;
    out_report_len <= s4_report_len;
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_within_allowance :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_valid |-> out_data <= out_allow);

  a_within_report :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_valid |-> out_data <= out_report);

  a_charge_adds_up :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    out_valid |-> (LEN_W + 1)'(out_gused) + (LEN_W + 1)'(out_pused) == (LEN_W + 1)'(out_data));
`endif

endmodule
