// OLT top level

module gep_olt
  import gep_pkg::*;
#(
  parameter int unsigned LLIDS = 512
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

  // GMII receive, 1 Gb/s upstream
  input  logic        gmii_rx_clk,
  input  logic        gmii_rx_rst_n,
  input  logic [7:0]  gmii_rxd,
  input  logic        gmii_rx_dv,
  input  logic        gmii_rx_er,

  // AXI4-Stream ingress, LLID in TUSER
  input  logic [31:0] s_axis_tdata,
  input  logic [3:0]  s_axis_tkeep,
  input  logic        s_axis_tlast,
  input  logic [14:0] s_axis_tuser,
  input  logic        s_axis_tvalid,
  output logic        s_axis_tready,

  // AXI4-Stream egress, error and LLID in TUSER
  output logic [31:0] m_axis_tdata,
  output logic [3:0]  m_axis_tkeep,
  output logic        m_axis_tlast,
  output logic [15:0] m_axis_tuser,
  output logic        m_axis_tvalid,
  input  logic        m_axis_tready,

  // Flow control towards the host
  output logic        xoff_valid,
  output logic [14:0] xoff_llid,
  output logic        xoff_state,

  // Burst-mode receiver
  output logic        burst_start,
  output logic        burst_rate,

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

  localparam gep_cfg_t CFG = gep_cfg_make(GEP_OLT, LLIDS);

  // Core reset and readiness

  logic core_rst_n;
  logic core_ready;
  logic [10:0] unit_init_done;

  gep_rst_sync u_core_rst_sync (
    .clk      (clk),
    .rst_in_n (rst_n),
    .rst_out_n(core_rst_n)
  );

  // Register so that every port sees the same ready edge
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) core_ready <= 1'b0;
    else core_ready <= &unit_init_done;
  end

  // Configuration bus, counters and interrupts

  gep_cfg_req_t                cfg_req;
  gep_cfg_rsp_t [CFG_UNITS-1:0] cfg_rsp;
  gep_cnt_evt_t [CFG_UNITS-1:0] cnt_evt;
  gep_irq_t     [CFG_UNITS-1:0] irq_evt;

  assign cfg_rsp[GEP_U_HOST]  = '0;
  assign cfg_rsp[GEP_U_OGATE] = '0;
  assign cfg_rsp[GEP_U_ORPT]  = '0;
  assign cnt_evt[GEP_U_HOST]  = '0;
  assign cnt_evt[GEP_U_OGATE] = '0;
  assign cnt_evt[GEP_U_ORPT]  = '0;
  assign irq_evt[GEP_U_HOST]  = '0;
  assign irq_evt[GEP_U_OGATE] = '0;
  assign irq_evt[GEP_U_ORPT]  = '0;

  // Local time

  gep_now_t now;
  logic     now_loaded;

  // Transmit path

  gep_tx_beat_t mac_tx_beat;
  logic         mac_tx_valid;
  logic         mac_tx_ready;
  gep_xgmii_t   mac_tx_word;
  gep_tx_meta_t mac_tx_meta;
  gep_xgmii_t   rs_tx_word;
  gep_tx_meta_t rs_tx_meta;
  gep_xgmii_t   xgmii_tx;

  assign xgmii_txd = xgmii_tx.data;
  assign xgmii_txc = xgmii_tx.ctrl;

  // Receive path

  gep_xgmii_t      xgmii_rx;
  gep_xgmii_t      rs_rx_word;
  logic            rs_rx_valid;
  gep_rs_rx_meta_t rs_rx_meta;
  gep_rx_beat_t    rx_beat;
  logic            rx_mpcp_valid;
  logic            rx_host_valid;
  logic            rx_data_valid;
  gep_burst_evt_t  burst_evt;

  assign xgmii_rx.data = xgmii_rxd;
  assign xgmii_rx.ctrl = xgmii_rxc;


  // RS filter lookup

  gep_lookup_req_t lookup_req;
  gep_lookup_rsp_t lookup_rsp;

  // Downstream queues and scheduling

  gep_llid_msg_t    dsq_nonempty;
  gep_dsq_rd_req_t  dsq_rd_req;
  logic             dsq_rd_req_valid;
  logic             dsq_rd_req_ready;
  gep_tx_beat_t     dsq_rd_beat;
  logic             dsq_rd_valid;
  logic             dsq_rd_ready;
  gep_dsq_rd_done_t dsq_rd_done;
  gep_xoff_evt_t    xoff_evt;
  gep_qctl_t        qctl;
  gep_llid_msg_t    dsq_flushed;

  gep_tx_beat_t mpcp_tx_beat;
  logic         mpcp_tx_valid;
  logic         mpcp_tx_ready;
  gep_tx_beat_t host_tx_beat;
  logic         host_tx_valid;
  logic         host_tx_ready;

  assign xoff_valid = xoff_evt.valid;
  assign xoff_llid  = xoff_evt.llid;
  assign xoff_state = xoff_evt.xoff;

  // Upstream control

  gep_report_t     report;
  gep_reg_msg_t    reg_msg;
  gep_llid_msg_t   dba_retired;
  gep_grant_t      grant;
  logic            grant_valid;
  logic            grant_ready;
  gep_time_t       timeline_end;
  gep_gate_req_t   gate_req;
  logic            gate_req_valid;
  logic            gate_req_ready;
  gep_ltim_t       ltim;
  logic            ltim_ack;
  logic            crypt_any_enabled;
  gep_llid_msg_t   crypt_retire;
  gep_llid_msg_t   crypt_retire_ack;
  logic            ring_rd_en;
  logic [7:0]      ring_rd_slot;
  gep_window_t     ring_rd_data;
  logic [7:0]      ring_tail;
  gep_rx_delays_t  rx_delay;
  gep_rx_sel_t     rx_sel;
  gep_rate_e       burst_rate_e;
  logic [7:0]      ring_head;
  gep_wclose_t     wclose;
  gep_llid_msg_t   usmon_dereg;
  logic            usmon_dereg_ready;
  gep_gate_late_t  gate_late;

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
    .mac_tx        (rs_tx_word),
    .mac_tx_meta   (rs_tx_meta),
    .xgmii_tx      (xgmii_tx),
    .xgmii_rx      (xgmii_rx),
    .mac_rx        (rs_rx_word),
    .mac_rx_valid  (rs_rx_valid),
    .mac_rx_meta   (rs_rx_meta),
    .gmii_rx_clk   (gmii_rx_clk),
    .gmii_rx_rst_n (gmii_rx_rst_n),
    .gmii_rxd      (gmii_rxd),
    .gmii_rx_dv    (gmii_rx_dv),
    .gmii_rx_er    (gmii_rx_er),
    .rx_sel        (rx_sel),
    .lookup_req    (lookup_req),
    .lookup_rsp    (lookup_rsp),
    .onu_llid      (LLID_BCAST),
    .onu_registered(1'b0),
    .decrypt_en    (1'b0)
  );

  assign irq_evt[GEP_U_RS] = '0;

  // MAC

  gep_mac #(
    .CFG           (CFG),
    .cfg_req_t     (gep_cfg_req_t),
    .cfg_rsp_t     (gep_cfg_rsp_t),
    .tx_beat_t     (gep_tx_beat_t),
    .rx_beat_t     (gep_rx_beat_t),
    .TX_PATH_CLOCKS(CRYPT_TX_LATENCY)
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
    .tx_delay_clocks('0),
    .tx_beat        (mac_tx_beat),
    .tx_valid       (mac_tx_valid),
    .tx_ready       (mac_tx_ready),
    .rs_tx          (mac_tx_word),
    .rs_tx_meta     (mac_tx_meta),
    .rs_rx          (rs_rx_word),
    .rs_rx_valid    (rs_rx_valid),
    .rs_rx_meta     (rs_rx_meta),
    .rx_beat        (rx_beat),
    .rx_mpcp_valid  (rx_mpcp_valid),
    .rx_host_valid  (rx_host_valid),
    .rx_data_valid  (rx_data_valid),
    .burst_evt      (burst_evt)
  );

  // Downstream encryption, between gep_mac and gep_rs

  logic          crypt_irq;
  gep_llid_msg_t crypt_ann;
  gep_llid_msg_t crypt_cancel;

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
    .init_done  (unit_init_done[10]),
    .cfg_req    (cfg_req),
    .cfg_rsp    (cfg_rsp[GEP_U_CRYPT]),
    .cnt_evt    (cnt_evt[GEP_U_CRYPT]),
    .irq_crypt  (crypt_irq),
    .ann        (crypt_ann),
    .ann_cancel (crypt_cancel),
    .tx_in      (mac_tx_word),
    .tx_in_meta (mac_tx_meta),
    .tx_out     (rs_tx_word),
    .tx_out_meta(rs_tx_meta),
    .any_enabled(crypt_any_enabled),
    .retire     (crypt_retire),
    .retire_ack (crypt_retire_ack),
    .rx_in      (XGMII_IDLE_WORD),
    .rx_in_meta ('0),
    .rx_out     (),
    .rx_out_meta(),
    .decrypt_en (),
    .registered (1'b0)
  );

  assign irq_evt[GEP_U_CRYPT] = '0;

  // Downstream shared buffer

  gep_dsq #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t),
    .tx_beat_t(gep_tx_beat_t)
  ) u_dsq (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .core_ready      (core_ready),
    .init_done       (unit_init_done[2]),
    .cfg_req         (cfg_req),
    .cfg_rsp         (cfg_rsp[GEP_U_DSQ]),
    .cnt_evt         (cnt_evt[GEP_U_DSQ]),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tkeep    (s_axis_tkeep),
    .s_axis_tlast    (s_axis_tlast),
    .s_axis_tuser    (s_axis_tuser),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .xoff_evt        (xoff_evt),
    .qctl            (qctl),
    .flushed         (dsq_flushed),
    .nonempty        (dsq_nonempty),
    .rd_req          (dsq_rd_req),
    .rd_req_valid    (dsq_rd_req_valid),
    .rd_req_ready    (dsq_rd_req_ready),
    .rd_beat         (dsq_rd_beat),
    .rd_valid        (dsq_rd_valid),
    .rd_ready        (dsq_rd_ready),
    .rd_done         (dsq_rd_done)
  );

  assign irq_evt[GEP_U_DSQ] = '0;

  // Downstream scheduler

  gep_dss #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t),
    .tx_beat_t(gep_tx_beat_t)
  ) u_dss (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .core_ready      (core_ready),
    .init_done       (unit_init_done[3]),
    .cfg_req         (cfg_req),
    .cfg_rsp         (cfg_rsp[GEP_U_DSS]),
    .cnt_evt         (cnt_evt[GEP_U_DSS]),
    .irq_evt         (irq_evt[GEP_U_DSS]),
    .now             (now),
    .now_loaded      (now_loaded),
    .nonempty        (dsq_nonempty),
    .rd_req          (dsq_rd_req),
    .rd_req_valid    (dsq_rd_req_valid),
    .rd_req_ready    (dsq_rd_req_ready),
    .rd_beat         (dsq_rd_beat),
    .rd_valid        (dsq_rd_valid),
    .rd_ready        (dsq_rd_ready),
    .rd_done         (dsq_rd_done),
    .mpcp_beat       (mpcp_tx_beat),
    .mpcp_valid      (mpcp_tx_valid),
    .mpcp_ready      (mpcp_tx_ready),
    .host_beat       (host_tx_beat),
    .host_valid      (host_tx_valid),
    .host_ready      (host_tx_ready),
    .mac_beat        (mac_tx_beat),
    .mac_valid       (mac_tx_valid),
    .mac_ready       (mac_tx_ready),
    .gate_late       (gate_late),
    .crypt_ann       (crypt_ann),
    .crypt_cancel    (crypt_cancel)
  );

  // MPCP engine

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
    .init_done        (unit_init_done[4]),
    .cfg_req          (cfg_req),
    .cfg_rsp          (cfg_rsp[GEP_U_MPCP]),
    .cnt_evt          (cnt_evt[GEP_U_MPCP]),
    .irq_evt          (irq_evt[GEP_U_MPCP]),
    .now              (now),
    .now_loaded       (now_loaded),
    .time_set         ('0),
    .rx_beat          (rx_beat),
    .rx_valid         (rx_mpcp_valid),
    .rx_delay         (rx_delay),
    .tx_beat          (mpcp_tx_beat),
    .tx_valid         (mpcp_tx_valid),
    .tx_ready         (mpcp_tx_ready),
    .lookup_req       (lookup_req),
    .lookup_rsp       (lookup_rsp),
    .report           (report),
    .reg_msg          (reg_msg),
    .dba_retired      (dba_retired),
    .qctl             (qctl),
    .dsq_flushed      (dsq_flushed),
    .gate_req         (gate_req),
    .gate_req_valid   (gate_req_valid),
    .gate_req_ready   (gate_req_ready),
    .ltim             (ltim),
    .ltim_ack         (ltim_ack),
    .usmon_dereg      (usmon_dereg),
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

  // Allocator

  gep_dba #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t),
    .grant_t  (gep_grant_t)
  ) u_dba (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .core_ready  (core_ready),
    .init_done   (unit_init_done[5]),
    .cfg_req     (cfg_req),
    .cfg_rsp     (cfg_rsp[GEP_U_DBA]),
    .cnt_evt     (cnt_evt[GEP_U_DBA]),
    .now         (now),
    .now_loaded  (now_loaded),
    .report      (report),
    .reg_msg     (reg_msg),
    .retired     (dba_retired),
    .wclose      (wclose),
    .grant       (grant),
    .grant_valid (grant_valid),
    .grant_ready (grant_ready),
    .timeline_end(timeline_end)
  );

  assign irq_evt[GEP_U_DBA] = '0;

  // Upstream timeline

  gep_usched #(
    .CFG       (CFG),
    .cfg_req_t (gep_cfg_req_t),
    .cfg_rsp_t (gep_cfg_rsp_t),
    .grant_t   (gep_grant_t),
    .gate_req_t(gep_gate_req_t)
  ) u_usched (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .core_ready    (core_ready),
    .init_done     (unit_init_done[6]),
    .cfg_req       (cfg_req),
    .cfg_rsp       (cfg_rsp[GEP_U_USCHED]),
    .cnt_evt       (cnt_evt[GEP_U_USCHED]),
    .now           (now),
    .now_loaded    (now_loaded),
    .grant         (grant),
    .grant_valid   (grant_valid),
    .grant_ready   (grant_ready),
    .timeline_end  (timeline_end),
    .gate_req      (gate_req),
    .gate_req_valid(gate_req_valid),
    .gate_req_ready(gate_req_ready),
    .ltim          (ltim),
    .ltim_ack      (ltim_ack),
    .ring_rd_en    (ring_rd_en),
    .ring_rd_slot  (ring_rd_slot),
    .ring_rd_data  (ring_rd_data),
    .ring_tail     (ring_tail),
    .ring_head     (ring_head),
    .rx_delay      (rx_delay),
    .rx_sel        (rx_sel),
    .burst_start   (burst_start),
    .burst_rate    (burst_rate_e)
  );

  assign burst_rate = burst_rate_e;

  assign irq_evt[GEP_U_USCHED] = '0;

  // Burst monitor

  gep_usmon #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t)
  ) u_usmon (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .core_ready  (core_ready),
    .init_done   (unit_init_done[7]),
    .cfg_req     (cfg_req),
    .cfg_rsp     (cfg_rsp[GEP_U_USMON]),
    .cnt_evt     (cnt_evt[GEP_U_USMON]),
    .irq_evt     (irq_evt[GEP_U_USMON]),
    .now         (now),
    .burst_evt   (burst_evt),
    .reg_msg     (reg_msg),
    .gate_late   (gate_late),
    .rx_delay    (rx_delay),
    .ring_rd_en  (ring_rd_en),
    .ring_rd_slot(ring_rd_slot),
    .ring_rd_data(ring_rd_data),
    .ring_tail   (ring_tail),
    .ring_head   (ring_head),
    .wclose      (wclose),
    .dereg       (usmon_dereg),
    .dereg_ready (usmon_dereg_ready)
  );

  // Upstream buffer

  gep_usq #(
    .CFG      (CFG),
    .cfg_req_t(gep_cfg_req_t),
    .cfg_rsp_t(gep_cfg_rsp_t),
    .rx_beat_t(gep_rx_beat_t)
  ) u_usq (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .core_ready   (core_ready),
    .init_done    (unit_init_done[8]),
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

  assign irq_evt[GEP_U_USQ] = '0;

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
    .init_done  (unit_init_done[9]),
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
