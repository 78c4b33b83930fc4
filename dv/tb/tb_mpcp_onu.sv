// gep_mpcp ONU testbench wrapper

module tb_mpcp_onu
  import gep_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  logic        cfg_valid,
    input  logic        cfg_is_table,
    input  logic [15:0] cfg_index,
    input  logic        cfg_write,
    input  logic [31:0] cfg_wdata,
    output logic        cfg_ack,
    output logic        cfg_err,
    output logic [31:0] cfg_rdata,

    output logic        cnt_valid,
    output logic [ 5:0] cnt_id,
    output logic [11:0] irq,

    output logic [31:0] now_tq,
    output logic [ 2:0] now_phase,
    input  logic        time_set_valid,
    input  logic [31:0] time_set_tq,
    input  logic [ 2:0] time_set_phase,

    input logic        rx_valid,
    input logic [31:0] rx_data,
    input logic [ 3:0] rx_keep,
    input logic        rx_sof,
    input logic        rx_eof,
    input logic        rx_err,
    input logic [14:0] rx_llid,
    input logic [31:0] rx_arrival,
    input logic [ 2:0] rx_phase,

    output logic        tx_valid,
    input  logic        tx_ready,
    output logic [31:0] tx_data,
    output logic [ 3:0] tx_keep,
    output logic        tx_sof,
    output logic        tx_eof,
    output logic [14:0] tx_llid,
    output logic        tx_mpcpdu,

    output logic [14:0] onu_llid,
    output logic        onu_registered,
    output logic        grant_valid,
    output logic [31:0] grant_start,
    output logic [15:0] grant_length,
    output logic        grant_discovery,
    output logic        grant_force_report,
    output logic        ts_valid,
    output logic [31:0] ts_timestamp,
    output logic [31:0] ts_arrival,
    output logic [ 2:0] ts_phase,

    input logic         exec_valid,
    input logic [ 15:0] exec_length,
    input logic         exec_discovery,
    input logic         exec_force_report,
    input logic [511:0] report_qlen,
    input logic [  7:0] report_busy,
    input logic         onu_dereg
);

  localparam gep_cfg_t CFG = gep_cfg_make(GEP_ONU, 64);

  gep_cfg_req_t    cfg_req;
  gep_cfg_rsp_t    cfg_rsp;
  gep_cnt_evt_t    cnt_evt;
  gep_now_t        now;
  gep_time_set_t   time_set;
  gep_rx_beat_t    rx_beat;
  gep_tx_beat_t    tx_beat;
  gep_onu_grant_t  onu_grant;
  gep_ts_evt_t     ts_evt;
  gep_grant_exec_t grant_exec;
  gep_onu_report_t onu_report;

  tb_cfg_port #(
      .DATA_W(32)
  ) u_cfg (
      .cfg_valid   (cfg_valid),
      .cfg_unit    (GEP_U_MPCP),
      .cfg_is_table(cfg_is_table),
      .cfg_table_id('0),
      .cfg_index   (cfg_index),
      .cfg_write   (cfg_write),
      .cfg_wdata   (cfg_wdata),
      .cfg_ack     (cfg_ack),
      .cfg_err     (cfg_err),
      .cfg_rdata   (cfg_rdata),
      .cfg_req     (cfg_req),
      .cfg_rsp     (cfg_rsp)
  );

  always_comb begin
    time_set.valid          = time_set_valid;
    time_set.tq             = time_set_tq;
    time_set.phase          = time_set_phase;

    rx_beat.beat.data       = rx_data;
    rx_beat.beat.keep       = rx_keep;
    rx_beat.beat.sof        = rx_sof;
    rx_beat.beat.eof        = rx_eof;
    rx_beat.beat.err        = rx_err;
    rx_beat.llid            = rx_llid;
    rx_beat.arrival         = rx_arrival;
    rx_beat.phase           = rx_phase;

    grant_exec.valid        = exec_valid;
    grant_exec.length       = exec_length;
    grant_exec.kind         = exec_discovery ? WIN_DISCOVERY : WIN_NORMAL;
    grant_exec.force_report = exec_force_report;

    onu_report.qlen         = report_qlen;
    onu_report.busy         = report_busy;
  end

  assign cnt_valid          = cnt_evt.valid;
  assign cnt_id             = cnt_evt.id;
  assign now_tq             = now.tq;
  assign now_phase          = now.phase;
  assign tx_data            = tx_beat.beat.data;
  assign tx_keep            = tx_beat.beat.keep;
  assign tx_sof             = tx_beat.beat.sof;
  assign tx_eof             = tx_beat.beat.eof;
  assign tx_llid            = tx_beat.llid;
  assign tx_mpcpdu          = tx_beat.mpcpdu;
  assign grant_valid        = onu_grant.valid;
  assign grant_start        = onu_grant.start;
  assign grant_length       = onu_grant.length;
  assign grant_discovery    = (onu_grant.kind == WIN_DISCOVERY);
  assign grant_force_report = onu_grant.force_report;
  assign ts_valid           = ts_evt.valid;
  assign ts_timestamp       = ts_evt.timestamp;
  assign ts_arrival         = ts_evt.arrival;
  assign ts_phase           = ts_evt.arrival_phase;

  gep_mpcp #(
      .CFG(CFG)
  ) u_mpcp (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_ready       (core_ready),
      .init_done        (init_done),
      .cfg_req          (cfg_req),
      .cfg_rsp          (cfg_rsp),
      .cnt_evt          (cnt_evt),
      .irq_evt          (irq),
      .now              (now),
      .time_set         (time_set),
      .rx_beat          (rx_beat),
      .rx_valid         (rx_valid),
      .rx_delay         ('0),
      .tx_beat          (tx_beat),
      .tx_valid         (tx_valid),
      .tx_ready         (tx_ready),
      .lookup_req       ('0),
      .lookup_rsp       (),
      .report           (),
      .reg_msg          (),
      .dba_retired      ('0),
      .qctl             (),
      .dsq_flushed      ('0),
      .gate_req         ('0),
      .gate_req_valid   (1'b0),
      .gate_req_ready   (),
      .ltim             (),
      .ltim_ack         (1'b0),
      .usmon_dereg      ('0),
      .usmon_dereg_ready(),
      .crypt_any_enabled(1'b0),
      .crypt_retire     (),
      .crypt_retire_ack ('0),
      .onu_llid         (onu_llid),
      .onu_registered   (onu_registered),
      .onu_grant        (onu_grant),
      .ts_evt           (ts_evt),
      .grant_exec       (grant_exec),
      .onu_report       (onu_report),
      .onu_dereg        (onu_dereg)
  );

endmodule
