// MAC framing

module gep_mac
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type tx_beat_t = gep_tx_beat_t,
    parameter type rx_beat_t = gep_rx_beat_t,
    // Fixed latency of a unit placed between gep_mac and gep_rs, per direction
    parameter int unsigned TX_PATH_CLOCKS = 0,
    parameter int unsigned RX_PATH_CLOCKS = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,
    output gep_irq_t     irq_evt,

    input gep_now_t now,
    input logic [9:0] tx_delay_clocks,

    // Transmit frames
    input  tx_beat_t     tx_beat,
    input  logic         tx_valid,
    output logic         tx_ready,
    output gep_xgmii_t   rs_tx,
    output gep_tx_meta_t rs_tx_meta,

    // Receive frames
    input  gep_xgmii_t      rs_rx,
    input  logic            rs_rx_valid,
    input  gep_rs_rx_meta_t rs_rx_meta,
    output rx_beat_t        rx_beat,
    output logic            rx_mpcp_valid,
    output logic            rx_host_valid,
    output logic            rx_data_valid,
    output gep_burst_evt_t  burst_evt
);

  localparam logic [15:0] RegMaxFrame = 16'd0;
  localparam logic [15:0] RegIpgNum = 16'd1;
  localparam logic [15:0] RegIpgDen = 16'd2;
  localparam logic [15:0] RegTxTiming = 16'd3;

  localparam logic [15:0] MaxFrameReset = 16'(MAX_FRAME_BYTES);
  localparam int unsigned EventDepth = 4;

  // Configuration registers

  logic              cfg_hit;
  logic              cfg_served;
  logic       [15:0] max_frame;
  logic       [15:0] ipg_num;
  logic       [15:0] ipg_den;
  logic       [15:0] ts_offset;
  gep_phase_t        hold_phase;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_MAC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp    <= '0;
      cfg_served <= 1'b0;
      max_frame  <= MaxFrameReset;
      ipg_num    <= '0;
      ipg_den    <= 16'd1;
    end else begin
      cfg_rsp <= '0;
      if (!cfg_hit) begin
        cfg_served <= 1'b0;
      end else if (!cfg_served) begin
        cfg_served  <= 1'b1;
        cfg_rsp.ack <= 1'b1;
        if (cfg_req.is_table) begin
          cfg_rsp.err <= 1'b1;
        end else begin
          unique case (cfg_req.index)
            RegMaxFrame: begin
              if (cfg_req.write) max_frame <= cfg_req.wdata[15:0];
              cfg_rsp.rdata[15:0] <= max_frame;
            end
            RegIpgNum: begin
              if (cfg_req.write) ipg_num <= cfg_req.wdata[15:0];
              cfg_rsp.rdata[15:0] <= ipg_num;
            end
            RegIpgDen: begin
              if (cfg_req.write) ipg_den <= cfg_req.wdata[15:0];
              cfg_rsp.rdata[15:0] <= ipg_den;
            end
            RegTxTiming: cfg_rsp.rdata[18:0] <= {hold_phase, ts_offset};
            default: cfg_rsp.err <= 1'b1;
          endcase
        end
      end
    end
  end

  // Transmit

  logic             timing_ready;
  logic             tx_done_valid;
  gep_llid_t        tx_done_llid;
  logic      [15:0] tx_done_bytes;
  logic             tx_done_mpcpdu;
  logic             tx_done_underrun;
  logic             tx_done_errored;

  gep_mac_tx #(
      .tx_beat_t  (tx_beat_t),
      .PATH_CLOCKS(TX_PATH_CLOCKS)
  ) u_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_ready     (core_ready),
      .timing_ready   (timing_ready),
      .now            (now),
      .tx_delay_clocks(tx_delay_clocks),
      .ipg_num        (ipg_num),
      .ipg_den        (ipg_den),
      .tx_beat        (tx_beat),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .rs_tx          (rs_tx),
      .rs_tx_meta     (rs_tx_meta),
      .ts_offset      (ts_offset),
      .hold_phase     (hold_phase),
      .done_valid     (tx_done_valid),
      .done_llid      (tx_done_llid),
      .done_bytes     (tx_done_bytes),
      .done_mpcpdu    (tx_done_mpcpdu),
      .done_underrun  (tx_done_underrun),
      .done_errored   (tx_done_errored)
  );

  // The timing offsets settle a few clocks after reset
  assign init_done = timing_ready;

  // Receive

  gep_cnt_evt_t rx_done_evt;

  gep_mac_rx #(
      .rx_beat_t  (rx_beat_t),
      .PATH_CLOCKS(RX_PATH_CLOCKS)
  ) u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .max_frame    (max_frame),
      .rs_rx        (rs_rx),
      .rs_rx_valid  (rs_rx_valid),
      .rs_rx_meta   (rs_rx_meta),
      .rx_beat      (rx_beat),
      .rx_mpcp_valid(rx_mpcp_valid),
      .rx_host_valid(rx_host_valid),
      .rx_data_valid(rx_data_valid),
      .burst_evt    (burst_evt),
      .done_evt     (rx_done_evt)
  );

  // Merge transmit and receive counter events

  gep_cnt_evt_t       tx_done_evt;
  gep_cnt_evt_t       event_queue [EventDepth];
  logic         [2:0] event_count;
  logic         [2:0] event_base;
  logic               event_pop;

  always_comb begin
    tx_done_evt       = '0;
    tx_done_evt.valid = tx_done_valid && !tx_done_errored && (tx_done_underrun || !tx_done_mpcpdu);
    tx_done_evt.llid  = tx_done_llid;
    if (tx_done_underrun) begin
      tx_done_evt.id = CNT_MAC_TX_UNDERRUN;
    end else begin
      tx_done_evt.id     = CNT_MAC_TX_DATA;
      tx_done_evt.amount = tx_done_bytes;
    end
  end

  assign event_pop  = event_count != 3'd0;
  assign event_base = event_count - 3'(event_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < EventDepth; slot++) event_queue[slot] <= '0;
      event_count <= '0;
      cnt_evt     <= '0;
    end else begin
      cnt_evt <= event_pop ? event_queue[0] : '0;
      if (event_pop) begin
        for (int slot = 0; slot < EventDepth - 1; slot++) event_queue[slot] <= event_queue[slot+1];
        event_queue[EventDepth-1] <= '0;
      end
      if (rx_done_evt.valid) event_queue[event_base[1:0]] <= rx_done_evt;
      if (tx_done_evt.valid) event_queue[event_base[1:0]+2'(rx_done_evt.valid)] <= tx_done_evt;
      event_count <= event_base + 3'(rx_done_evt.valid) + 3'(tx_done_evt.valid);
    end
  end

  // Flag underruns to the host

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_evt <= '0;
    end else begin
      irq_evt                <= '0;
      irq_evt[IRQ_MAC_ERROR] <= tx_done_valid && tx_done_underrun;
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{cfg_req.table_id, CFG.variant};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_event_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(event_base) + 32'(rx_done_evt.valid) + 32'(tx_done_evt.valid) <= EventDepth);

  a_ready_needs_core :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |-> !tx_ready);

  a_cfg_single_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_rsp.ack |=> !cfg_rsp.ack);

  a_idle_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |=> rs_tx == XGMII_IDLE_WORD);
`endif

endmodule
