// Allocator testbench wrapper

module tb_dba
  import gep_pkg::*;
#(
    parameter int unsigned LLIDS = 512
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,
    output logic core_ready,

    // Local time
    input  logic        time_hold,
    input  logic        time_load,
    input  logic [31:0] time_load_tq,
    output logic [31:0] now_tq,
    output logic [ 2:0] now_phase,

    // Configuration bus
    input  logic         cfg_valid,
    input  logic [  3:0] cfg_unit,
    input  logic         cfg_is_table,
    input  logic [  3:0] cfg_table_id,
    input  logic [ 15:0] cfg_index,
    input  logic         cfg_write,
    input  logic [127:0] cfg_wdata,
    output logic         cfg_ack,
    output logic         cfg_err,
    output logic [127:0] cfg_rdata,

    // Messages
    input  logic        report_valid,
    input  logic [14:0] report_llid,
    input  logic [ 3:0] report_gen,
    input  logic [ 2:0] report_sets,
    input  logic [63:0] report_totals,
    input  logic        reg_valid,
    input  logic [14:0] reg_llid,
    input  logic [ 3:0] reg_gen,
    input  logic        reg_registered,
    input  logic        reg_rate,
    output logic        retired_valid,
    output logic [14:0] retired_llid,
    input  logic        wclose_valid,
    input  logic [14:0] wclose_llid,
    input  logic [ 3:0] wclose_gen,

    // Grants
    output logic        grant_valid,
    input  logic        grant_ready,
    output logic [14:0] grant_llid,
    output logic [ 3:0] grant_gen,
    output logic [15:0] grant_length,
    output logic [ 1:0] grant_kind,
    output logic        grant_rate,
    input  logic [31:0] timeline_end,

    // Own timeline in place of the test's grant_ready and timeline_end
    input  logic        timeline_on,
    output logic [31:0] timeline_placed
);

  localparam gep_cfg_t CFG = gep_cfg_make(GEP_OLT, LLIDS);

  gep_now_t      now;
  gep_cfg_req_t  cfg_req;
  gep_cfg_rsp_t  cfg_rsp;
  gep_cnt_evt_t  cnt_evt;
  gep_report_t   report;
  gep_reg_msg_t  reg_msg;
  gep_llid_msg_t retired;
  gep_wclose_t   wclose;
  gep_grant_t    grant;
  gep_cfg_rsp_t  dba_rsp;
  gep_cfg_rsp_t  usched_rsp;
  logic          now_loaded;
  logic          usched_ready;
  gep_time_t     usched_end;
  logic          dba_ready;
  gep_time_t     dba_end;

  tb_usched_clock u_clock (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (time_hold),
      .load_valid(time_load),
      .load_tq   (time_load_tq),
      .load_phase('0),
      .set       ('0),
      .now       (now),
      .loaded    (now_loaded)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_ready <= 1'b0;
    else core_ready <= init_done;
  end

  assign now_tq = now.tq;
  assign now_phase = now.phase;

  tb_cfg_port u_cfg (
      .cfg_valid   (cfg_valid),
      .cfg_unit    (cfg_unit),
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

  assign report = '{
          valid: report_valid,
          llid: report_llid,
          gen: report_gen,
          sets: report_sets,
          total: report_totals
      };
  assign reg_msg = '{
          valid: reg_valid,
          llid: reg_llid,
          gen: reg_gen,
          registered: reg_registered,
          rate: gep_rate_e'(reg_rate)
      };
  assign wclose = '{valid: wclose_valid, llid: wclose_llid, gen: wclose_gen};
  assign retired_valid = retired.valid;
  assign retired_llid = retired.llid;
  assign grant_llid = grant.llid;
  assign grant_gen = grant.gen;
  assign grant_length = grant.length;
  assign grant_kind = grant.kind;
  assign grant_rate = grant.rate;

  gep_dba #(
      .CFG(CFG)
  ) u_dba (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_ready  (core_ready),
      .init_done   (init_done),
      .cfg_req     (cfg_req),
      .cfg_rsp     (dba_rsp),
      .cnt_evt     (cnt_evt),
      .now         (now),
      .now_loaded  (now_loaded),
      .report      (report),
      .reg_msg     (reg_msg),
      .retired     (retired),
      .wclose      (wclose),
      .grant       (grant),
      .grant_valid (grant_valid),
      .grant_ready (dba_ready),
      .timeline_end(dba_end)
  );

  // Place grants on a timeline with every link at zero RTT
  gep_gate_req_t  unused_gate_req;
  logic           unused_gate_valid;
  logic           unused_ltim_ack;
  gep_window_t    unused_ring_data;
  logic     [7:0] ring_tail;
  gep_rx_delays_t unused_rx_delay;
  gep_rx_sel_t    unused_rx_sel;
  logic           unused_burst_start;
  gep_rate_e      unused_burst_rate;
  gep_cnt_evt_t   unused_usched_evt;
  logic           unused_usched_init;

  gep_usched #(
      .CFG(CFG)
  ) u_usched (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_ready    (core_ready),
      .init_done     (unused_usched_init),
      .cfg_req       (cfg_req),
      .cfg_rsp       (usched_rsp),
      .cnt_evt       (unused_usched_evt),
      .now           (now),
      .now_loaded    (now_loaded),
      .grant         (grant),
      .grant_valid   (grant_valid && timeline_on),
      .grant_ready   (usched_ready),
      .timeline_end  (usched_end),
      .gate_req      (unused_gate_req),
      .gate_req_valid(unused_gate_valid),
      .gate_req_ready(1'b1),
      .ltim          ('0),
      .ltim_ack      (unused_ltim_ack),
      .ring_rd_en    (1'b0),
      .ring_rd_slot  ('0),
      .ring_rd_data  (unused_ring_data),
      .ring_tail     (ring_tail),
      .ring_head     (ring_tail),
      .rx_delay      (unused_rx_delay),
      .rx_sel        (unused_rx_sel),
      .burst_start   (unused_burst_start),
      .burst_rate    (unused_burst_rate)
  );

  assign dba_ready = timeline_on ? usched_ready : grant_ready;
  assign dba_end = timeline_on ? usched_end : timeline_end;
  assign timeline_placed = usched_end;
  assign cfg_rsp = dba_rsp | usched_rsp;

endmodule
