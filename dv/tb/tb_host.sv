// Host interface testbench wrapper

module tb_host
  import gep_pkg::*;
#(
    parameter int unsigned VARIANT = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic units_ready,
    output logic core_ready,
    output logic init_done,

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

    output logic mdc,
    input  logic mdio_i,
    output logic mdio_o,
    output logic mdio_oe,
    output logic irq,

    // Configuration bus, one responder driven by the test
    output logic         cfg_valid,
    output logic [  3:0] cfg_unit,
    output logic         cfg_is_table,
    output logic [  3:0] cfg_table_id,
    output logic [ 15:0] cfg_index,
    output logic         cfg_write,
    output logic [127:0] cfg_wdata,
    input  logic         rsp_ack,
    input  logic         rsp_err,
    input  logic [127:0] rsp_rdata,
    input  logic [  3:0] rsp_unit,

    // Counter and interrupt events, unit u in slice u
    input logic [      CFG_UNITS-1:0] evt_valid,
    input logic [    CFG_UNITS*6-1:0] evt_id,
    input logic [   CFG_UNITS*15-1:0] evt_llid,
    input logic [   CFG_UNITS*16-1:0] evt_amount,
    input logic [CFG_UNITS*IRQ_W-1:0] irq_flat,
    input logic                       irq_crypt,

    input logic [31:0] rx_data,
    input logic [ 3:0] rx_keep,
    input logic        rx_sof,
    input logic        rx_eof,
    input logic        rx_err,
    input logic [14:0] rx_llid,
    input logic        rx_valid,

    output logic [31:0] tx_data,
    output logic [ 3:0] tx_keep,
    output logic        tx_sof,
    output logic        tx_eof,
    output logic [14:0] tx_llid,
    output logic        tx_valid,
    input  logic        tx_ready
);

  localparam gep_cfg_t CFG = (VARIANT == 0) ? GEP_CFG_OLT : GEP_CFG_ONU;

  gep_cfg_req_t                 cfg_req;
  gep_cfg_rsp_t [CFG_UNITS-1:0] cfg_rsp;
  gep_cnt_evt_t [CFG_UNITS-1:0] cnt_evt;
  gep_irq_t     [CFG_UNITS-1:0] irq_evt;
  gep_rx_beat_t                 rx_beat;
  gep_tx_beat_t                 tx_beat;

  // Hold assertions off until the resets have been applied once, because a
  // random start state can present a clock edge before any reset
  initial $assertoff;
  always @(negedge presetn) $asserton;

  // Core ready as the top level builds it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_ready <= 1'b0;
    else core_ready <= init_done && units_ready;
  end

  assign cfg_valid    = cfg_req.valid;
  assign cfg_unit     = cfg_req.unit;
  assign cfg_is_table = cfg_req.is_table;
  assign cfg_table_id = cfg_req.table_id;
  assign cfg_index    = cfg_req.index;
  assign cfg_write    = cfg_req.write;
  assign cfg_wdata    = cfg_req.wdata;

  always_comb begin
    for (int unit = 0; unit < CFG_UNITS; unit++) begin
      cfg_rsp[unit] = '0;
      if (rsp_unit == 4'(unit)) begin
        cfg_rsp[unit].ack   = rsp_ack;
        cfg_rsp[unit].err   = rsp_err;
        cfg_rsp[unit].rdata = rsp_rdata;
      end
      cnt_evt[unit].valid  = evt_valid[unit];
      cnt_evt[unit].id     = gep_cnt_e'(evt_id[unit*6+:6]);
      cnt_evt[unit].llid   = evt_llid[unit*15+:15];
      cnt_evt[unit].amount = evt_amount[unit*16+:16];
      irq_evt[unit]        = irq_flat[unit*IRQ_W+:IRQ_W];
    end
  end

  always_comb begin
    rx_beat           = '0;
    rx_beat.beat.data = rx_data;
    rx_beat.beat.keep = rx_keep;
    rx_beat.beat.sof  = rx_sof;
    rx_beat.beat.eof  = rx_eof;
    rx_beat.beat.err  = rx_err;
    rx_beat.llid      = rx_llid;
  end

  assign tx_data = tx_beat.beat.data;
  assign tx_keep = tx_beat.beat.keep;
  assign tx_sof  = tx_beat.beat.sof;
  assign tx_eof  = tx_beat.beat.eof;
  assign tx_llid = tx_beat.llid;

  gep_host #(
      .CFG(CFG)
  ) u_host (
      .clk       (clk),
      .rst_n     (rst_n),
      .core_ready(core_ready),
      .init_done (init_done),
      .pclk      (pclk),
      .presetn   (presetn),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .mdc       (mdc),
      .mdio_i    (mdio_i),
      .mdio_o    (mdio_o),
      .mdio_oe   (mdio_oe),
      .irq       (irq),
      .cfg_req   (cfg_req),
      .cfg_rsp   (cfg_rsp),
      .cnt_evt   (cnt_evt),
      .irq_evt   (irq_evt),
      .irq_crypt (irq_crypt),
      .rx_beat   (rx_beat),
      .rx_valid  (rx_valid),
      .tx_beat   (tx_beat),
      .tx_valid  (tx_valid),
      .tx_ready  (tx_ready)
  );

endmodule
