// Encryption testbench wrapper

module tb_crypt
  import gep_pkg::*;
#(
    parameter int unsigned VARIANT = 0,
    parameter int unsigned LLIDS   = 16
) (
    input  logic clk,
    input  logic rst_n,
    output logic core_ready,
    output logic init_done,

    input logic [31:0] now_tq,
    input logic [ 2:0] now_phase,

    // Configuration bus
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
    output logic [15:0] cnt_amount,
    output logic        irq_crypt,

    // OLT transmit
    input  logic        ann_valid,
    input  logic [14:0] ann_llid,
    input  logic        cancel_valid,
    input  logic [14:0] cancel_llid,
    input  logic [31:0] tx_in_data,
    input  logic [ 3:0] tx_in_ctrl,
    input  logic [14:0] tx_in_llid,
    input  logic        tx_in_is_data,
    input  logic [15:0] tx_in_pre45,
    output logic [31:0] tx_out_data,
    output logic [ 3:0] tx_out_ctrl,
    output logic [14:0] tx_out_llid,
    output logic        tx_out_is_data,
    output logic [15:0] tx_out_pre45,
    output logic        any_enabled,
    input  logic        retire_valid,
    input  logic [14:0] retire_llid,
    output logic        retire_ack_valid,
    output logic [14:0] retire_ack_llid,

    // ONU receive
    input  logic [31:0] rx_in_data,
    input  logic [ 3:0] rx_in_ctrl,
    input  logic [14:0] rx_in_llid,
    input  logic        rx_in_mode,
    input  logic        rx_in_burst_first,
    input  logic        rx_in_rejected,
    input  logic        rx_in_realigned,
    input  logic [15:0] rx_in_pre45,
    output logic [31:0] rx_out_data,
    output logic [ 3:0] rx_out_ctrl,
    output logic [14:0] rx_out_llid,
    output logic        rx_out_mode,
    output logic        rx_out_burst_first,
    output logic        rx_out_rejected,
    output logic        rx_out_realigned,
    output logic [15:0] rx_out_pre45,
    output logic        decrypt_en,
    input  logic        registered
);

  localparam gep_cfg_t CFG = gep_cfg_make(VARIANT == 0 ? GEP_OLT : GEP_ONU, LLIDS);

  gep_cfg_req_t     cfg_req;
  gep_cfg_rsp_t     cfg_rsp;
  gep_cnt_evt_t     cnt_evt;
  gep_now_t         now;
  gep_llid_msg_t    ann;
  gep_llid_msg_t    ann_cancel;
  gep_llid_msg_t    retire;
  gep_llid_msg_t    retire_ack;
  gep_xgmii_t       tx_in;
  gep_xgmii_t       tx_out;
  gep_tx_meta_t     tx_in_meta;
  gep_tx_meta_t     tx_out_meta;
  gep_xgmii_t       rx_in;
  gep_xgmii_t       rx_out;
  gep_rs_rx_meta_t  rx_in_meta;
  gep_rs_rx_meta_t  rx_out_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_ready <= 1'b0;
    else core_ready <= init_done;
  end

  assign now.tq    = now_tq;
  assign now.phase = now_phase;

  tb_cfg_port u_cfg (
      .cfg_valid   (cfg_valid),
      .cfg_unit    (GEP_U_CRYPT),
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

  assign cnt_valid  = cnt_evt.valid;
  assign cnt_id     = cnt_evt.id;
  assign cnt_llid   = cnt_evt.llid;
  assign cnt_amount = cnt_evt.amount;

  // Transmit side
  assign ann.valid          = ann_valid;
  assign ann.llid           = ann_llid;
  assign ann_cancel.valid   = cancel_valid;
  assign ann_cancel.llid    = cancel_llid;
  assign retire.valid       = retire_valid;
  assign retire.llid        = retire_llid;
  assign retire_ack_valid   = retire_ack.valid;
  assign retire_ack_llid    = retire_ack.llid;
  assign tx_in.data         = tx_in_data;
  assign tx_in.ctrl         = tx_in_ctrl;
  assign tx_in_meta.llid    = tx_in_llid;
  assign tx_in_meta.data    = tx_in_is_data;
  assign tx_in_meta.pre45   = tx_in_pre45;
  assign tx_out_data        = tx_out.data;
  assign tx_out_ctrl        = tx_out.ctrl;
  assign tx_out_llid        = tx_out_meta.llid;
  assign tx_out_is_data     = tx_out_meta.data;
  assign tx_out_pre45       = tx_out_meta.pre45;

  // Receive side
  assign rx_in.data             = rx_in_data;
  assign rx_in.ctrl             = rx_in_ctrl;
  assign rx_in_meta.llid        = rx_in_llid;
  assign rx_in_meta.mode        = rx_in_mode;
  assign rx_in_meta.burst_first = rx_in_burst_first;
  assign rx_in_meta.rejected    = rx_in_rejected;
  assign rx_in_meta.realigned   = rx_in_realigned;
  assign rx_in_meta.pre45       = rx_in_pre45;
  assign rx_out_data            = rx_out.data;
  assign rx_out_ctrl            = rx_out.ctrl;
  assign rx_out_llid            = rx_out_meta.llid;
  assign rx_out_mode            = rx_out_meta.mode;
  assign rx_out_burst_first     = rx_out_meta.burst_first;
  assign rx_out_rejected        = rx_out_meta.rejected;
  assign rx_out_realigned       = rx_out_meta.realigned;
  assign rx_out_pre45           = rx_out_meta.pre45;

  gep_crypt #(
      .CFG(CFG)
  ) u_crypt (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .init_done  (init_done),
      .cfg_req    (cfg_req),
      .cfg_rsp    (cfg_rsp),
      .cnt_evt    (cnt_evt),
      .irq_crypt  (irq_crypt),
      .ann        (ann),
      .ann_cancel (ann_cancel),
      .tx_in      (tx_in),
      .tx_in_meta (tx_in_meta),
      .tx_out     (tx_out),
      .tx_out_meta(tx_out_meta),
      .any_enabled(any_enabled),
      .retire     (retire),
      .retire_ack (retire_ack),
      .rx_in      (rx_in),
      .rx_in_meta (rx_in_meta),
      .rx_out     (rx_out),
      .rx_out_meta(rx_out_meta),
      .decrypt_en (decrypt_en),
      .registered (registered)
  );

endmodule
