// Allocator definitions

package gep_dba_pkg;

  import gep_pkg::*;

  localparam int unsigned NEXT_W = 9;
  localparam int unsigned TOK_W = 32;
  localparam int unsigned FRAC_W = 16;

  // Table entries
  typedef struct packed {
    gep_rate_e         rate;
    logic              leaving;
    logic              linked;
    logic [NEXT_W-1:0] next;
    gep_gen_t          gen;
    logic              outstanding;
    gep_time_t         last;
    logic [TOK_W-1:0]  ptok;
    logic [TOK_W-1:0]  gtok;
  } svc_t;

  typedef struct packed {
    gep_gen_t              gen;
    logic [2:0]            sets;
    logic [3:0][LEN_W-1:0] total;
  } rpt_t;

  typedef struct packed {
    gep_len_t max_grant;
    gep_len_t pbucket;
    gep_len_t gbucket;
    gep_len_t prate;
    gep_len_t crate;
  } alw_t;

  localparam int unsigned SVC_W = $bits(svc_t);
  localparam int unsigned RPT_W = $bits(rpt_t);
  localparam int unsigned ALW_W = $bits(alw_t);

  localparam alw_t ALW_RESET = '{
      max_grant: 16'd512,
      pbucket: 16'd2048,
      gbucket: 16'd2048,
      prate: 16'h0c00,
      crate: 16'h0400
  };

  typedef enum logic [3:0] {
    TBL_ALLOWANCE = 4'd0,
    TBL_SERVICE   = 4'd1,
    TBL_REPORT    = 4'd2
  } tbl_e;

endpackage
