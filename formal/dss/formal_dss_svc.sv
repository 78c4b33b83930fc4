// Service pipeline proof harness

module formal_dss_svc
  import gep_pkg::*;
  import gep_dss_pkg::*;
(
    input logic clk,

    // Free inputs
    input logic     [31:0] now_tq,
    input logic            now_loaded,
    input logic            start_req,
    input logic            start_idx,
    input logic            end_req,
    input logic            end_idx,
    input svc_t            end_state,
    input logic            sweep_req,
    input logic            sweep_idx,
    input logic            cfg_rd_req,
    input logic            cfg_rd_shaping,
    input logic            cfg_rd_idx,
    input logic            cfg_wr,
    input logic            cfg_wr_idx,
    input shaping_t        cfg_wr_data,
    input logic            watch
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned IDX_W = 1;
  localparam int unsigned STAGES = 6;

  typedef logic [IDX_W-1:0] idx_t;

  // Reset in the first cycle only
  logic rst_n;
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  // Unit under proof

  logic             init_done;
  logic             start_grant;
  logic             res_valid;
  logic             res_owner;
  idx_t             res_idx;
  svc_t             res_state;
  shaping_t         res_shaping;
  logic             end_grant;
  logic             sweep_grant;
  logic             cfg_rd_grant;
  logic             cfg_rd_valid;
  logic     [127:0] cfg_rd_data;

  gep_dss_svc #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_svc (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_tq        (now_tq),
      .now_loaded    (now_loaded),
      .init_done     (init_done),
      .start_req     (start_req),
      .start_idx     (start_idx),
      .start_owner   (1'b0),
      .start_grant   (start_grant),
      .res_valid     (res_valid),
      .res_owner     (res_owner),
      .res_idx       (res_idx),
      .res_state     (res_state),
      .res_shaping   (res_shaping),
      .end_req       (end_req),
      .end_idx       (end_idx),
      .end_state     (end_state),
      .end_grant     (end_grant),
      .sweep_req     (sweep_req),
      .sweep_idx     (sweep_idx),
      .sweep_grant   (sweep_grant),
      .cfg_rd_req    (cfg_rd_req),
      .cfg_rd_shaping(cfg_rd_shaping),
      .cfg_rd_idx    (cfg_rd_idx),
      .cfg_rd_grant  (cfg_rd_grant),
      .cfg_rd_valid  (cfg_rd_valid),
      .cfg_rd_data   (cfg_rd_data),
      .cfg_wr        (cfg_wr),
      .cfg_wr_idx    (cfg_wr_idx),
      .cfg_wr_data   (cfg_wr_data)
  );

  // Track each entry's visit as the scheduler does
  typedef enum logic [1:0] {
    VISIT_IDLE,
    VISIT_STARTED,
    VISIT_HELD
  } visit_e;

  visit_e visit[ENTRIES];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!rst_n) begin
        visit[entry] <= VISIT_IDLE;
      end else begin
        if (start_grant && (start_idx == idx_t'(entry))) visit[entry] <= VISIT_STARTED;
        if (res_valid && (res_idx == idx_t'(entry))) visit[entry] <= VISIT_HELD;
        if (end_grant && (end_idx == idx_t'(entry))) visit[entry] <= VISIT_IDLE;
      end
    end
  end

  // Count software reads in flight
  logic [2:0] cfg_reads;

  always_ff @(posedge clk) begin
    if (!rst_n) cfg_reads <= '0;
    else cfg_reads <= cfg_reads + 3'(cfg_rd_grant) - 3'(cfg_rd_valid);
  end

  // Constrain the requests to the scheduler's and the bridge's rules
  logic watch_q;

  always_ff @(posedge clk) watch_q <= watch;

  always_comb begin
    if (rst_n) assume (watch == watch_q);
    if (start_req) assume (visit[start_idx] == VISIT_IDLE);
    if (end_req) assume (visit[end_idx] == VISIT_HELD);
    if (cfg_rd_req) assume (cfg_reads == '0);
    if (cfg_wr) assume (init_done && (cfg_wr_data.rate == '0));
    if (!init_done) assume (!start_req && !end_req && !sweep_req && !cfg_rd_req);
  end

  // Model the watched entry with every operation taking effect at its grant
  svc_t     model_state;
  shaping_t model_shaping;
  logic     sweep_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_pending <= 1'b0;
    end else begin
      sweep_pending <= sweep_grant && (sweep_idx == watch);

      // Refresh the stamp with the time the pipeline samples
      if (sweep_pending) model_state.last <= now_tq;

      if (end_grant && (end_idx == watch)) begin
        model_state <= end_state;
      end

      if (cfg_wr && (cfg_wr_idx == watch)) model_shaping <= cfg_wr_data;

      if (!init_done && (u_svc.init_index == watch)) begin
        model_state   <= '{last: now_tq, tokens: '0, deficit: '0};
        model_shaping <= SHAPING_RESET;
      end
    end
  end

  // Predict what a read of the watched entry returns
  svc_t     start_state;
  shaping_t start_shaping;
  logic     start_open;
  svc_t     cfg_expect_state;
  shaping_t cfg_expect_shaping;
  logic     cfg_open;
  logic     cfg_open_shaping;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_open <= 1'b0;
      cfg_open   <= 1'b0;
    end else begin
      if (res_valid && (res_idx == watch)) start_open <= 1'b0;
      if (cfg_rd_valid) cfg_open <= 1'b0;

      if (start_grant && (start_idx == watch)) begin
        start_open    <= 1'b1;
        start_state   <= model_state;
        start_shaping <= model_shaping;
      end

      if (cfg_rd_grant && (cfg_rd_idx == watch)) begin
        cfg_open           <= 1'b1;
        cfg_open_shaping   <= cfg_rd_shaping;
        cfg_expect_state   <= model_state;
        cfg_expect_shaping <= model_shaping;
      end
    end
  end

  // Stamp a visit start with the time one clock after its grant
  logic [31:0] start_time;
  logic        start_stamp;

  always_ff @(posedge clk) begin
    start_stamp <= start_grant && (start_idx == watch);
    if (start_stamp) start_time <= now_tq;
  end

  // A visit start sees the last write-back and the last software write
  logic signed [DEFICIT_W-1:0] renewed;

  assign renewed = ((start_state.deficit > 0) ? '0 : start_state.deficit) +
      visit_quantum(start_shaping.quantum);

  always_ff @(posedge clk) begin
    if (rst_n && res_valid && (res_idx == watch)) begin
      assert (start_open);
      assert (res_shaping == start_shaping);
      assert (res_state.deficit == renewed);
      assert (res_state.last == start_time);
    end
  end

  // A software read sees the same
  svc_t     cfg_state;
  shaping_t cfg_shaping;

  assign cfg_state   = svc_t'(cfg_rd_data[$bits(svc_t)-1:0]);
  assign cfg_shaping = shaping_t'(cfg_rd_data[$bits(shaping_t)-1:0]);

  always_ff @(posedge clk) begin
    if (rst_n && cfg_rd_valid && cfg_open) begin
      if (cfg_open_shaping) begin
        assert (cfg_shaping == cfg_expect_shaping);
      end else begin
        assert (cfg_state.last == cfg_expect_state.last);
        assert (cfg_state.deficit == cfg_expect_state.deficit);
      end
    end
  end

  // Covers the depth must reach
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (res_valid && (res_idx == watch) && (start_state.deficit != '0));
      cover (sweep_pending && (visit[watch] == VISIT_HELD));
      cover (cfg_rd_valid && cfg_open && !cfg_open_shaping && (cfg_expect_state.deficit != '0));
    end
  end

endmodule
