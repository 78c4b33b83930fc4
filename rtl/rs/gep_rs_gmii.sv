// GMII receive packer

module gep_rs_gmii
  import gep_pkg::*;
(
    input logic gmii_rx_clk,
    // Released synchronously to gmii_rx_clk by a synchronizer outside
    input logic gmii_rx_rst_n,

    // GMII receive
    input logic [7:0] gmii_rxd,
    input logic       gmii_rx_dv,
    input logic       gmii_rx_er,

    // FIFO write side
    output logic             word_valid,
    output gep_xgmii_t       word,
    output logic       [2:0] word_false_carrier
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneW = 2;
  localparam int unsigned RunsW = $bits(word_false_carrier);

  localparam logic [LaneW-1:0] LastLane = LaneW'(Lanes - 1);
  localparam logic [RunsW-1:0] RunsMax = '1;

  typedef enum logic [1:0] {
    RX_IDLE   = 2'd0,
    RX_FRAME  = 2'd1,
    RX_UNSEEN = 2'd2
  } rx_state_e;

  // Register the pins in every cycle, reset included. These flops have no
  // reset, so the byte taken at the edge that releases reset tells a frame
  // already in progress from one whose RX_DV rises at the next edge.
  logic [7:0] rxd_in;
  logic       dv_in;
  logic       er_in;

  always_ff @(posedge gmii_rx_clk) begin
    rxd_in <= gmii_rxd;
    dv_in  <= gmii_rx_dv;
    er_in  <= gmii_rx_er;
  end

  // Map each byte to its lane character

  rx_state_e             state;
  rx_state_e             state_next;
  logic                  frame_start;
  logic      [      7:0] lane_byte;
  logic                  lane_ctrl;
  logic      [LaneW-1:0] lane;
  logic      [LaneW-1:0] lane_target;

  always_comb begin
    state_next  = state;
    frame_start = 1'b0;
    lane_byte   = XGMII_IDLE;
    lane_ctrl   = 1'b1;
    unique case (state)
      RX_IDLE: begin
        if (dv_in) begin
          frame_start = 1'b1;
          lane_byte   = er_in ? XGMII_ERROR : XGMII_START;
          state_next  = RX_FRAME;
        end
      end
      RX_FRAME: begin
        if (!dv_in) begin
          lane_byte  = XGMII_TERM;
          state_next = RX_IDLE;
        end else if (er_in) begin
          lane_byte = XGMII_ERROR;
        end else begin
          lane_byte = rxd_in;
          lane_ctrl = 1'b0;
        end
      end
      // Ignore a frame whose start was not seen
      default: begin
        if (!dv_in) state_next = RX_IDLE;
      end
    endcase
  end

  // Restart the word grid at a frame's first byte and drop the partial word
  assign lane_target = frame_start ? '0 : lane;

  // Write on the fourth lane
  assign word_valid  = !frame_start && (lane == LastLane);

  // Hold lanes 0 to 2

  logic [2:0][7:0] held_data;
  logic [2:0]      held_ctrl;

  always_ff @(posedge gmii_rx_clk or negedge gmii_rx_rst_n) begin
    if (!gmii_rx_rst_n) begin
      state     <= RX_UNSEEN;
      lane      <= '0;
      held_data <= {3{XGMII_IDLE}};
      held_ctrl <= '1;
    end else begin
      state <= state_next;
      lane  <= lane_target + 1'b1;
      if (lane_target != LastLane) begin
        held_data[lane_target] <= lane_byte;
        held_ctrl[lane_target] <= lane_ctrl;
      end
    end
  end

  assign word.data = {lane_byte, held_data};
  assign word.ctrl = {lane_ctrl, held_ctrl};

  // Count false-carrier runs

  // A run that began in a dropped word goes with the next word written, so
  // every run is counted once. The count saturates, which only RX_DV
  // toggling on every other byte can reach.
  logic             carrier_byte;
  logic             carrier_last;
  logic             run_begin;
  logic [RunsW-1:0] runs;
  logic [RunsW-1:0] runs_next;

  assign carrier_byte = !dv_in && er_in;
  assign run_begin = carrier_byte && !carrier_last;
  assign runs_next = (runs == RunsMax) ? runs : runs + RunsW'(run_begin);
  assign word_false_carrier = runs_next;

  // Take a run that is in progress at reset release as one not seen
  always_ff @(posedge gmii_rx_clk or negedge gmii_rx_rst_n) begin
    if (!gmii_rx_rst_n) begin
      carrier_last <= 1'b1;
      runs         <= '0;
    end else begin
      carrier_last <= carrier_byte;
      runs         <= word_valid ? '0 : runs_next;
    end
  end

`ifndef SYNTHESIS
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (gmii_rx_clk),
      .rst_n(gmii_rx_rst_n),
      .on   (checks_on)
  );

  // Find Start and Terminate lanes
  logic [Lanes-1:0] start_lanes;
  logic [Lanes-1:0] term_lanes;
  logic             opens_frame;
  logic             one_terminate;
  logic             valid_known;
  logic             word_known;

  always_comb begin
    for (int index = 0; index < Lanes; index++) begin
      start_lanes[index] = word.ctrl[index] && (word.data[8*index+:8] == XGMII_START);
      term_lanes[index]  = word.ctrl[index] && (word.data[8*index+:8] == XGMII_TERM);
    end
  end

  assign opens_frame = start_lanes[0] || (word.ctrl[0] && (word.data[7:0] == XGMII_ERROR));
  assign one_terminate = $onehot0(term_lanes);
  assign valid_known = !$isunknown(word_valid);
  assign word_known = !$isunknown({word.ctrl, word_false_carrier});

  // Check word spacing
  a_write_gap :
  assert property (@(posedge gmii_rx_clk) disable iff (!gmii_rx_rst_n || !checks_on)
    word_valid |=> !word_valid [* 3]);

  a_write_period :
  assert property (@(posedge gmii_rx_clk) disable iff (!gmii_rx_rst_n || !checks_on)
    word_valid ##1 !frame_start [* 4] |-> word_valid);

  a_start_to_write :
  assert property (@(posedge gmii_rx_clk) disable iff (!gmii_rx_rst_n || !checks_on)
    frame_start ##1 !frame_start [* 3] |-> word_valid && opens_frame);

  // Check lanes of each word
  a_start_lane0 :
  assert property (@(posedge gmii_rx_clk) disable iff (!gmii_rx_rst_n || !checks_on)
    word_valid |-> start_lanes[Lanes-1:1] == '0);

  a_one_terminate :
  assert property (@(posedge gmii_rx_clk) disable iff (!gmii_rx_rst_n || !checks_on)
    word_valid |-> one_terminate);

  a_valid_known :
  assert property (@(posedge gmii_rx_clk) disable iff (!gmii_rx_rst_n || !checks_on) valid_known);

  a_word_known :
  assert property (@(posedge gmii_rx_clk) disable iff (!gmii_rx_rst_n || !checks_on)
    word_valid |-> word_known);

  a_quiet_in_reset :
  assert property (@(posedge gmii_rx_clk) !gmii_rx_rst_n |-> !word_valid);
`endif

endmodule
