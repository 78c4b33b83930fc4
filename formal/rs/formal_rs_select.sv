// Receive select proof harness

module formal_rs_select
  import gep_pkg::*;
(
    input logic              clk,
    input logic              gmii_rx_clk,
    input logic              gmii_rx_rst_n,
    input logic        [7:0] gmii_rxd,
    input logic              gmii_rx_dv,
    input logic              gmii_rx_er,
    input logic              core_ready,
    input gep_xgmii_t        xgmii_rx,
    input gep_rx_sel_t       rx_sel
);

  localparam gep_xgmii_t CUT_WORD = '{data: {{3{XGMII_IDLE}}, XGMII_ERROR}, ctrl: 4'hf};
  localparam gep_xgmii_t IDLE_WORD = XGMII_IDLE_WORD;

  // Reset in the first cycle only
  logic rst_n;
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  gep_xgmii_t       sel_word;
  logic             sel_valid;
  gep_rate_e        sel_rate;
  logic             path_change;
  logic             cut;
  logic       [2:0] false_carrier;
  gep_rate_e        path;
  logic             gmii_in_reset;

  gep_rs_rx_select #(
      .GMII(1'b1)
  ) u_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_ready   (core_ready),
      .gmii_rx_clk  (gmii_rx_clk),
      .gmii_rx_rst_n(gmii_rx_rst_n),
      .gmii_rxd     (gmii_rxd),
      .gmii_rx_dv   (gmii_rx_dv),
      .gmii_rx_er   (gmii_rx_er),
      .xgmii_rx     (xgmii_rx),
      .rx_sel       (rx_sel),
      .sel_word     (sel_word),
      .sel_valid    (sel_valid),
      .sel_rate     (sel_rate),
      .path_change  (path_change),
      .cut          (cut),
      .false_carrier(false_carrier),
      .path         (path),
      .gmii_in_reset(gmii_in_reset)
  );

  // Take the crossing's outputs, which the proof leaves free in every clock
  logic       fifo_valid;
  gep_xgmii_t fifo_word;
  logic       gmii_up;

  assign fifo_valid = u_select.g_gmii.fifo_valid;
  assign fifo_word  = u_select.g_gmii.fifo_word.word;
  assign gmii_up    = u_select.g_gmii.gmii_up;

  // Model the path that the pulses name and the pins one clock late
  gep_rate_e  model_path;
  gep_xgmii_t pins_q;
  logic       gmii_up_q;
  logic       changes;
  logic       arrival;

  assign changes = rx_sel.valid && (rx_sel.rate != model_path);
  assign arrival = gmii_up_q && !gmii_up;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_path <= RATE_10G;
      pins_q     <= IDLE_WORD;
      gmii_up_q  <= 1'b0;
    end else begin
      pins_q    <= xgmii_rx;
      gmii_up_q <= gmii_up;
      if (rx_sel.valid) model_path <= rx_sel.rate;
    end
  end

  // Follow frames on the shared datapath and the changes of path inside them
  logic is_start;
  logic is_ctrl;
  logic is_cut;
  logic open_frame;
  logic switched;

  assign is_start = sel_word.ctrl[0] && (sel_word.data[7:0] == XGMII_START);
  assign is_ctrl  = sel_word.ctrl != 4'h0;
  assign is_cut   = sel_word == CUT_WORD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_frame <= 1'b0;
      switched   <= 1'b0;
    end else begin
      if (sel_valid && is_start) begin
        open_frame <= sel_word.ctrl[3:1] == 3'b000;
        switched   <= 1'b0;
      end else if (sel_valid && is_ctrl) begin
        open_frame <= 1'b0;
      end
      if (changes) switched <= 1'b1;
    end
  end

  logic from_10g;
  logic from_1g;
  logic fill_1g;

  assign from_10g = sel_word == pins_q;
  assign from_1g  = fifo_valid && (sel_word == fifo_word);
  assign fill_1g  = !gmii_up && (sel_word == IDLE_WORD);

  // Only the selected path enters the shared datapath
  a_rate :
  assert property (@(posedge clk) !rst_n || (sel_rate == model_path && path == model_path));

  a_10g_only :
  assert property (@(posedge clk) !rst_n || model_path != RATE_10G || (sel_valid && (from_10g ||
                   is_cut)));

  a_1g_only :
  assert property (@(posedge clk) !rst_n || model_path != RATE_1G || !sel_valid || from_1g ||
                   fill_1g || is_cut);

  a_1g_taken :
  assert property (@(posedge clk) !rst_n || model_path != RATE_1G || !(fifo_valid || !gmii_up) ||
                   sel_valid);

  // No frame is spliced across a change of path
  a_no_splice :
  assert property (@(posedge clk) !rst_n || !(sel_valid && open_frame && switched) || (is_cut &&
                   cut));

  // A GMII reset ends a 1 Gb/s frame in its own clock
  a_reset_cut :
  assert property (@(posedge clk) !rst_n || !(arrival && model_path == RATE_1G && open_frame) ||
                   (sel_valid && is_cut && cut));

  // Every cut ends a frame in progress, so each is counted once
  a_cut_in_frame :
  assert property (@(posedge clk) !rst_n || !cut || (sel_valid && is_cut && open_frame));

  // Tie the model to the unit's own state, which the induction needs
  a_frame_state :
  assert property (@(posedge clk) !rst_n || (u_select.g_gmii.in_frame == open_frame));

  a_pending_state :
  assert property (@(posedge clk) !rst_n || (u_select.g_gmii.cut_pending == (open_frame &&
                   switched)));

  a_pins_state :
  assert property (@(posedge clk) !rst_n || (u_select.xgmii_q == pins_q));

  a_arrival_state :
  assert property (@(posedge clk) !rst_n || (u_select.g_gmii.gmii_up_q == gmii_up_q));

  // Reach both kinds of cut and a frame from each path
  c_switch_cut :
  cover property (@(posedge clk) rst_n && cut && switched && model_path == RATE_1G);

  c_switch_cut_10g :
  cover property (@(posedge clk) rst_n && cut && switched && model_path == RATE_10G);

  c_reset_cut :
  cover property (@(posedge clk) rst_n && cut && arrival);

  c_frame_1g :
  cover property (@(posedge clk) rst_n && open_frame && sel_valid && from_1g && !is_ctrl);

endmodule
