// ONU top level

module gep_onu
  import gep_pkg::*;
#(
  parameter int unsigned LLIDS = 64
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        pclk,
  input  logic        presetn,

  // XGMII
  output logic [31:0] xgmii_txd,
  output logic [3:0]  xgmii_txc,
  input  logic [31:0] xgmii_rxd,
  input  logic [3:0]  xgmii_rxc,

  // AXI4-Stream ingress, priority in TUSER
  input  logic [31:0] s_axis_tdata,
  input  logic [3:0]  s_axis_tkeep,
  input  logic        s_axis_tlast,
  input  logic [2:0]  s_axis_tuser,
  input  logic        s_axis_tvalid,
  output logic        s_axis_tready,

  // AXI4-Stream egress, error and LLID in TUSER
  output logic [31:0] m_axis_tdata,
  output logic [3:0]  m_axis_tkeep,
  output logic        m_axis_tlast,
  output logic [15:0] m_axis_tuser,
  output logic        m_axis_tvalid,
  input  logic        m_axis_tready,

  // Optics
  output logic        laser_en,

  // APB4
  input  logic [15:0] paddr,
  input  logic        psel,
  input  logic        penable,
  input  logic        pwrite,
  input  logic [31:0] pwdata,
  input  logic [3:0]  pstrb,
  input  logic [2:0]  pprot,
  output logic [31:0] prdata,
  output logic        pready,
  output logic        pslverr,

  // MDIO
  output logic        mdc,
  input  logic        mdio_i,
  output logic        mdio_o,
  output logic        mdio_oe,

  output logic        irq
);

  localparam gep_cfg_t CFG = gep_cfg_make(GEP_ONU, LLIDS);

  // Core reset and readiness

  logic core_rst_n;
  logic core_ready;
  logic [7:0] unit_init_done;

  gep_rst_sync u_core_rst_sync (
    .clk      (clk),
    .rst_in_n (rst_n),
    .rst_out_n(core_rst_n)
  );

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) core_ready <= 1'b0;
    else core_ready <= &unit_init_done;
  end

  // Configuration bus, counters and interrupts

  gep_cfg_req_t                cfg_req;
  gep_cfg_rsp_t [CFG_UNITS-1:0] cfg_rsp;
  gep_cnt_evt_t [CFG_UNITS-1:0] cnt_evt;
  gep_irq_t     [CFG_UNITS-1:0] irq_evt;

  assign cfg_rsp[GEP_U_HOST]   = '0;
  assign cfg_rsp[GEP_U_DSQ]    = '0;
  assign cfg_rsp[GEP_U_DSS]    = '0;
  assign cfg_rsp[GEP_U_DBA]    = '0;
  assign cfg_rsp[GEP_U_USCHED] = '0;
  assign cfg_rsp[GEP_U_USMON]  = '0;
  assign cnt_evt[GEP_U_HOST]   = '0;
  assign cnt_evt[GEP_U_DSQ]    = '0;
  assign cnt_evt[GEP_U_DSS]    = '0;
  assign cnt_evt[GEP_U_DBA]    = '0;
  assign cnt_evt[GEP_U_USCHED] = '0;
  assign cnt_evt[GEP_U_USMON]  = '0;
  assign irq_evt[GEP_U_HOST]   = '0;
  assign irq_evt[GEP_U_DSQ]    = '0;
  assign irq_evt[GEP_U_DSS]    = '0;
  assign irq_evt[GEP_U_DBA]    = '0;
  assign irq_evt[GEP_U_USCHED] = '0;
  assign irq_evt[GEP_U_USMON]  = '0;
  assign irq_evt[GEP_U_RS]     = '0;
  assign irq_evt[GEP_U_USQ]    = '0;
  assign irq_evt[GEP_U_ORPT]   = '0;
  assign irq_evt[GEP_U_CRYPT]  = '0;

  // Local time and grants

  gep_now_t        now;
  gep_time_set_t   time_set;
  gep_onu_grant_t  onu_grant;
  gep_ts_evt_t     ts_evt;
  gep_grant_exec_t grant_exec;
  gep_onu_report_t onu_report;
  logic            onu_dereg;
  gep_llid_t       onu_llid;
  logic            onu_registered;
  logic [9:0]      tx_delay_clocks;

  // Transmit path

  gep_tx_beat_t mac_tx_beat;
  logic         mac_tx_valid;
  logic         mac_tx_ready;
  gep_xgmii_t   mac_rs_tx;
  gep_tx_meta_t mac_rs_tx_meta;
  gep_xgmii_t   rs_tx_word;
  gep_xgmii_t   xgmii_tx;
  gep_tx_beat_t mpcp_tx_beat;
  logic         mpcp_tx_valid;
  logic         mpcp_tx_ready;
  gep_tx_beat_t host_tx_beat;
  logic         host_tx_valid;
  logic         host_tx_ready;

  assign xgmii_txd = xgmii_tx.data;
  assign xgmii_txc = xgmii_tx.ctrl;

  // Receive path

  gep_xgmii_t      xgmii_rx;
  gep_xgmii_t      rs_rx_word;
  gep_rs_rx_meta_t rs_rx_meta;
  gep_xgmii_t      mac_rx_word;
  gep_rs_rx_meta_t mac_rx_meta;
  logic            decrypt_en;
  gep_rx_beat_t    rx_beat;
  logic            rx_mpcp_valid;
  logic            rx_host_valid;
  logic            rx_data_valid;

  assign xgmii_rx.data = xgmii_rxd;
  assign xgmii_rx.ctrl = xgmii_rxc;

  // Reconciliation sublayer

  gep_rs #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t)
  ) u_rs (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .core_ready    (core_ready),
    .init_done     (unit_init_done[0]),
    .cfg_req       (cfg_req),
    .cfg_rsp       (cfg_rsp[GEP_U_RS]),
    .cnt_evt       (cnt_evt[GEP_U_RS]),
    .mac_tx        (mac_rs_tx),
    .mac_tx_meta   (mac_rs_tx_meta),
    .xgmii_tx      (rs_tx_word),
    .xgmii_rx      (xgmii_rx),
    .mac_rx        (rs_rx_word),
    .mac_rx_valid  (),
    .mac_rx_meta   (rs_rx_meta),
    .gmii_rx_clk   (1'b0),
    .gmii_rx_rst_n (1'b0),
    .gmii_rxd      ('0),
    .gmii_rx_dv    (1'b0),
    .gmii_rx_er    (1'b0),
    .rx_sel        ('0),
    .lookup_req    (),
    .lookup_rsp    ('0),
    .onu_llid      (onu_llid),
    .onu_registered(onu_registered),
    .decrypt_en    (decrypt_en)
  );

  // Downstream decryption, between gep_rs and gep_mac

  logic crypt_irq;

  gep_crypt #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t),
    .tx_meta_t(gep_tx_meta_t),
    .rx_meta_t(gep_rs_rx_meta_t)
  ) u_crypt (
    .clk        (clk),
    .rst_n      (core_rst_n),
    .now        (now),
    .init_done  (unit_init_done[7]),
    .cfg_req    (cfg_req),
    .cfg_rsp    (cfg_rsp[GEP_U_CRYPT]),
    .cnt_evt    (cnt_evt[GEP_U_CRYPT]),
    .irq_crypt  (crypt_irq),
    .ann        ('0),
    .ann_cancel ('0),
    .tx_in      (XGMII_IDLE_WORD),
    .tx_in_meta ('0),
    .tx_out     (),
    .tx_out_meta(),
    .any_enabled(),
    .retire     ('0),
    .retire_ack (),
    .rx_in      (rs_rx_word),
    .rx_in_meta (rs_rx_meta),
    .rx_out     (mac_rx_word),
    .rx_out_meta(mac_rx_meta),
    .decrypt_en (decrypt_en),
    .registered (onu_registered)
  );

  // MAC

  gep_mac #(
    .CFG           (CFG),
    .cfg_req_t     (gep_cfg_req_t),
    .cfg_rsp_t     (gep_cfg_rsp_t),
    .tx_beat_t     (gep_tx_beat_t),
    .rx_beat_t     (gep_rx_beat_t),
    .RX_PATH_CLOCKS(CRYPT_RX_DELAY)
  ) u_mac (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .core_ready     (core_ready),
    .init_done      (unit_init_done[1]),
    .cfg_req        (cfg_req),
    .cfg_rsp        (cfg_rsp[GEP_U_MAC]),
    .cnt_evt        (cnt_evt[GEP_U_MAC]),
    .irq_evt        (irq_evt[GEP_U_MAC]),
    .now            (now),
    .tx_delay_clocks(tx_delay_clocks),
    .tx_beat        (mac_tx_beat),
    .tx_valid       (mac_tx_valid),
    .tx_ready       (mac_tx_ready),
    .rs_tx          (mac_rs_tx),
    .rs_tx_meta     (mac_rs_tx_meta),
    .rs_rx          (mac_rx_word),
    .rs_rx_valid    (1'b1),
    .rs_rx_meta     (mac_rx_meta),
    .rx_beat        (rx_beat),
    .rx_mpcp_valid  (rx_mpcp_valid),
    .rx_host_valid  (rx_host_valid),
    .rx_data_valid  (rx_data_valid),
    .burst_evt      ()
  );

  // MPCP engine in ONU mode

  gep_mpcp #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t),
    .tx_beat_t(gep_tx_beat_t),
    .rx_beat_t(gep_rx_beat_t)
  ) u_mpcp (
    .clk              (clk),
    .rst_n            (core_rst_n),
    .core_ready       (core_ready),
    .init_done        (unit_init_done[2]),
    .cfg_req          (cfg_req),
    .cfg_rsp          (cfg_rsp[GEP_U_MPCP]),
    .cnt_evt          (cnt_evt[GEP_U_MPCP]),
    .irq_evt          (irq_evt[GEP_U_MPCP]),
    .now              (now),
    .now_loaded       (),
    .time_set         (time_set),
    .rx_beat          (rx_beat),
    .rx_valid         (rx_mpcp_valid),
    .rx_delay         ('0),
    .tx_beat          (mpcp_tx_beat),
    .tx_valid         (mpcp_tx_valid),
    .tx_ready         (mpcp_tx_ready),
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

  // Grant execution and laser

  gep_ogate #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t)
  ) u_ogate (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .core_ready     (core_ready),
    .init_done      (unit_init_done[3]),
    .cfg_req        (cfg_req),
    .cfg_rsp        (cfg_rsp[GEP_U_OGATE]),
    .cnt_evt        (cnt_evt[GEP_U_OGATE]),
    .irq_evt        (irq_evt[GEP_U_OGATE]),
    .now            (now),
    .time_set       (time_set),
    .ts_evt         (ts_evt),
    .onu_grant      (onu_grant),
    .onu_registered (onu_registered),
    .grant_exec     (grant_exec),
    .drift_dereg    (onu_dereg),
    .tx_delay_clocks(tx_delay_clocks),
    .rs_tx          (rs_tx_word),
    .xgmii_tx       (xgmii_tx),
    .laser_en       (laser_en)
  );

  // Priority queues and REPORT values

  gep_orpt #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t),
    .tx_beat_t(gep_tx_beat_t)
  ) u_orpt (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .core_ready   (core_ready),
    .init_done    (unit_init_done[4]),
    .cfg_req      (cfg_req),
    .cfg_rsp      (cfg_rsp[GEP_U_ORPT]),
    .cnt_evt      (cnt_evt[GEP_U_ORPT]),
    .now          (now),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .grant_exec   (grant_exec),
    .onu_llid     (onu_llid),
    .onu_report   (onu_report),
    .mpcp_beat    (mpcp_tx_beat),
    .mpcp_valid   (mpcp_tx_valid),
    .mpcp_ready   (mpcp_tx_ready),
    .host_beat    (host_tx_beat),
    .host_valid   (host_tx_valid),
    .host_ready   (host_tx_ready),
    .mac_beat     (mac_tx_beat),
    .mac_valid    (mac_tx_valid),
    .mac_ready    (mac_tx_ready)
  );

  // Downstream egress

  gep_usq #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t),
    .rx_beat_t(gep_rx_beat_t)
  ) u_egress (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .core_ready   (core_ready),
    .init_done    (unit_init_done[5]),
    .cfg_req      (cfg_req),
    .cfg_rsp      (cfg_rsp[GEP_U_USQ]),
    .cnt_evt      (cnt_evt[GEP_U_USQ]),
    .rx_beat      (rx_beat),
    .rx_valid     (rx_data_valid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready)
  );

  // Host interface

  gep_host #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t),
    .cnt_evt_t(gep_cnt_evt_t),
    .tx_beat_t(gep_tx_beat_t),
    .rx_beat_t(gep_rx_beat_t)
  ) u_host (
    .clk        (clk),
    .rst_n      (core_rst_n),
    .core_ready (core_ready),
    .init_done  (unit_init_done[6]),
    .pclk       (pclk),
    .presetn    (presetn),
    .paddr      (paddr),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .pprot      (pprot),
    .prdata     (prdata),
    .pready     (pready),
    .pslverr    (pslverr),
    .mdc        (mdc),
    .mdio_i     (mdio_i),
    .mdio_o     (mdio_o),
    .mdio_oe    (mdio_oe),
    .irq        (irq),
    .cfg_req    (cfg_req),
    .cfg_rsp    (cfg_rsp),
    .cnt_evt    (cnt_evt),
    .irq_evt    (irq_evt),
    .irq_crypt  (crypt_irq),
    .rx_beat    (rx_beat),
    .rx_valid   (rx_host_valid),
    .tx_beat    (host_tx_beat),
    .tx_valid   (host_tx_valid),
    .tx_ready   (host_tx_ready)
  );

endmodule
