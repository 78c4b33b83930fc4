// Downstream scheduler definitions

package gep_dss_pkg;

  localparam int unsigned DEFICIT_W = 24;
  localparam int unsigned TOKENS_W = 32;
  localparam int unsigned TOKEN_FRAC = 10;
  localparam int unsigned INV_FRAC = 8;
  localparam int unsigned BUCKET_W = 20;
  localparam int unsigned ELAPSED_W = 24;
  localparam int unsigned CAL_SLOTS = 32;
  localparam int unsigned CAL_AW = 5;

  // Farthest calendar slot, one short of the slot being released
  localparam int unsigned CAL_MAX_OFFSET = CAL_SLOTS - 2;

  typedef struct packed {
    logic [31:0]                 last;
    logic signed [TOKENS_W-1:0]  tokens;
    logic signed [DEFICIT_W-1:0] deficit;
  } svc_t;

  typedef struct packed {
    logic [BUCKET_W-1:0] bucket;
    logic [15:0]         inv_rate;
    logic [15:0]         rate;
    logic [15:0]         quantum;
  } shaping_t;

  localparam shaping_t SHAPING_RESET = '{bucket: '0, inv_rate: '0, rate: '0, quantum: 16'd2000};

  // Take a quantum of 0 as 1, so that the first visit after a leave always has a positive deficit
  function automatic logic signed [DEFICIT_W-1:0] visit_quantum(logic [15:0] quantum);
    return DEFICIT_W'((quantum == '0) ? 16'd1 : quantum);
  endfunction

  typedef struct packed {
    logic owes;
    logic listed;
  } flags_t;

  // List operations at the end of a visit
  typedef enum logic [1:0] {
    LIST_APPEND = 2'd0,
    LIST_CAL    = 2'd1,
    LIST_LEAVE  = 2'd2
  } list_op_e;

endpackage
