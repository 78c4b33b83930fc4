// Grant sizing proof harness

module formal_dba_grant
  import gep_pkg::*;
(
    input logic                             clk,
    input logic                             in_valid,
    input gep_len_t                         in_gtok,
    input gep_len_t                         in_ptok,
    input logic     [TIME_W-1:0]            in_excess,
    input gep_len_t                         in_max_grant,
    input gep_len_t                         in_max_frame,
    input logic     [       2:0]            in_sets,
    input logic     [       3:0][LEN_W-1:0] in_total
);

  localparam int unsigned LATENCY = 5;

  // Reset in the first cycle only
  logic rst_n;
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  logic     out_valid;
  gep_len_t out_data;
  gep_len_t out_gused;
  gep_len_t out_pused;
  gep_len_t out_allow;
  gep_len_t out_report;

  gep_dba_grant u_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_gtok     (in_gtok),
      .in_ptok     (in_ptok),
      .in_excess   (in_excess),
      .in_max_grant(in_max_grant),
      .in_max_frame(in_max_frame),
      .in_sets     (in_sets),
      .in_total    (in_total),
      .out_valid   (out_valid),
      .out_data    (out_data),
      .out_gused   (out_gused),
      .out_pused   (out_pused),
      .out_allow   (out_allow),
      .out_report  (out_report)
  );

  // Compute the limits independently from the inputs
  logic     [TIME_W+1:0] peak;
  logic     [TIME_W+1:0] allowance;
  gep_len_t              largest;
  logic                  any_fit;
  logic                  nonzero;

  always_comb begin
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

  always_ff @(posedge clk) begin
    allow_pipe <= {allow_pipe[LATENCY-2:0], allowance[LEN_W-1:0]};
    report_pipe <= {report_pipe[LATENCY-2:0], largest};
    gtok_pipe <= {gtok_pipe[LATENCY-2:0], in_gtok};
    backlog_pipe <= {
      backlog_pipe[LATENCY-2:0], !any_fit && nonzero && (allowance >= (TIME_W + 2)'(in_max_frame))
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

  // A backlog that fits nowhere gets the allowance itself
  always_ff @(posedge clk) begin
    if (rst_n && out_valid && backlog_pipe[LATENCY-1]) assert (out_data == allow_pipe[LATENCY-1]);
  end

endmodule
