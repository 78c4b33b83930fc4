// Burst monitor testbench wrapper

module tb_usmon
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

    // Window ring model, written by the test
    input  logic        win_push,
    input  logic [31:0] win_arrival,
    input  logic [15:0] win_length,
    input  logic [14:0] win_llid,
    input  logic [ 3:0] win_gen,
    input  logic [ 1:0] win_kind,
    input  logic        win_rate,
    output logic [ 7:0] ring_tail,
    output logic [ 7:0] ring_head,

    // Bursts and messages
    input logic        burst_valid,
    input logic [14:0] burst_llid,
    input logic [31:0] burst_arrival,
    input logic [ 2:0] burst_phase,
    input logic        burst_first,
    input logic        reg_valid,
    input logic [14:0] reg_llid,
    input logic [ 3:0] reg_gen,
    input logic        reg_registered,
    input logic        late_valid,
    input logic [ 7:0] late_slot,
    input logic [14:0] late_llid,

    // Receive delay of each rate in clocks
    input logic [13:0] rx_delay_10g,
    input logic [13:0] rx_delay_1g,

    // Results
    output logic        cnt_valid,
    output logic [ 5:0] cnt_id,
    output logic [14:0] cnt_llid,
    output logic        irq_burst_miss,
    output logic        wclose_valid,
    output logic [14:0] wclose_llid,
    output logic [ 3:0] wclose_gen,
    output logic        dereg_valid,
    output logic [14:0] dereg_llid,
    input  logic        dereg_hold
);

  localparam gep_cfg_t CFG = gep_cfg_make(GEP_OLT, LLIDS);

  gep_now_t             now;
  gep_cfg_req_t         cfg_req;
  gep_cfg_rsp_t         cfg_rsp;
  gep_cnt_evt_t         cnt_evt;
  gep_irq_t             irq_evt;
  gep_burst_evt_t       burst_evt;
  gep_reg_msg_t         reg_msg;
  gep_gate_late_t       gate_late;
  gep_wclose_t          wclose;
  gep_llid_msg_t        dereg;
  logic                 ring_rd_en;
  logic           [7:0] ring_rd_slot;
  gep_window_t          ring_rd_data;
  gep_rx_delays_t       rx_delay;

  // Split each delay into whole TQ and remaining clocks
  function automatic gep_rx_delay_t split_delay(logic [13:0] clocks);
    gep_rx_delay_t delay;
    delay.clocks = clocks;
    delay.tq     = RX_DELAY_TQ_W'(clocks / CLOCKS_PER_TQ);
    delay.phase  = PHASE_W'(clocks % CLOCKS_PER_TQ);
    return delay;
  endfunction

  assign rx_delay[RATE_10G] = split_delay(rx_delay_10g);
  assign rx_delay[RATE_1G]  = split_delay(rx_delay_1g);

  tb_usched_clock u_clock (
      .clk       (clk),
      .rst_n     (rst_n),
      .hold      (time_hold),
      .load_valid(time_load),
      .load_tq   (time_load_tq),
      .load_phase('0),
      .set       ('0),
      .now       (now)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_ready <= 1'b0;
    else core_ready <= init_done;
  end

  assign now_tq = now.tq;
  assign now_phase = now.phase;

  // Ring with the timeline's two-cycle read latency
  gep_window_t ring_mem[256];
  gep_window_t ring_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_tail <= '0;
    else if (win_push) ring_tail <= ring_tail + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (win_push) begin
      ring_mem[ring_tail] <= '{
          arrival: win_arrival,
          length: win_length,
          llid: win_llid,
          gen: win_gen,
          kind: gep_win_kind_e'(win_kind),
          rate: gep_rate_e'(win_rate)
      };
    end
    if (ring_rd_en) ring_stage <= ring_mem[ring_rd_slot];
    ring_rd_data <= ring_stage;
  end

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

  assign burst_evt = '{
          valid: burst_valid,
          llid: burst_llid,
          arrival: burst_arrival,
          phase: burst_phase,
          burst_first: burst_first,
          accepted: 1'b1
      };
  assign reg_msg = '{
          valid: reg_valid,
          llid: reg_llid,
          gen: reg_gen,
          registered: reg_registered,
          rate: RATE_10G
      };
  assign gate_late = '{valid: late_valid, slot: late_slot, llid: late_llid};

  assign cnt_valid = cnt_evt.valid;
  assign cnt_id = cnt_evt.id;
  assign cnt_llid = cnt_evt.llid;
  assign irq_burst_miss = irq_evt[IRQ_BURST_MISS];
  assign wclose_valid = wclose.valid;
  assign wclose_llid = wclose.llid;
  assign wclose_gen = wclose.gen;
  assign dereg_valid = dereg.valid;
  assign dereg_llid = dereg.llid;

  gep_usmon #(
      .CFG(CFG)
  ) u_usmon (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_ready  (core_ready),
      .init_done   (init_done),
      .cfg_req     (cfg_req),
      .cfg_rsp     (cfg_rsp),
      .cnt_evt     (cnt_evt),
      .irq_evt     (irq_evt),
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
      .dereg       (dereg),
      .dereg_ready (!dereg_hold)
  );

endmodule
