// Downstream scheduler testbench wrapper

module tb_dss
  import gep_pkg::*;
#(
    parameter int unsigned LLIDS = 16
) (
    input  logic clk,
    input  logic rst_n,
    output logic core_ready,
    output logic init_done,

    input logic [31:0] now_tq,
    input logic [ 2:0] now_phase,
    input logic        now_loaded,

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
    output logic        irq_gate_late,

    // Queue side
    input  logic        nonempty_valid,
    input  logic [14:0] nonempty_llid,
    output logic [14:0] rd_req_llid,
    output logic        rd_req_valid,
    input  logic        rd_req_ready,
    input  logic [31:0] rd_data,
    input  logic [ 3:0] rd_keep,
    input  logic        rd_sof,
    input  logic        rd_eof,
    input  logic [14:0] rd_llid,
    input  logic        rd_valid,
    output logic        rd_ready,
    input  logic        rd_done_valid,
    input  logic [14:0] rd_done_llid,
    input  logic [15:0] rd_done_bytes,
    input  logic        rd_done_empty,

    // MPCP and host frames
    input  logic [31:0] mpcp_data,
    input  logic [ 3:0] mpcp_keep,
    input  logic        mpcp_sof,
    input  logic        mpcp_eof,
    input  logic [14:0] mpcp_llid,
    input  logic        mpcp_has_deadline,
    input  logic [31:0] mpcp_deadline,
    input  logic [ 7:0] mpcp_slot,
    input  logic        mpcp_valid,
    output logic        mpcp_ready,
    input  logic [31:0] host_data,
    input  logic [ 3:0] host_keep,
    input  logic        host_sof,
    input  logic        host_eof,
    input  logic        host_valid,
    output logic        host_ready,

    // MAC side
    output logic [31:0] mac_data,
    output logic [ 3:0] mac_keep,
    output logic        mac_sof,
    output logic        mac_eof,
    output logic [14:0] mac_llid,
    output logic        mac_mpcpdu,
    output logic        mac_data_frame,
    output logic        mac_valid,
    input  logic        mac_ready,

    output logic        gate_late_valid,
    output logic [ 7:0] gate_late_slot,
    output logic [14:0] gate_late_llid,

    // Announcements to the encryption unit
    output logic        crypt_ann_valid,
    output logic [14:0] crypt_ann_llid,
    output logic        crypt_cancel_valid,
    output logic [14:0] crypt_cancel_llid
);

  localparam gep_cfg_t CFG = gep_cfg_make(GEP_OLT, LLIDS);

  gep_cfg_req_t     cfg_req;
  gep_cfg_rsp_t     cfg_rsp;
  gep_cnt_evt_t     cnt_evt;
  gep_irq_t         irq_evt;
  gep_now_t         now;
  gep_llid_msg_t    nonempty;
  gep_dsq_rd_req_t  rd_req;
  gep_tx_beat_t     rd_beat;
  gep_dsq_rd_done_t rd_done;
  gep_tx_beat_t     mpcp_beat;
  gep_tx_beat_t     host_beat;
  gep_tx_beat_t     mac_beat;
  gep_gate_late_t   gate_late;
  gep_llid_msg_t    crypt_ann;
  gep_llid_msg_t    crypt_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_ready <= 1'b0;
    else core_ready <= init_done;
  end

  assign now.tq    = now_tq;
  assign now.phase = now_phase;

  tb_cfg_port u_cfg (
      .cfg_valid   (cfg_valid),
      .cfg_unit    (GEP_U_DSS),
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

  assign cnt_valid      = cnt_evt.valid;
  assign cnt_id         = cnt_evt.id;
  assign cnt_llid       = cnt_evt.llid;
  assign irq_gate_late  = irq_evt[IRQ_GATE_LATE];

  assign nonempty.valid = nonempty_valid;
  assign nonempty.llid  = nonempty_llid;
  assign rd_req_llid    = rd_req.llid;

  always_comb begin
    rd_beat                = '0;
    rd_beat.beat.data      = rd_data;
    rd_beat.beat.keep      = rd_keep;
    rd_beat.beat.sof       = rd_sof;
    rd_beat.beat.eof       = rd_eof;
    rd_beat.llid           = rd_llid;
    mpcp_beat              = '0;
    mpcp_beat.beat.data    = mpcp_data;
    mpcp_beat.beat.keep    = mpcp_keep;
    mpcp_beat.beat.sof     = mpcp_sof;
    mpcp_beat.beat.eof     = mpcp_eof;
    mpcp_beat.llid         = mpcp_llid;
    mpcp_beat.mpcpdu       = 1'b1;
    mpcp_beat.has_deadline = mpcp_has_deadline;
    mpcp_beat.deadline     = mpcp_deadline;
    mpcp_beat.slot         = mpcp_slot;
    host_beat              = '0;
    host_beat.beat.data    = host_data;
    host_beat.beat.keep    = host_keep;
    host_beat.beat.sof     = host_sof;
    host_beat.beat.eof     = host_eof;
    host_beat.llid         = LLID_BCAST;
  end

  assign rd_done.valid = rd_done_valid;
  assign rd_done.llid  = rd_done_llid;
  assign rd_done.bytes = rd_done_bytes;
  assign rd_done.empty = rd_done_empty;

  assign mac_data   = mac_beat.beat.data;
  assign mac_keep   = mac_beat.beat.keep;
  assign mac_sof    = mac_beat.beat.sof;
  assign mac_eof    = mac_beat.beat.eof;
  assign mac_llid   = mac_beat.llid;
  assign mac_mpcpdu = mac_beat.mpcpdu;
  assign mac_data_frame = mac_beat.data;

  assign gate_late_valid = gate_late.valid;
  assign gate_late_slot  = gate_late.slot;
  assign gate_late_llid  = gate_late.llid;
  assign crypt_ann_valid = crypt_ann.valid;
  assign crypt_ann_llid  = crypt_ann.llid;
  assign crypt_cancel_valid = crypt_cancel.valid;
  assign crypt_cancel_llid  = crypt_cancel.llid;

  gep_dss #(
      .CFG(CFG)
  ) u_dss (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_ready  (core_ready),
      .init_done   (init_done),
      .cfg_req     (cfg_req),
      .cfg_rsp     (cfg_rsp),
      .cnt_evt     (cnt_evt),
      .irq_evt     (irq_evt),
      .now         (now),
      .now_loaded  (now_loaded),
      .nonempty    (nonempty),
      .rd_req      (rd_req),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_beat     (rd_beat),
      .rd_valid    (rd_valid),
      .rd_ready    (rd_ready),
      .rd_done     (rd_done),
      .mpcp_beat   (mpcp_beat),
      .mpcp_valid  (mpcp_valid),
      .mpcp_ready  (mpcp_ready),
      .host_beat   (host_beat),
      .host_valid  (host_valid),
      .host_ready  (host_ready),
      .mac_beat    (mac_beat),
      .mac_valid   (mac_valid),
      .mac_ready   (mac_ready),
      .gate_late   (gate_late),
      .crypt_ann   (crypt_ann),
      .crypt_cancel(crypt_cancel)
  );

endmodule
