// Downstream scheduler

module gep_dss
  import gep_pkg::*;
  import gep_dss_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type tx_beat_t = gep_tx_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,
    output gep_irq_t     irq_evt,

    input gep_now_t now,
    input logic     now_loaded,

    // Queue side
    input  gep_llid_msg_t    nonempty,
    output gep_dsq_rd_req_t  rd_req,
    output logic             rd_req_valid,
    input  logic             rd_req_ready,
    input  tx_beat_t         rd_beat,
    input  logic             rd_valid,
    output logic             rd_ready,
    input  gep_dsq_rd_done_t rd_done,

    // Control frames
    input  tx_beat_t mpcp_beat,
    input  logic     mpcp_valid,
    output logic     mpcp_ready,
    input  tx_beat_t host_beat,
    input  logic     host_valid,
    output logic     host_ready,

    // MAC
    output tx_beat_t mac_beat,
    output logic     mac_valid,
    input  logic     mac_ready,

    output gep_gate_late_t gate_late,
    output gep_llid_msg_t  crypt_ann,
    output gep_llid_msg_t  crypt_cancel
);

  localparam int unsigned LLIDS = CFG.llids;

  // Timestamp of an MPCPDU, in TQ after its sof handshake: gep_mac puts the DA on its output 4
  // clocks after the handshake, and gep_crypt adds its latency
  localparam int unsigned STAMP_TQ = (4 + CRYPT_TX_LATENCY + CLOCKS_PER_TQ - 1) / CLOCKS_PER_TQ;
  localparam int unsigned ENTRIES = LLIDS;
  localparam int unsigned IDX_W = CFG.llid_aw + 1;
  localparam logic [IDX_W-1:0] BCAST_IDX = IDX_W'(LLIDS);

  localparam int unsigned REG_STATUS = 0;
  localparam int unsigned REG_CAL_SHIFT = 1;
  localparam int unsigned REG_SWEEP_INTERVAL = 2;
  localparam logic [3:0] TBL_SHAPING = 4'd0;
  localparam logic [3:0] TBL_SERVICE = 4'd1;
  localparam logic [3:0] TBL_LINKS = 4'd2;

  typedef logic [IDX_W-1:0] idx_t;

  // Map the broadcast queue to the entry after the last LLID
  function automatic idx_t to_idx(gep_llid_t llid);
    return (llid == LLID_BCAST) ? BCAST_IDX : idx_t'(llid);
  endfunction

  function automatic logic llid_ok(gep_llid_t llid);
    return (llid == LLID_BCAST) || (32'(llid) < LLIDS);
  endfunction

  // Transmit selection

  logic      late_evt;
  gep_llid_t late_llid;
  logic      data_ok;
  logic      data_alone;
  logic      data_busy;
  logic      control_start;

  gep_dss_tx #(
      .tx_beat_t(tx_beat_t),
      .STAMP_TQ (STAMP_TQ)
  ) u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_ready   (core_ready),
      .now_tq       (now.tq),
      .now_phase    (now.phase),
      .now_loaded   (now_loaded),
      .mpcp_beat    (mpcp_beat),
      .mpcp_valid   (mpcp_valid),
      .mpcp_ready   (mpcp_ready),
      .host_beat    (host_beat),
      .host_valid   (host_valid),
      .host_ready   (host_ready),
      .data_beat    (rd_beat),
      .data_valid   (rd_valid),
      .data_ready   (rd_ready),
      .mac_beat     (mac_beat),
      .mac_valid    (mac_valid),
      .mac_ready    (mac_ready),
      .gate_late    (gate_late),
      .late_evt     (late_evt),
      .late_llid    (late_llid),
      .data_ok      (data_ok),
      .data_alone   (data_alone),
      .data_busy    (data_busy),
      .control_start(control_start)
  );

  // Announcements to gep_crypt

  logic req_open;

  gep_dss_ann u_ann (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (rd_req_valid),
      .req_ready    (rd_req_ready),
      .req_llid     (rd_req.llid),
      .req_open     (req_open),
      .rd_done      (rd_done),
      .rd_valid     (rd_valid),
      .data_alone   (data_alone),
      .data_busy    (data_busy),
      .control_start(control_start),
      .data_ok      (data_ok),
      .crypt_ann    (crypt_ann),
      .crypt_cancel (crypt_cancel)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt <= '0;
      irq_evt <= '0;
    end else begin
      cnt_evt                <= '0;
      irq_evt                <= '0;
      cnt_evt.valid          <= late_evt;
      cnt_evt.id             <= CNT_DSS_GATE_LATE;
      cnt_evt.llid           <= late_llid;
      irq_evt[IRQ_GATE_LATE] <= late_evt;
    end
  end

  // Registers

  logic     [                 3:0] cal_shift;
  logic     [                 3:0] cfg_q_table;
  logic     [                31:0] sweep_interval;

  // Service pipeline

  logic                            svc_init_done;
  logic                            start_req;
  idx_t                            start_idx;
  logic                            start_owner;
  logic                            start_grant;
  logic                            res_valid;
  logic                            res_owner;
  idx_t                            res_idx;
  svc_t                            res_state;
  shaping_t                        res_shaping;
  logic                            end_req;
  idx_t                            end_idx;
  svc_t                            end_state;
  logic                            end_grant;
  logic                            sweep_req;
  idx_t                            sweep_idx;
  logic                            sweep_grant;
  logic                            svc_cfg_req;
  logic                            svc_cfg_grant;
  logic                            svc_cfg_valid;
  logic     [               127:0] svc_cfg_data;
  logic                            shaping_wr;
  idx_t                            cfg_idx;
  logic     [$bits(shaping_t)-1:0] cfg_wdata;

  gep_dss_svc #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_svc (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_tq        (now.tq),
      .now_loaded    (now_loaded),
      .init_done     (svc_init_done),
      .start_req     (start_req),
      .start_idx     (start_idx),
      .start_owner   (start_owner),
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
      .cfg_rd_req    (svc_cfg_req),
      .cfg_rd_shaping(cfg_q_table == TBL_SHAPING),
      .cfg_rd_idx    (cfg_idx),
      .cfg_rd_grant  (svc_cfg_grant),
      .cfg_rd_valid  (svc_cfg_valid),
      .cfg_rd_data   (svc_cfg_data),
      .cfg_wr        (shaping_wr),
      .cfg_wr_idx    (cfg_idx),
      .cfg_wr_data   (shaping_t'(cfg_wdata))
  );

  // List step

  logic                  list_init_done;
  logic                  lop_req;
  list_op_e              lop_kind;
  idx_t                  lop_idx;
  logic                  lop_owes;
  logic     [CAL_AW-1:0] lop_offset;
  logic                  lop_grant;
  logic     [ IDX_W-1:0] ne_head;
  logic                  ne_head_hold;
  logic                  ne_direct_hold;
  idx_t                  ne_idx;
  logic                  slot_free;
  logic                  bypass_valid;
  idx_t                  bypass_idx;
  logic                  deq_req;
  logic                  deq_grant;
  logic                  deq_rsp_valid;
  logic                  deq_rsp_found;
  idx_t                  deq_rsp_idx;
  logic                  active_valid;
  logic                  list_cfg_req;
  logic                  list_cfg_grant;
  logic                  list_cfg_valid;
  logic     [     127:0] list_cfg_data;

  gep_dss_list #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .now_tq        (now.tq),
      .now_loaded    (now_loaded),
      .cal_shift     (cal_shift),
      .init_done     (list_init_done),
      .op_req        (lop_req),
      .op_kind       (lop_kind),
      .op_idx        (lop_idx),
      .op_owes       (lop_owes),
      .op_offset     (lop_offset),
      .op_grant      (lop_grant),
      .ne_valid      (nonempty.valid && llid_ok(nonempty.llid)),
      .ne_idx        (ne_idx),
      .ne_head       (ne_head),
      .ne_head_hold  (ne_head_hold),
      .ne_direct_hold(ne_direct_hold),
      .slot_free     (slot_free),
      .bypass_valid  (bypass_valid),
      .bypass_idx    (bypass_idx),
      .deq_req       (deq_req),
      .deq_grant     (deq_grant),
      .deq_rsp_valid (deq_rsp_valid),
      .deq_rsp_found (deq_rsp_found),
      .deq_rsp_idx   (deq_rsp_idx),
      .active_valid  (active_valid),
      .cfg_req       (list_cfg_req),
      .cfg_idx       (cfg_idx),
      .cfg_grant     (list_cfg_grant),
      .cfg_rsp_valid (list_cfg_valid),
      .cfg_rsp_data  (list_cfg_data)
  );

  assign ne_idx = to_idx(nonempty.llid);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done <= 1'b0;
    else if (svc_init_done && list_init_done) init_done <= 1'b1;
  end

  // Visits

  logic in_service;

  gep_dss_visit #(
      .LLIDS(LLIDS),
      .IDX_W(IDX_W)
  ) u_visit (
      .clk           (clk),
      .rst_n         (rst_n),
      .cal_shift     (cal_shift),
      .rd_req        (rd_req),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_done       (rd_done),
      .req_open      (req_open),
      .bypass_valid  (bypass_valid),
      .bypass_idx    (bypass_idx),
      .ne_head       (ne_head),
      .ne_head_hold  (ne_head_hold),
      .ne_direct     (ne_idx),
      .ne_direct_hold(ne_direct_hold),
      .slot_free     (slot_free),
      .lop_req       (lop_req),
      .lop_kind      (lop_kind),
      .lop_idx       (lop_idx),
      .lop_owes      (lop_owes),
      .lop_offset    (lop_offset),
      .lop_grant     (lop_grant),
      .deq_req       (deq_req),
      .deq_grant     (deq_grant),
      .deq_rsp_valid (deq_rsp_valid),
      .deq_rsp_found (deq_rsp_found),
      .deq_rsp_idx   (deq_rsp_idx),
      .active_valid  (active_valid),
      .start_req     (start_req),
      .start_idx     (start_idx),
      .start_owner   (start_owner),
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
      .in_service    (in_service)
  );

  // Refresh sweep

  logic [31:0] sweep_timer;

  // Count up so that a new interval applies at once
  assign sweep_req = init_done && (sweep_timer >= sweep_interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_timer <= '0;
      sweep_idx   <= '0;
    end else if (sweep_grant) begin
      sweep_timer <= '0;
      sweep_idx   <= (sweep_idx == BCAST_IDX) ? '0 : sweep_idx + 1'b1;
    end else if (!sweep_req) begin
      sweep_timer <= sweep_timer + 1'b1;
    end
  end

  // Configuration bus

  typedef enum logic [1:0] {
    CFG_IDLE,
    CFG_EXEC,
    CFG_READ,
    CFG_WAIT
  } cfg_state_e;

  cfg_state_e                  cfg_state;
  logic                        cfg_done;
  logic                        cfg_is_table;
  logic                        cfg_write;
  logic       [          15:0] cfg_index;
  logic                        cfg_index_ok;
  logic                        cfg_table_read;
  logic                        cfg_ack;
  logic                        cfg_err;
  logic       [CFG_DATA_W-1:0] cfg_rdata;

  assign cfg_index_ok = (cfg_index == 16'(LLID_BCAST)) || (32'(cfg_index) < LLIDS);
  assign cfg_idx = to_idx(gep_llid_t'(cfg_index));
  assign cfg_table_read = cfg_is_table && !cfg_write && cfg_index_ok
      && (cfg_q_table == TBL_SHAPING || cfg_q_table == TBL_SERVICE || cfg_q_table == TBL_LINKS);
  assign svc_cfg_req = (cfg_state == CFG_READ) && (cfg_q_table != TBL_LINKS);
  assign list_cfg_req = (cfg_state == CFG_READ) && (cfg_q_table == TBL_LINKS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state      <= CFG_IDLE;
      cfg_done       <= 1'b0;
      cfg_is_table   <= 1'b0;
      cfg_write      <= 1'b0;
      cfg_index      <= '0;
      cfg_q_table    <= '0;
      cfg_wdata      <= '0;
      cfg_ack        <= 1'b0;
      cfg_err        <= 1'b0;
      cfg_rdata      <= '0;
      shaping_wr     <= 1'b0;
      cal_shift      <= 4'd6;
      sweep_interval <= 32'd1000000;
    end else begin
      cfg_ack    <= 1'b0;
      cfg_err    <= 1'b0;
      cfg_rdata  <= '0;
      shaping_wr <= 1'b0;
      if (!cfg_req.valid) cfg_done <= 1'b0;

      case (cfg_state)
        CFG_IDLE: begin
          if (cfg_req.valid && cfg_req.unit == GEP_U_DSS && !cfg_done) begin
            cfg_is_table <= cfg_req.is_table;
            cfg_write    <= cfg_req.write;
            cfg_index    <= cfg_req.index;
            cfg_q_table  <= cfg_req.table_id;
            cfg_wdata    <= cfg_req.wdata[$bits(shaping_t)-1:0];
            cfg_state    <= CFG_EXEC;
          end
        end

        CFG_EXEC: begin
          if (init_done && cfg_table_read) begin
            cfg_state <= CFG_READ;
          end else begin
            cfg_state <= CFG_IDLE;
            cfg_done  <= 1'b1;
            cfg_ack   <= 1'b1;
            if (!init_done) begin
              cfg_err <= 1'b1;
            end else if (cfg_is_table) begin
              if (cfg_q_table == TBL_SHAPING && cfg_index_ok && cfg_write) shaping_wr <= 1'b1;
              else cfg_err <= 1'b1;
            end else begin
              case (32'(cfg_index))
                REG_STATUS: begin
                  cfg_rdata <= CFG_DATA_W'({active_valid, in_service, init_done});
                  if (cfg_write) cfg_err <= 1'b1;
                end
                REG_CAL_SHIFT: begin
                  cfg_rdata <= CFG_DATA_W'(cal_shift);
                  if (cfg_write) cal_shift <= cfg_wdata[3:0];
                end
                REG_SWEEP_INTERVAL: begin
                  cfg_rdata <= CFG_DATA_W'(sweep_interval);
                  if (cfg_write) sweep_interval <= cfg_wdata[31:0];
                end
                default: cfg_err <= 1'b1;
              endcase
            end
          end
        end

        CFG_READ: begin
          if (svc_cfg_grant || list_cfg_grant) cfg_state <= CFG_WAIT;
        end

        CFG_WAIT: begin
          if (svc_cfg_valid || list_cfg_valid) begin
            cfg_state <= CFG_IDLE;
            cfg_done  <= 1'b1;
            cfg_ack   <= 1'b1;
            cfg_rdata <= svc_cfg_valid ? svc_cfg_data : list_cfg_data;
          end
        end

        default: cfg_state <= CFG_IDLE;
      endcase
    end
  end

  always_comb begin
    cfg_rsp       = '0;
    cfg_rsp.ack   = cfg_ack;
    cfg_rsp.err   = cfg_err;
    cfg_rsp.rdata = cfg_rdata;
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check that answers come only to a request and that the walk ends once
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_rsp.err |-> cfg_rsp.ack);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) init_done |=> init_done);

  // Check that every announcement names a queue the scheduler can serve
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) crypt_ann.valid |-> crypt_ann.llid == LLID_BCAST
      || 32'(crypt_ann.llid) < LLIDS);

  // Check that a data frame is selected under the announcement of its own LLID
  gep_llid_t announced_llid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) announced_llid <= '0;
    else if (crypt_ann.valid) announced_llid <= crypt_ann.llid;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) data_alone && data_ok |-> rd_beat.llid == announced_llid);
`endif

endmodule
