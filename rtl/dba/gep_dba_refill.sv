// Allocator token refill and grant sizing

module gep_dba_refill
  import gep_pkg::*;
  import gep_dba_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gep_now_t now,

    // Visit steps
    input logic step_decide,
    input logic step_mul,
    input logic step_add,
    input logic step_size,

    // Entry being visited
    input svc_t                  svc_q,
    input rpt_t                  rpt_q,
    input alw_t                  alw_q,
    input gep_time_t             excess_left,
    input gep_len_t  [RATES-1:0] max_frames,
    input gep_len_t  [RATES-1:0] report_lens,

    output logic     [TOK_W-1:0] gtok_new,
    output logic     [TOK_W-1:0] ptok_new,
    output logic                 size_done,
    output gep_len_t             size_length,
    output gep_len_t             size_data,
    output gep_len_t             size_gused,
    output gep_len_t             size_pused,
    output gep_len_t             size_allow,
    output gep_len_t             size_report,
    output gep_len_t             size_report_len
);

  localparam logic [15:0] ELAPSED_MAX = 16'hffff;

  // Hold the refill state
  logic [      2:0] sets_q;
  logic [TOK_W-1:0] gref;
  logic [TOK_W-1:0] pref;
  logic [  TOK_W:0] gsum;
  logic [  TOK_W:0] psum;
  logic [TOK_W-1:0] gcap;
  logic [TOK_W-1:0] pcap;
  logic             since_borrow;
  logic [LEN_W-1:0] since_q;

  // The elapsed time fits 16 bits when the high halves differ by the borrow of the low halves
  assign since_borrow = now.tq[LEN_W-1:0] < svc_q.last[LEN_W-1:0];
  assign gcap = {alw_q.gbucket, {FRAC_W{1'b0}}};
  assign pcap = {alw_q.pbucket, {FRAC_W{1'b0}}};
  assign gsum = (TOK_W + 1)'(svc_q.gtok) + (TOK_W + 1)'(gref);
  assign psum = (TOK_W + 1)'(svc_q.ptok) + (TOK_W + 1)'(pref);

  gep_dba_grant u_grant (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (step_size),
      .in_gtok       (gtok_new[TOK_W-1:FRAC_W]),
      .in_ptok       (ptok_new[TOK_W-1:FRAC_W]),
      .in_excess     (excess_left),
      .in_max_grant  (alw_q.max_grant),
      .in_rate       (svc_q.rate),
      .in_max_frame  (max_frames),
      .in_report_len (report_lens),
      .in_sets       (sets_q),
      .in_total      (rpt_q.total),
      .out_valid     (size_done),
      .out_length    (size_length),
      .out_data      (size_data),
      .out_gused     (size_gused),
      .out_pused     (size_pused),
      .out_allow     (size_allow),
      .out_report    (size_report),
      .out_report_len(size_report_len)
  );

  // Clamp the elapsed time, then refill tokens in one multiply and one add stage
  always_ff @(posedge clk) begin
    if (step_decide) begin
      since_q <= (now.tq[TIME_W-1:LEN_W] - svc_q.last[TIME_W-1:LEN_W] == LEN_W'(since_borrow)) ?
          now.tq[LEN_W-1:0] - svc_q.last[LEN_W-1:0] : ELAPSED_MAX;
      sets_q <= (rpt_q.gen == svc_q.gen) ? rpt_q.sets : 3'd0;
    end
    if (step_mul) begin
      gref <= alw_q.crate * since_q;
      pref <= alw_q.prate * since_q;
    end
    if (step_add) begin
      gtok_new <= (gsum > (TOK_W + 1)'(gcap)) ? gcap : gsum[TOK_W-1:0];
      ptok_new <= (psum > (TOK_W + 1)'(pcap)) ? pcap : psum[TOK_W-1:0];
    end
  end

  // Mark unused fields
  logic unused_fields;

  assign unused_fields = ^{now.phase, svc_q.leaving, svc_q.linked, svc_q.next, svc_q.outstanding};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check the elapsed time against a plain difference
  gep_time_t since_plain;
  gep_len_t  elapsed_plain;

  assign since_plain = now.tq - svc_q.last;

  always_ff @(posedge clk) begin
    if (since_plain[TIME_W-1] || (since_plain > TIME_W'(ELAPSED_MAX))) elapsed_plain <= ELAPSED_MAX;
    else elapsed_plain <= since_plain[LEN_W-1:0];
  end

  a_elapsed_plain :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    step_decide |=> since_q == elapsed_plain);
`endif

endmodule
