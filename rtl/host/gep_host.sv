// Host interface

module gep_host
  import gep_pkg::*;
  import gep_host_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type cnt_evt_t = gep_cnt_evt_t,
    parameter type tx_beat_t = gep_tx_beat_t,
    parameter type rx_beat_t = gep_rx_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    // APB4
    input  logic        pclk,
    input  logic        presetn,
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // MDIO
    output logic mdc,
    input  logic mdio_i,
    output logic mdio_o,
    output logic mdio_oe,

    output logic irq,

    // Configuration bus, counters and interrupts
    output cfg_req_t                 cfg_req,
    input  cfg_rsp_t [CFG_UNITS-1:0] cfg_rsp,
    input  cnt_evt_t [CFG_UNITS-1:0] cnt_evt,
    input  gep_irq_t [CFG_UNITS-1:0] irq_evt,
    input  logic                     irq_crypt,

    // Host frame queues
    input  rx_beat_t rx_beat,
    input  logic     rx_valid,
    output tx_beat_t tx_beat,
    output logic     tx_valid,
    input  logic     tx_ready
);

  localparam int unsigned QAW = $clog2(CFG.hostq_words);

  // Protection bits carry no meaning here
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  // APB side of the bridge
  logic        bridge_req;
  logic [15:0] bridge_addr;
  logic        bridge_write;
  logic [31:0] bridge_wdata;
  logic [ 3:0] bridge_strb;
  logic        bridge_busy;
  logic        bridge_done;
  logic [31:0] bridge_rdata;
  logic        bridge_err;

  gep_host_apb #(
      .CFG(CFG)
  ) u_apb (
      .pclk      (pclk),
      .presetn   (presetn),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .core_rst_n(rst_n),
      .core_ready(core_ready),
      .busy      (bridge_busy),
      .done      (bridge_done),
      .req       (bridge_req),
      .req_addr  (bridge_addr),
      .req_write (bridge_write),
      .req_wdata (bridge_wdata),
      .req_strb  (bridge_strb),
      .rsp_rdata (bridge_rdata),
      .rsp_err   (bridge_err)
  );

  // Core side of the bridge
  logic        host_start;
  logic        host_write;
  logic [ 9:0] host_index;
  logic [31:0] host_wdata;
  logic [ 3:0] host_strb;
  logic        host_ack;
  logic [31:0] host_rdata;
  logic        host_err;
  logic        unit_start;
  logic [ 3:0] unit_id;
  logic [ 9:0] unit_index;
  logic        unit_write;
  logic [31:0] unit_wdata;
  logic        unit_ack;
  logic [31:0] unit_rdata;
  logic        unit_err;

  gep_host_bridge #(
      .CFG(CFG)
  ) u_bridge (
      .clk       (clk),
      .rst_n     (rst_n),
      .core_ready(core_ready),
      .req       (bridge_req),
      .req_addr  (bridge_addr),
      .req_write (bridge_write),
      .req_wdata (bridge_wdata),
      .req_strb  (bridge_strb),
      .busy      (bridge_busy),
      .done      (bridge_done),
      .rsp_rdata (bridge_rdata),
      .rsp_err   (bridge_err),
      .host_start(host_start),
      .host_write(host_write),
      .host_index(host_index),
      .host_wdata(host_wdata),
      .host_strb (host_strb),
      .host_ack  (host_ack),
      .host_rdata(host_rdata),
      .host_err  (host_err),
      .unit_start(unit_start),
      .unit_id   (unit_id),
      .unit_index(unit_index),
      .unit_write(unit_write),
      .unit_wdata(unit_wdata),
      .unit_ack  (unit_ack),
      .unit_rdata(unit_rdata),
      .unit_err  (unit_err)
  );

  // Configuration bus
  logic                    table_start;
  logic [             3:0] table_unit;
  logic [             3:0] table_id;
  logic [            15:0] table_index;
  logic                    table_write;
  logic [TABLE_DATA_W-1:0] table_wdata;
  logic                    table_ack;
  logic [TABLE_DATA_W-1:0] table_rdata;
  logic                    table_err;

  gep_host_cfgbus #(
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_cfgbus (
      .clk        (clk),
      .rst_n      (rst_n),
      .unit_start (unit_start),
      .unit_id    (unit_id),
      .unit_index (unit_index),
      .unit_write (unit_write),
      .unit_wdata (unit_wdata),
      .unit_ack   (unit_ack),
      .unit_rdata (unit_rdata),
      .unit_err   (unit_err),
      .table_start(table_start),
      .table_unit (table_unit),
      .table_id   (table_id),
      .table_index(table_index),
      .table_write(table_write),
      .table_wdata(table_wdata),
      .table_ack  (table_ack),
      .table_rdata(table_rdata),
      .table_err  (table_err),
      .cfg_req    (cfg_req),
      .cfg_rsp    (cfg_rsp)
  );

  // Counters
  logic                               cnt_start;
  logic                               cnt_ack;
  logic                               cnt_err;
  logic     [         CNT_WORD_W-1:0] cnt_rdata;
  logic     [                   31:0] ovf_head;
  logic     [$clog2(CNT_OVF_DEPTH):0] ovf_level;
  logic                               ovf_pop;
  logic                               cnt_wrap;
  logic                               cnt_lost;
  logic                               evt_lost_read;
  logic     [         CNT_LOST_W-1:0] evt_lost_count;
  logic     [          CFG_UNITS-1:0] evt_lost_units;
  logic                               evt_lost;
  cnt_evt_t                           rxq_drop_evt;

  gep_host_counters #(
      .CFG      (CFG),
      .cnt_evt_t(cnt_evt_t)
  ) u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .cnt_evt   (cnt_evt),
      .host_evt  (rxq_drop_evt),
      .sw_start  (cnt_start),
      .sw_write  (table_write),
      .sw_index  (table_index),
      .sw_wdata  (table_wdata[CNT_WORD_W-1:0]),
      .sw_ack    (cnt_ack),
      .sw_err    (cnt_err),
      .sw_rdata  (cnt_rdata),
      .ovf_pop   (ovf_pop),
      .ovf_head  (ovf_head),
      .ovf_level (ovf_level),
      .wrap      (cnt_wrap),
      .lost      (cnt_lost),
      .lost_read (evt_lost_read),
      .lost_count(evt_lost_count),
      .lost_units(evt_lost_units),
      .evt_lost  (evt_lost)
  );

  // Interrupt events of every unit
  gep_irq_t unit_irq_any;
  gep_irq_t unit_irq;
  logic     crypt_irq;

  always_comb begin
    unit_irq_any = '0;
    for (int unit = 0; unit < CFG_UNITS; unit++) begin
      if (unit != int'(GEP_U_HOST)) unit_irq_any = unit_irq_any | irq_evt[unit];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_irq  <= '0;
      crypt_irq <= 1'b0;
    end else begin
      unit_irq  <= unit_irq_any;
      crypt_irq <= irq_crypt;
    end
  end

  // Receive queue
  logic                               rxq_info_valid;
  gep_llid_t                          rxq_info_llid;
  logic      [       FRAME_LEN_W-1:0] rxq_info_length;
  logic      [                 QAW:0] rxq_level_words;
  logic      [$clog2(HOSTQ_FRAMES):0] rxq_level_frames;
  logic                               rxq_read;
  logic                               rxq_read_ack;
  logic      [                  31:0] rxq_read_data;
  logic                               rxq_discard;
  logic                               rxq_queued;
  logic                               rxq_dropped;

  gep_host_rxq #(
      .CFG      (CFG),
      .rx_beat_t(rx_beat_t),
      .cnt_evt_t(cnt_evt_t)
  ) u_rxq (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_ready  (core_ready),
      .rx_beat     (rx_beat),
      .rx_valid    (rx_valid),
      .info_valid  (rxq_info_valid),
      .info_llid   (rxq_info_llid),
      .info_length (rxq_info_length),
      .level_words (rxq_level_words),
      .level_frames(rxq_level_frames),
      .read        (rxq_read),
      .read_ack    (rxq_read_ack),
      .read_data   (rxq_read_data),
      .discard     (rxq_discard),
      .queued      (rxq_queued),
      .dropped     (rxq_dropped),
      .drop_evt    (rxq_drop_evt)
  );

  // Transmit queue
  logic                        txq_push;
  logic      [           31:0] txq_push_data;
  logic                        txq_send;
  gep_llid_t                   txq_send_llid;
  logic      [FRAME_LEN_W-1:0] txq_send_length;
  logic                        txq_abort;
  logic      [          QAW:0] txq_free_words;
  logic      [          QAW:0] txq_open_words;
  logic                        txq_frames_full;
  logic                        txq_sent;

  gep_host_txq #(
      .CFG      (CFG),
      .tx_beat_t(tx_beat_t)
  ) u_txq (
      .clk        (clk),
      .rst_n      (rst_n),
      .core_ready (core_ready),
      .push       (txq_push),
      .push_data  (txq_push_data),
      .send       (txq_send),
      .send_llid  (txq_send_llid),
      .send_length(txq_send_length),
      .abort      (txq_abort),
      .free_words (txq_free_words),
      .open_words (txq_open_words),
      .frames_full(txq_frames_full),
      .tx_beat    (tx_beat),
      .tx_valid   (tx_valid),
      .tx_ready   (tx_ready),
      .sent       (txq_sent)
  );

  // MDIO master
  logic                    mdio_go;
  logic [             1:0] mdio_op;
  logic [             4:0] mdio_prtad;
  logic [             4:0] mdio_devad;
  logic [            15:0] mdio_wdata;
  logic [MDC_PERIOD_W-1:0] mdio_period;
  logic                    mdio_busy;
  logic [            15:0] mdio_rdata;
  logic                    mdio_done;

  gep_host_mdio u_mdio (
      .clk    (clk),
      .rst_n  (rst_n),
      .go     (mdio_go),
      .op     (mdio_op),
      .prtad  (mdio_prtad),
      .devad  (mdio_devad),
      .wdata  (mdio_wdata),
      .period (mdio_period),
      .busy   (mdio_busy),
      .rdata  (mdio_rdata),
      .done   (mdio_done),
      .mdc    (mdc),
      .mdio_i (mdio_i),
      .mdio_o (mdio_o),
      .mdio_oe(mdio_oe)
  );

  // Registers
  gep_host_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_start      (host_start),
      .host_write      (host_write),
      .host_index      (host_index),
      .host_wdata      (host_wdata),
      .host_strb       (host_strb),
      .host_ack        (host_ack),
      .host_rdata      (host_rdata),
      .host_err        (host_err),
      .table_start     (table_start),
      .table_unit      (table_unit),
      .table_id        (table_id),
      .table_index     (table_index),
      .table_write     (table_write),
      .table_wdata     (table_wdata),
      .table_ack       (table_ack),
      .table_rdata     (table_rdata),
      .table_err       (table_err),
      .cnt_start       (cnt_start),
      .cnt_ack         (cnt_ack),
      .cnt_err         (cnt_err),
      .cnt_rdata       (cnt_rdata),
      .ovf_head        (ovf_head),
      .ovf_level       (ovf_level),
      .ovf_pop         (ovf_pop),
      .cnt_wrap        (cnt_wrap),
      .cnt_lost        (cnt_lost),
      .evt_lost_read   (evt_lost_read),
      .evt_lost_count  (evt_lost_count),
      .evt_lost_units  (evt_lost_units),
      .evt_lost        (evt_lost),
      .unit_irq        (unit_irq),
      .crypt_irq       (crypt_irq),
      .irq             (irq),
      .rxq_info_valid  (rxq_info_valid),
      .rxq_info_llid   (rxq_info_llid),
      .rxq_info_length (rxq_info_length),
      .rxq_level_words (rxq_level_words),
      .rxq_level_frames(rxq_level_frames),
      .rxq_read        (rxq_read),
      .rxq_read_ack    (rxq_read_ack),
      .rxq_read_data   (rxq_read_data),
      .rxq_discard     (rxq_discard),
      .rxq_queued      (rxq_queued),
      .rxq_dropped     (rxq_dropped),
      .txq_push        (txq_push),
      .txq_push_data   (txq_push_data),
      .txq_send        (txq_send),
      .txq_send_llid   (txq_send_llid),
      .txq_send_length (txq_send_length),
      .txq_abort       (txq_abort),
      .txq_free_words  (txq_free_words),
      .txq_open_words  (txq_open_words),
      .txq_frames_full (txq_frames_full),
      .txq_sent        (txq_sent),
      .mdio_go         (mdio_go),
      .mdio_op         (mdio_op),
      .mdio_prtad      (mdio_prtad),
      .mdio_devad      (mdio_devad),
      .mdio_wdata      (mdio_wdata),
      .mdio_period     (mdio_period),
      .mdio_busy       (mdio_busy),
      .mdio_rdata      (mdio_rdata),
      .mdio_done       (mdio_done)
  );

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) core_ready |-> init_done);
  a_no_transmit_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) tx_valid |-> core_ready);
  a_no_bus_request_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_req.valid |-> core_ready);
`endif

endmodule
