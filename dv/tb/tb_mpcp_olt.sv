// gep_mpcp OLT testbench wrapper

module tb_mpcp_olt
  import gep_pkg::*;
#(
    parameter int unsigned LLIDS = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  logic         cfg_valid,
    input  logic         cfg_is_table,
    input  logic [  3:0] cfg_table_id,
    input  logic [ 15:0] cfg_index,
    input  logic         cfg_write,
    input  logic [127:0] cfg_wdata,
    output logic         cfg_ack,
    output logic         cfg_err,
    output logic [127:0] cfg_rdata,

    output logic        cnt_valid,
    output logic [ 5:0] cnt_id,
    output logic [14:0] cnt_llid,
    output logic [11:0] irq,

    output logic [31:0] now_tq,
    output logic [ 2:0] now_phase,

    input logic        rx_valid,
    input logic [31:0] rx_data,
    input logic [ 3:0] rx_keep,
    input logic        rx_sof,
    input logic        rx_eof,
    input logic        rx_err,
    input logic [14:0] rx_llid,
    input logic [31:0] rx_arrival,
    input logic [ 2:0] rx_phase,
    input logic        rx_rate,
    input logic [11:0] rx_delay_10g_tq,
    input logic [ 2:0] rx_delay_10g_phase,
    input logic [11:0] rx_delay_1g_tq,
    input logic [ 2:0] rx_delay_1g_phase,

    output logic        tx_valid,
    input  logic        tx_ready,
    output logic [31:0] tx_data,
    output logic [ 3:0] tx_keep,
    output logic        tx_sof,
    output logic        tx_eof,
    output logic [14:0] tx_llid,
    output logic        tx_mpcpdu,
    output logic        tx_has_deadline,
    output logic [31:0] tx_deadline,
    output logic [ 7:0] tx_slot,

    input  logic        lookup_valid,
    input  logic [14:0] lookup_llid,
    output logic        lookup_rsp_valid,
    output logic        lookup_rsp_enabled,

    output logic        report_valid,
    output logic [14:0] report_llid,
    output logic [ 3:0] report_gen,
    output logic [ 2:0] report_sets,
    output logic [63:0] report_total,

    output logic        reg_msg_valid,
    output logic [14:0] reg_msg_llid,
    output logic [ 3:0] reg_msg_gen,
    output logic        reg_msg_registered,
    output logic        reg_msg_rate,

    input logic        dba_retired_valid,
    input logic [14:0] dba_retired_llid,
    input logic        dsq_flushed_valid,
    input logic [14:0] dsq_flushed_llid,
    input logic        usmon_dereg_valid,
    input logic [14:0] usmon_dereg_llid,
    output logic       usmon_dereg_ready,
    input logic        crypt_any_enabled,

    output logic        qctl_valid,
    output logic [14:0] qctl_llid,
    output logic        qctl_open,

    input  logic        gate_valid,
    output logic        gate_ready,
    input  logic [14:0] gate_llid,
    input  logic [31:0] gate_start,
    input  logic [15:0] gate_length,
    input  logic [31:0] gate_deadline,
    input  logic        gate_discovery,
    input  logic [ 7:0] gate_slot,
    input  logic        gate_rate,

    output logic        ltim_valid,
    output logic [14:0] ltim_llid,
    output logic [15:0] ltim_rtt,
    output logic [15:0] ltim_laser_on,
    output logic [15:0] ltim_laser_off,
    output logic        ltim_rate,
    input  logic        ltim_ack
);

  localparam gep_cfg_t CFG = gep_cfg_make(GEP_OLT, LLIDS);

  gep_cfg_req_t    cfg_req;
  gep_cfg_rsp_t    cfg_rsp;
  gep_cnt_evt_t    cnt_evt;
  gep_now_t        now;
  gep_rx_beat_t    rx_beat;
  gep_rx_delays_t  rx_delay;
  gep_tx_beat_t    tx_beat;
  gep_lookup_req_t lookup_req;
  gep_lookup_rsp_t lookup_rsp;
  gep_report_t     report;
  gep_reg_msg_t    reg_msg;
  gep_qctl_t       qctl;
  gep_gate_req_t   gate_req;
  gep_ltim_t       ltim;
  gep_llid_msg_t   crypt_retire;
  gep_llid_msg_t   crypt_retire_ack;
  gep_llid_msg_t   crypt_retire_q;

  // Answer each retirement two clocks later, as gep_crypt may
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crypt_retire_q   <= '0;
      crypt_retire_ack <= '0;
    end else begin
      crypt_retire_q   <= crypt_retire;
      crypt_retire_ack <= crypt_retire_q;
    end
  end

  tb_cfg_port u_cfg (
      .cfg_valid   (cfg_valid),
      .cfg_unit    (GEP_U_MPCP),
      .cfg_is_table(cfg_is_table),
      .cfg_table_id(cfg_table_id),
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
    rx_beat.beat.data = rx_data;
    rx_beat.beat.keep = rx_keep;
    rx_beat.beat.sof  = rx_sof;
    rx_beat.beat.eof  = rx_eof;
    rx_beat.beat.err  = rx_err;
    rx_beat.llid      = rx_llid;
    rx_beat.arrival   = rx_arrival;
    rx_beat.phase     = rx_phase;
    rx_beat.rate      = gep_rate_e'(rx_rate);

    lookup_req.valid  = lookup_valid;
    lookup_req.llid   = lookup_llid;

    gate_req          = '0;
    gate_req.llid     = gate_llid;
    gate_req.start    = gate_start;
    gate_req.length   = gate_length;
    gate_req.deadline = gate_deadline;
    gate_req.kind     = gate_discovery ? WIN_DISCOVERY : WIN_NORMAL;
    gate_req.slot     = gate_slot;
    gate_req.rate     = gep_rate_e'(gate_rate);
  end

  // Receive delays as gep_usched gives them, whole TQ and the clocks left
  always_comb begin
    rx_delay[RATE_10G].tq     = rx_delay_10g_tq;
    rx_delay[RATE_10G].phase  = rx_delay_10g_phase;
    rx_delay[RATE_10G].clocks = RX_DELAY_W'(rx_delay_10g_tq * CLOCKS_PER_TQ + rx_delay_10g_phase);
    rx_delay[RATE_1G].tq      = rx_delay_1g_tq;
    rx_delay[RATE_1G].phase   = rx_delay_1g_phase;
    rx_delay[RATE_1G].clocks  = RX_DELAY_W'(rx_delay_1g_tq * CLOCKS_PER_TQ + rx_delay_1g_phase);
  end

  assign cnt_valid          = cnt_evt.valid;
  assign cnt_id             = cnt_evt.id;
  assign cnt_llid           = cnt_evt.llid;
  assign now_tq             = now.tq;
  assign now_phase          = now.phase;
  assign tx_data            = tx_beat.beat.data;
  assign tx_keep            = tx_beat.beat.keep;
  assign tx_sof             = tx_beat.beat.sof;
  assign tx_eof             = tx_beat.beat.eof;
  assign tx_llid            = tx_beat.llid;
  assign tx_mpcpdu          = tx_beat.mpcpdu;
  assign tx_has_deadline    = tx_beat.has_deadline;
  assign tx_deadline        = tx_beat.deadline;
  assign tx_slot            = tx_beat.slot;
  assign lookup_rsp_valid   = lookup_rsp.valid;
  assign lookup_rsp_enabled = lookup_rsp.enabled;
  assign report_valid       = report.valid;
  assign report_llid        = report.llid;
  assign report_gen         = report.gen;
  assign report_sets        = report.sets;
  assign report_total       = report.total;
  assign reg_msg_valid      = reg_msg.valid;
  assign reg_msg_llid       = reg_msg.llid;
  assign reg_msg_gen        = reg_msg.gen;
  assign reg_msg_registered = reg_msg.registered;
  assign reg_msg_rate       = reg_msg.rate;
  assign qctl_valid         = qctl.valid;
  assign qctl_llid          = qctl.llid;
  assign qctl_open          = qctl.open;
  assign ltim_valid         = ltim.valid;
  assign ltim_llid          = ltim.llid;
  assign ltim_rtt           = ltim.rtt;
  assign ltim_laser_on      = ltim.laser_on;
  assign ltim_laser_off     = ltim.laser_off;
  assign ltim_rate          = ltim.rate;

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
      .time_set         ('0),
      .rx_beat          (rx_beat),
      .rx_valid         (rx_valid),
      .rx_delay         (rx_delay),
      .tx_beat          (tx_beat),
      .tx_valid         (tx_valid),
      .tx_ready         (tx_ready),
      .lookup_req       (lookup_req),
      .lookup_rsp       (lookup_rsp),
      .report           (report),
      .reg_msg          (reg_msg),
      .dba_retired      ('{valid: dba_retired_valid, llid: dba_retired_llid}),
      .qctl             (qctl),
      .dsq_flushed      ('{valid: dsq_flushed_valid, llid: dsq_flushed_llid}),
      .gate_req         (gate_req),
      .gate_req_valid   (gate_valid),
      .gate_req_ready   (gate_ready),
      .ltim             (ltim),
      .ltim_ack         (ltim_ack),
      .usmon_dereg      ('{valid: usmon_dereg_valid, llid: usmon_dereg_llid}),
      .usmon_dereg_ready(usmon_dereg_ready),
      .crypt_any_enabled(crypt_any_enabled),
      .crypt_retire     (crypt_retire),
      .crypt_retire_ack (crypt_retire_ack),
      .onu_llid         (),
      .onu_registered   (),
      .onu_grant        (),
      .ts_evt           (),
      .grant_exec       ('0),
      .onu_report       ('0),
      .onu_dereg        (1'b0)
  );

endmodule
