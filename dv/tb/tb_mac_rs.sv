// MAC and RS testbench wrapper

module tb_mac_rs
  import gep_pkg::*;
#(
    parameter int VARIANT = 0,
    parameter int LLIDS   = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic rs_init_done,
    output logic mac_init_done,

    // Configuration bus, registers only
    input  logic        cfg_valid,
    input  logic [ 3:0] cfg_unit,
    input  logic        cfg_is_table,
    input  logic [15:0] cfg_index,
    input  logic        cfg_write,
    input  logic [31:0] cfg_wdata,
    output logic        cfg_ack,
    output logic        cfg_err,
    output logic [31:0] cfg_rdata,

    // Counter events of both units
    output logic        rs_cnt_valid,
    output logic [ 5:0] rs_cnt_id,
    output logic [14:0] rs_cnt_llid,
    output logic        mac_cnt_valid,
    output logic [ 5:0] mac_cnt_id,
    output logic [14:0] mac_cnt_llid,
    output logic [15:0] mac_cnt_amount,
    output logic        mac_irq_error,

    // Local time
    input  logic        time_load,
    input  logic [31:0] time_load_tq,
    input  logic [ 2:0] time_load_phase,
    output logic [31:0] now_tq,
    output logic [ 2:0] now_phase,
    input  logic [ 9:0] tx_delay_clocks,

    // Transmit frames
    input  logic [31:0] tx_data,
    input  logic [ 3:0] tx_keep,
    input  logic        tx_sof,
    input  logic        tx_eof,
    input  logic        tx_err,
    input  logic [14:0] tx_llid,
    input  logic        tx_mpcpdu,
    input  logic        tx_valid,
    output logic        tx_ready,

    // XGMII
    output logic [31:0] xgmii_txd,
    output logic [ 3:0] xgmii_txc,
    input  logic [31:0] xgmii_rxd,
    input  logic [ 3:0] xgmii_rxc,

    // GMII receive and receive select
    input  logic        gmii_rx_clk,
    input  logic        gmii_rx_rst_n,
    input  logic [ 7:0] gmii_rxd,
    input  logic        gmii_rx_dv,
    input  logic        gmii_rx_er,
    input  logic        rx_sel_valid,
    input  logic        rx_sel_rate,

    // RS to MAC receive words, for preamble checks
    output logic [31:0] mac_rxd,
    output logic [ 3:0] mac_rxc,
    output logic        mac_rx_valid,
    output logic        meta_rate,
    output logic [14:0] meta_llid,
    output logic        meta_mode,
    output logic        meta_burst_first,
    output logic        meta_rejected,
    output logic        meta_realigned,
    output logic [15:0] meta_pre45,

    // Receive frames
    output logic [31:0] rx_data,
    output logic [ 3:0] rx_keep,
    output logic        rx_sof,
    output logic        rx_eof,
    output logic        rx_err,
    output logic [14:0] rx_llid,
    output logic [31:0] rx_arrival,
    output logic [ 2:0] rx_phase,
    output logic        rx_mpcp_valid,
    output logic        rx_host_valid,
    output logic        rx_data_valid,

    // Burst events
    output logic        burst_valid,
    output logic [14:0] burst_llid,
    output logic [31:0] burst_arrival,
    output logic [ 2:0] burst_phase,
    output logic        burst_first,
    output logic        burst_accepted,

    // Link table and ONU identity
    input  logic [63:0] link_enabled,
    input  logic [14:0] onu_llid,
    input  logic        onu_registered,
    input  logic        decrypt_en,
    output logic        lookup_valid,
    output logic [14:0] lookup_llid
);

  localparam gep_cfg_t CFG = gep_cfg_make(VARIANT == 0 ? GEP_OLT : GEP_ONU, LLIDS);

  // Check nothing until the first reset, because flops start from random values
  initial $assertoff;

  always @(negedge rst_n) $asserton;

  gep_cfg_req_t    cfg_req;
  gep_cfg_rsp_t    cfg_rsp;
  gep_cfg_rsp_t    rs_cfg_rsp;
  gep_cfg_rsp_t    mac_cfg_rsp;
  gep_cnt_evt_t    rs_cnt;
  gep_cnt_evt_t    mac_cnt;
  gep_irq_t        mac_irq;
  gep_now_t        now;
  gep_tx_beat_t    tx_beat;
  gep_xgmii_t      mac_to_rs;
  gep_tx_meta_t    mac_to_rs_meta;
  gep_xgmii_t      xgmii_tx;
  gep_xgmii_t      xgmii_rx;
  gep_xgmii_t      rs_to_mac;
  gep_rs_rx_meta_t meta;
  gep_rx_beat_t    rx_beat;
  gep_burst_evt_t  burst_evt;
  gep_lookup_req_t lookup_req;
  gep_lookup_rsp_t lookup_rsp;

  // Merge the two responders, which answer with zeros when not addressed
  assign cfg_rsp = rs_cfg_rsp | mac_cfg_rsp;

  tb_cfg_port #(
      .DATA_W(32)
  ) u_cfg (
      .cfg_valid   (cfg_valid),
      .cfg_unit    (cfg_unit),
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

  tb_usched_clock u_clock (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (1'b0),
      .load_valid(time_load),
      .load_tq   (time_load_tq),
      .load_phase(time_load_phase),
      .set       ('0),
      .now       (now)
  );

  assign now_tq    = now.tq;
  assign now_phase = now.phase;

  // Answer link-table lookups after exactly LOOKUP_LATENCY clocks
  logic [LOOKUP_LATENCY-1:0] lookup_pipe_valid;
  logic [LOOKUP_LATENCY-1:0] lookup_pipe_enabled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pipe_valid   <= '0;
      lookup_pipe_enabled <= '0;
    end else begin
      lookup_pipe_valid <= {lookup_pipe_valid[LOOKUP_LATENCY-2:0], lookup_req.valid};
      lookup_pipe_enabled <= {
        lookup_pipe_enabled[LOOKUP_LATENCY-2:0],
        lookup_req.valid && link_enabled[lookup_req.llid[5:0]]
      };
    end
  end

  assign lookup_rsp.valid   = lookup_pipe_valid[LOOKUP_LATENCY-1];
  assign lookup_rsp.enabled = lookup_pipe_enabled[LOOKUP_LATENCY-1];
  assign lookup_valid       = lookup_req.valid;
  assign lookup_llid        = lookup_req.llid;

  always_comb begin
    tx_beat           = '0;
    tx_beat.beat.data = tx_data;
    tx_beat.beat.keep = tx_keep;
    tx_beat.beat.sof  = tx_sof;
    tx_beat.beat.eof  = tx_eof;
    tx_beat.beat.err  = tx_err;
    tx_beat.llid      = tx_llid;
    tx_beat.mpcpdu    = tx_mpcpdu;
  end

  assign xgmii_rx.data = xgmii_rxd;
  assign xgmii_rx.ctrl = xgmii_rxc;
  assign xgmii_txd     = xgmii_tx.data;
  assign xgmii_txc     = xgmii_tx.ctrl;

  gep_rs #(
      .CFG(CFG)
  ) u_rs (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_ready    (core_ready),
      .init_done     (rs_init_done),
      .cfg_req       (cfg_req),
      .cfg_rsp       (rs_cfg_rsp),
      .cnt_evt       (rs_cnt),
      .mac_tx        (mac_to_rs),
      .mac_tx_meta   (mac_to_rs_meta),
      .xgmii_tx      (xgmii_tx),
      .xgmii_rx      (xgmii_rx),
      .mac_rx        (rs_to_mac),
      .mac_rx_meta   (meta),
      .lookup_req    (lookup_req),
      .lookup_rsp    (lookup_rsp),
      .onu_llid      (onu_llid),
      .onu_registered(onu_registered),
      .decrypt_en    (decrypt_en)
  );

  gep_mac #(
      .CFG(CFG)
  ) u_mac (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_ready     (core_ready),
      .init_done      (mac_init_done),
      .cfg_req        (cfg_req),
      .cfg_rsp        (mac_cfg_rsp),
      .cnt_evt        (mac_cnt),
      .irq_evt        (mac_irq),
      .now            (now),
      .tx_delay_clocks(tx_delay_clocks),
      .tx_beat        (tx_beat),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .rs_tx          (mac_to_rs),
      .rs_tx_meta     (mac_to_rs_meta),
      .rs_rx          (rs_to_mac),
      .rs_rx_meta     (meta),
      .rx_beat        (rx_beat),
      .rx_mpcp_valid  (rx_mpcp_valid),
      .rx_host_valid  (rx_host_valid),
      .rx_data_valid  (rx_data_valid),
      .burst_evt      (burst_evt)
  );

  assign rs_cnt_valid     = rs_cnt.valid;
  assign rs_cnt_id        = rs_cnt.id;
  assign rs_cnt_llid      = rs_cnt.llid;
  assign mac_cnt_valid    = mac_cnt.valid;
  assign mac_cnt_id       = mac_cnt.id;
  assign mac_cnt_llid     = mac_cnt.llid;
  assign mac_cnt_amount   = mac_cnt.amount;
  assign mac_irq_error    = mac_irq[IRQ_MAC_ERROR];
  assign mac_rxd          = rs_to_mac.data;
  assign mac_rxc          = rs_to_mac.ctrl;
  assign meta_llid        = meta.llid;
  assign meta_mode        = meta.mode;
  assign meta_burst_first = meta.burst_first;
  assign meta_rejected    = meta.rejected;
  assign meta_realigned   = meta.realigned;
  assign meta_pre45       = meta.pre45;

  // Tie off the outputs of the GMII path
  assign mac_rx_valid     = 1'b0;
  assign meta_rate        = 1'b0;
  assign rx_data          = rx_beat.beat.data;
  assign rx_keep          = rx_beat.beat.keep;
  assign rx_sof           = rx_beat.beat.sof;
  assign rx_eof           = rx_beat.beat.eof;
  assign rx_err           = rx_beat.beat.err;
  assign rx_llid          = rx_beat.llid;
  assign rx_arrival       = rx_beat.arrival;
  assign rx_phase         = rx_beat.phase;
  assign burst_valid      = burst_evt.valid;
  assign burst_llid       = burst_evt.llid;
  assign burst_arrival    = burst_evt.arrival;
  assign burst_phase      = burst_evt.phase;
  assign burst_first      = burst_evt.burst_first;
  assign burst_accepted   = burst_evt.accepted;

endmodule
