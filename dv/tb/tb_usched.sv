// Timeline testbench wrapper

module tb_usched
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

    // Grants
    input  logic        grant_valid,
    output logic        grant_ready,
    input  logic [14:0] grant_llid,
    input  logic [ 3:0] grant_gen,
    input  logic [15:0] grant_length,
    input  logic [ 1:0] grant_kind,
    input  logic        grant_rate,
    output logic [31:0] timeline_end,

    // GATE requests
    output logic        gate_valid,
    input  logic        gate_ready,
    output logic [14:0] gate_llid,
    output logic [ 3:0] gate_gen,
    output logic [31:0] gate_start,
    output logic [15:0] gate_length,
    output logic [31:0] gate_deadline,
    output logic [ 1:0] gate_kind,
    output logic [ 7:0] gate_slot,
    output logic        gate_rate,

    // Link timing
    input  logic        ltim_valid,
    input  logic [14:0] ltim_llid,
    input  logic [15:0] ltim_rtt,
    input  logic [15:0] ltim_laser_on,
    input  logic [15:0] ltim_laser_off,
    input  logic        ltim_rate,
    output logic        ltim_ack,

    // Window ring
    input  logic        ring_rd_en,
    input  logic [ 7:0] ring_rd_slot,
    output logic [31:0] ring_rd_arrival,
    output logic [15:0] ring_rd_length,
    output logic [14:0] ring_rd_llid,
    output logic [ 3:0] ring_rd_gen,
    output logic [ 1:0] ring_rd_kind,
    output logic        ring_rd_rate,
    output logic [ 7:0] ring_tail,
    input  logic [ 7:0] ring_head,

    output logic burst_start,
    output logic burst_rate,

    // Receive path
    output logic        rx_sel_valid,
    output logic        rx_sel_rate,
    output logic [13:0] rx_delay_10g_clocks,
    output logic [11:0] rx_delay_10g_tq,
    output logic [ 2:0] rx_delay_10g_phase,
    output logic [13:0] rx_delay_1g_clocks,
    output logic [11:0] rx_delay_1g_tq,
    output logic [ 2:0] rx_delay_1g_phase
);

  localparam gep_cfg_t CFG = gep_cfg_make(GEP_OLT, LLIDS);

  gep_now_t       now;
  logic           now_loaded;
  gep_cfg_req_t   cfg_req;
  gep_cfg_rsp_t   cfg_rsp;
  gep_cnt_evt_t   cnt_evt;
  gep_grant_t     grant;
  gep_gate_req_t  gate_req;
  gep_ltim_t      ltim;
  gep_window_t    ring_rd_data;
  gep_rx_delays_t rx_delay;
  gep_rx_sel_t    rx_sel;
  gep_rate_e      burst_rate_e;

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

  assign grant = '{
          llid: grant_llid,
          gen: grant_gen,
          length: grant_length,
          kind: gep_win_kind_e'(grant_kind),
          rate: gep_rate_e'(grant_rate)
      };
  assign gate_llid = gate_req.llid;
  assign gate_gen = gate_req.gen;
  assign gate_start = gate_req.start;
  assign gate_length = gate_req.length;
  assign gate_deadline = gate_req.deadline;
  assign gate_kind = gate_req.kind;
  assign gate_slot = gate_req.slot;
  assign gate_rate = gate_req.rate;

  assign ltim = '{
          valid: ltim_valid,
          llid: ltim_llid,
          rtt: ltim_rtt,
          laser_on: ltim_laser_on,
          laser_off: ltim_laser_off,
          rate: gep_rate_e'(ltim_rate)
      };

  assign ring_rd_arrival = ring_rd_data.arrival;
  assign ring_rd_length = ring_rd_data.length;
  assign ring_rd_llid = ring_rd_data.llid;
  assign ring_rd_gen = ring_rd_data.gen;
  assign ring_rd_kind = ring_rd_data.kind;
  assign ring_rd_rate = ring_rd_data.rate;

  assign burst_rate = burst_rate_e;
  assign rx_sel_valid = rx_sel.valid;
  assign rx_sel_rate = rx_sel.rate;
  assign rx_delay_10g_clocks = rx_delay[RATE_10G].clocks;
  assign rx_delay_10g_tq = rx_delay[RATE_10G].tq;
  assign rx_delay_10g_phase = rx_delay[RATE_10G].phase;
  assign rx_delay_1g_clocks = rx_delay[RATE_1G].clocks;
  assign rx_delay_1g_tq = rx_delay[RATE_1G].tq;
  assign rx_delay_1g_phase = rx_delay[RATE_1G].phase;

  gep_usched #(
      .CFG(CFG)
  ) u_usched (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_ready    (core_ready),
      .init_done     (init_done),
      .cfg_req       (cfg_req),
      .cfg_rsp       (cfg_rsp),
      .cnt_evt       (cnt_evt),
      .now           (now),
      .now_loaded    (now_loaded),
      .grant         (grant),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .timeline_end  (timeline_end),
      .gate_req      (gate_req),
      .gate_req_valid(gate_valid),
      .gate_req_ready(gate_ready),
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

endmodule
