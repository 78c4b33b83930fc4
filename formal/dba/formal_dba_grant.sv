// Grant sizing proof harness

module formal_dba_grant
  import gep_pkg::*;
(
    input logic                              clk,
    input logic                              in_valid,
    input gep_len_t                          in_gtok,
    input gep_len_t                          in_ptok,
    input logic      [TIME_W-1:0]            in_excess,
    input gep_len_t                          in_max_grant,
    input gep_rate_e                         in_rate,
    input gep_len_t  [ RATES-1:0]            in_max_frame,
    input gep_len_t  [ RATES-1:0]            in_report_len,
    input logic      [       2:0]            in_sets,
    input logic      [       3:0][LEN_W-1:0] in_total
);

  localparam int unsigned LATENCY = 5;

  // Reset in the first cycle only
  logic rst_n;
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  logic     out_valid;
  gep_len_t out_length;
  gep_len_t out_data;
  gep_len_t out_gused;
  gep_len_t out_pused;
  gep_len_t out_allow;
  gep_len_t out_report;
  gep_len_t out_report_len;

  gep_dba_grant u_grant (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_gtok       (in_gtok),
      .in_ptok       (in_ptok),
      .in_excess     (in_excess),
      .in_max_grant  (in_max_grant),
      .in_rate       (in_rate),
      .in_max_frame  (in_max_frame),
      .in_report_len (in_report_len),
      .in_sets       (in_sets),
      .in_total      (in_total),
      .out_valid     (out_valid),
      .out_length    (out_length),
      .out_data      (out_data),
      .out_gused     (out_gused),
      .out_pused     (out_pused),
      .out_allow     (out_allow),
      .out_report    (out_report),
      .out_report_len(out_report_len)
  );

  // Compute the limits independently from the inputs
  logic     [TIME_W+1:0] peak;
  logic     [TIME_W+1:0] allowance;
  gep_len_t              largest;
  logic                  any_fit;
  logic                  nonzero;
  gep_len_t              max_frame;
  gep_len_t              report_len;

  always_comb begin
    max_frame  = in_max_frame[0];
    report_len = in_report_len[0];
    if (in_rate == RATE_1G) begin
      max_frame  = in_max_frame[1];
      report_len = in_report_len[1];
    end
    peak = (TIME_W + 2)'(in_ptok);
    if (TIME_W'(in_ptok) > in_excess) peak = (TIME_W + 2)'(in_excess);
    allowance = (TIME_W + 2)'(in_gtok) + peak;
    if (allowance > (TIME_W + 2)'(in_max_grant)) allowance = (TIME_W + 2)'(in_max_grant);
    largest = '0;
    any_fit = 1'b0;
    nonzero = 1'b0;
    for (int set = 0; set < 4; set++) begin
      if (3'(set) < in_sets) begin
        if (in_total[set] > largest) largest = in_total[set];
        if ((in_total[set] != '0) && ((TIME_W + 2)'(in_total[set]) <= allowance)) any_fit = 1'b1;
        if (in_total[set] != '0) nonzero = 1'b1;
      end
    end
  end

  // Delay the limits to the output
  logic [LATENCY-1:0][LEN_W-1:0] allow_pipe;
  logic [LATENCY-1:0][LEN_W-1:0] report_pipe;
  logic [LATENCY-1:0][LEN_W-1:0] gtok_pipe;
  logic [LATENCY-1:0]            backlog_pipe;
  logic [LATENCY-1:0][LEN_W-1:0] report_len_pipe;

  always_ff @(posedge clk) begin
    allow_pipe <= {allow_pipe[LATENCY-2:0], allowance[LEN_W-1:0]};
    report_pipe <= {report_pipe[LATENCY-2:0], largest};
    gtok_pipe <= {gtok_pipe[LATENCY-2:0], in_gtok};
    report_len_pipe <= {report_len_pipe[LATENCY-2:0], report_len};
    backlog_pipe <= {
      backlog_pipe[LATENCY-2:0], !any_fit && nonzero && (allowance >= (TIME_W + 2)'(max_frame))
    };
  end

  // No grant exceeds the report or the allowance
  always_ff @(posedge clk) begin
    if (rst_n && out_valid) begin
      assert (out_data <= allow_pipe[LATENCY-1]);
      assert (out_data <= report_pipe[LATENCY-1]);
      assert ((LEN_W + 1)'(out_gused) + (LEN_W + 1)'(out_pused) == (LEN_W + 1)'(out_data));
      assert (out_gused <= gtok_pipe[LATENCY-1]);
    end
  end

  // The granted length adds the REPORT allowance of the rate, and stays within both limits plus it
  logic [LEN_W:0] length_full;
  logic [LEN_W:0] allow_plus;
  logic [LEN_W:0] report_plus;

  assign length_full = (LEN_W + 1)'(out_data) + (LEN_W + 1)'(report_len_pipe[LATENCY-1]);
  assign allow_plus = (LEN_W + 1)'(allow_pipe[LATENCY-1]) + (LEN_W + 1)'(report_len_pipe[LATENCY-1]);
  assign report_plus = (LEN_W + 1)'(report_pipe[LATENCY-1]) +
      (LEN_W + 1)'(report_len_pipe[LATENCY-1]);

  always_ff @(posedge clk) begin
    if (rst_n && out_valid) begin
      assert (out_report_len == report_len_pipe[LATENCY-1]);
      assert (out_length == length_full[LEN_W-1:0]);
      assert (length_full <= allow_plus);
      assert (length_full <= report_plus);
    end
  end

  // A backlog that fits nowhere gets the allowance itself
  always_ff @(posedge clk) begin
    if (rst_n && out_valid && backlog_pipe[LATENCY-1]) assert (out_data == allow_pipe[LATENCY-1]);
  end

endmodule
