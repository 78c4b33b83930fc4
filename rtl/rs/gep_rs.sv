// Reconciliation sublayer

module gep_rs
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,

    // Transmit
    input  gep_xgmii_t   mac_tx,
    input  gep_tx_meta_t mac_tx_meta,
    output gep_xgmii_t   xgmii_tx,

    // Receive
    input  gep_xgmii_t      xgmii_rx,
    output gep_xgmii_t      mac_rx,
    output logic            mac_rx_valid,
    output gep_rs_rx_meta_t mac_rx_meta,

    // GMII receive and the receive select
    input logic              gmii_rx_clk,
    input logic              gmii_rx_rst_n,
    input logic        [7:0] gmii_rxd,
    input logic              gmii_rx_dv,
    input logic              gmii_rx_er,
    input gep_rx_sel_t       rx_sel,

    // OLT filter lookup on the link table
    output gep_lookup_req_t lookup_req,
    input  gep_lookup_rsp_t lookup_rsp,

    // ONU filter and decryption
    input gep_llid_t onu_llid,
    input logic      onu_registered,
    input logic      decrypt_en
);

  localparam bit IsOlt = (CFG.variant == GEP_OLT);

  // Parse to decision, and the data line that keeps pace with it
  localparam int unsigned DecideStage = LOOKUP_LATENCY + 1;
  localparam int unsigned LineDepth = DecideStage + 1;
  localparam int unsigned RxLatency = LOOKUP_LATENCY + 5;

  localparam logic [15:0] RegBurstGap = 16'd0;
  localparam logic [15:0] RegRxLatency = 16'd1;
  localparam logic [15:0] RegBurstGap1g = 16'd2;
  localparam logic [15:0] RegRxPath = 16'd3;
  localparam logic [15:0] BurstGapReset = 16'd128;
  localparam logic [15:0] BurstGap1gReset = 16'd32;
  localparam int unsigned CarrierW = 4;

  typedef struct packed {
    logic      start;
    logic      pass;
    logic      sld_bad;
    logic      crc_bad;
    logic      realign;
    logic      lookup;
    logic      accept;
    logic      burst_first;
    logic      mode;
    gep_llid_t llid;
    gep_rate_e rate;
  } rx_tag_t;

  // Initialization

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= 1'b1;
  end

  // Configuration registers

  logic             cfg_hit;
  logic             cfg_served;
  logic      [15:0] burst_gap;
  logic      [15:0] burst_gap_1g;
  gep_rate_e        path;
  logic             gmii_in_reset;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_RS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp    <= '0;
      cfg_served   <= 1'b0;
      burst_gap    <= BurstGapReset;
      burst_gap_1g <= BurstGap1gReset;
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
            RegBurstGap: begin
              if (cfg_req.write) burst_gap <= cfg_req.wdata[15:0];
              cfg_rsp.rdata[15:0] <= burst_gap;
            end
            RegRxLatency: cfg_rsp.rdata[7:0] <= 8'(RxLatency);
            RegBurstGap1g: begin
              if (!IsOlt) begin
                cfg_rsp.err <= 1'b1;
              end else begin
                if (cfg_req.write) burst_gap_1g <= cfg_req.wdata[15:0];
                cfg_rsp.rdata[15:0] <= burst_gap_1g;
              end
            end
            RegRxPath: begin
              if (!IsOlt) cfg_rsp.err <= 1'b1;
              else cfg_rsp.rdata[1:0] <= {gmii_in_reset, path == RATE_1G};
            end
            default: cfg_rsp.err <= 1'b1;
          endcase
        end
      end
    end
  end

  // Transmit: SLD, mode, LLID and CRC-8

  logic       tx_is_start;
  logic       tx_second;
  logic [7:0] tx_byte4;
  logic [7:0] tx_byte5;
  logic [7:0] tx_llid_high;
  logic [7:0] tx_llid_low;
  logic [7:0] tx_crc;

  assign tx_is_start = mac_tx.ctrl[0] && (mac_tx.data[7:0] == XGMII_START);

  gep_crc8 u_tx_crc8 (
      .data({tx_llid_low, tx_llid_high, tx_byte5, tx_byte4, SLD_BYTE}),
      .crc (tx_crc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xgmii_tx     <= XGMII_IDLE_WORD;
      tx_second    <= 1'b0;
      tx_byte4     <= '0;
      tx_byte5     <= '0;
      tx_llid_high <= '0;
      tx_llid_low  <= '0;
    end else if (!core_ready) begin
      xgmii_tx  <= XGMII_IDLE_WORD;
      tx_second <= 1'b0;
    end else if (tx_is_start) begin
      xgmii_tx.ctrl <= mac_tx.ctrl;
      xgmii_tx.data <= {mac_tx_meta.pre45[7:0], SLD_BYTE, mac_tx.data[15:0]};
      tx_second     <= 1'b1;
      tx_byte4      <= mac_tx_meta.pre45[7:0];
      tx_byte5      <= mac_tx_meta.pre45[15:8];
      tx_llid_high  <= {IsOlt && (mac_tx_meta.llid == LLID_BCAST), mac_tx_meta.llid[14:8]};
      tx_llid_low   <= mac_tx_meta.llid[7:0];
    end else begin
      xgmii_tx  <= mac_tx;
      tx_second <= 1'b0;
      // Replace bytes 5 to 8 only when the second word is all data
      if (tx_second && (mac_tx.ctrl == 4'h0)) begin
        xgmii_tx.data <= {tx_crc, tx_llid_low, tx_llid_high, tx_byte5};
      end
    end
  end

  // Receive select: XGMII pins or the GMII packer

  gep_xgmii_t       rx_in0;
  logic             rx_in0_valid;
  gep_rate_e        rx_in0_rate;
  logic             path_change;
  logic             sel_cut;
  logic       [2:0] sel_carrier;

  gep_rs_rx_select #(
      .GMII(IsOlt)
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
      .sel_word     (rx_in0),
      .sel_valid    (rx_in0_valid),
      .sel_rate     (rx_in0_rate),
      .path_change  (path_change),
      .cut          (sel_cut),
      .false_carrier(sel_carrier),
      .path         (path),
      .gmii_in_reset(gmii_in_reset)
  );

  // Hold a Start word until the frame's second word is at the select stage

  gep_xgmii_t rx_in1;
  gep_rate_e  rx_in1_rate;
  logic       rx_in1_fresh;
  logic       line_in_valid;

  // The idle words held at reset belong to the 10 Gb/s path, which reset
  // selects, so they and the line behind them reset as valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_in1       <= XGMII_IDLE_WORD;
      rx_in1_rate  <= RATE_10G;
      rx_in1_fresh <= 1'b1;
    end else begin
      rx_in1_fresh <= rx_in0_valid;
      if (rx_in0_valid) begin
        rx_in1      <= rx_in0;
        rx_in1_rate <= rx_in0_rate;
      end
    end
  end

  // Parse the preamble: Start word in rx_in1, second word in rx_in0

  logic             parse_start;
  logic             sld_at3;
  logic             sld_at2;
  logic             parse_realign;
  logic             parse_sld_ok;
  logic      [39:0] parse_crc_bytes;
  logic      [ 7:0] parse_crc_rx;
  logic      [ 7:0] parse_crc;
  logic             parse_crc_ok;
  logic             parse_pass;
  logic             parse_mode;
  gep_llid_t        parse_llid;
  logic             parse_bcast;
  logic             parse_in_range;
  logic             parse_own;
  logic             parse_lookup;
  logic             parse_accept;

  assign parse_start = rx_in1.ctrl[0] && (rx_in1.data[7:0] == XGMII_START);
  assign line_in_valid = parse_start ? rx_in0_valid : rx_in1_fresh;
  assign sld_at3 = rx_in1.data[23:16] == SLD_BYTE;
  assign sld_at2 = rx_in1.data[15:8] == SLD_BYTE;
  assign parse_realign = !sld_at3 && sld_at2;

  always_comb begin
    if (parse_realign) begin
      parse_sld_ok    = (rx_in1.ctrl[3:1] == 3'b000) && (rx_in0.ctrl[2:0] == 3'b000);
      parse_crc_bytes = {rx_in0.data[15:0], rx_in1.data[31:8]};
      parse_crc_rx    = rx_in0.data[23:16];
      parse_mode      = rx_in0.data[7];
      parse_llid      = {rx_in0.data[6:0], rx_in0.data[15:8]};
    end else begin
      parse_sld_ok    = sld_at3 && (rx_in1.ctrl[3:1] == 3'b000) && (rx_in0.ctrl == 4'h0);
      parse_crc_bytes = {rx_in0.data[23:0], rx_in1.data[31:16]};
      parse_crc_rx    = rx_in0.data[31:24];
      parse_mode      = rx_in0.data[15];
      parse_llid      = {rx_in0.data[14:8], rx_in0.data[23:16]};
    end
  end

  gep_crc8 u_rx_crc8 (
      .data(parse_crc_bytes),
      .crc (parse_crc)
  );

  assign parse_crc_ok = parse_crc == parse_crc_rx;
  assign parse_pass = parse_sld_ok && parse_crc_ok;

  // Filter on the LLID
  assign parse_bcast = parse_llid == LLID_BCAST;
  assign parse_in_range = 32'(parse_llid) < CFG.llids;
  assign parse_own = onu_registered && (parse_llid == onu_llid);

  always_comb begin
    if (IsOlt) begin
      parse_lookup = parse_pass && !parse_bcast && parse_in_range;
      parse_accept = parse_bcast;
    end else begin
      parse_lookup = 1'b0;
      parse_accept = parse_mode ? (parse_bcast || !parse_own) : parse_own;
    end
  end

  // Measure the idle and noise run before each frame

  logic        gap_in_frame;
  logic [15:0] gap_run;
  logic        parse_burst_first;

  assign parse_burst_first = gap_run > ((rx_in1_rate == RATE_1G) ? burst_gap_1g : burst_gap);

  // Count the run in words taken from the path, and restart it at a change of path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_in_frame <= 1'b0;
      gap_run      <= '1;
    end else begin
      if (line_in_valid) begin
        if (parse_start && parse_pass) begin
          gap_in_frame <= 1'b1;
          gap_run      <= '0;
        end else if (gap_in_frame) begin
          if (rx_in1.ctrl != 4'h0) gap_in_frame <= 1'b0;
        end else if (gap_run != '1) begin
          gap_run <= gap_run + 16'd1;
        end
      end
      if (path_change) gap_run <= '1;
    end
  end

  // Tag and data pipelines towards the decision

  rx_tag_t         tag_next;
  rx_tag_t         tag_q        [DecideStage+1];
  gep_xgmii_t      line_q       [    LineDepth];
  logic            line_valid_q [    LineDepth];
  gep_lookup_rsp_t lookup_rsp_q;

  always_comb begin
    tag_next             = '0;
    tag_next.start       = line_in_valid && parse_start;
    tag_next.pass        = tag_next.start && parse_pass;
    tag_next.sld_bad     = tag_next.start && !parse_sld_ok;
    tag_next.crc_bad     = parse_start && parse_sld_ok && !parse_crc_ok;
    tag_next.realign     = parse_realign;
    tag_next.lookup      = tag_next.start && parse_lookup;
    tag_next.accept      = parse_accept;
    tag_next.burst_first = parse_burst_first;
    tag_next.mode        = parse_mode;
    tag_next.llid        = parse_llid;
    tag_next.rate        = rx_in1_rate;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= DecideStage; stage++) tag_q[stage] <= '0;
      for (int stage = 0; stage < LineDepth; stage++) begin
        line_q[stage]       <= XGMII_IDLE_WORD;
        line_valid_q[stage] <= 1'b1;
      end
      lookup_req   <= '0;
      lookup_rsp_q <= '0;
    end else begin
      tag_q[0]        <= tag_next;
      line_q[0]       <= rx_in1;
      line_valid_q[0] <= line_in_valid;
      for (int stage = 1; stage <= DecideStage; stage++) tag_q[stage] <= tag_q[stage-1];
      for (int stage = 1; stage < LineDepth; stage++) begin
        line_q[stage]       <= line_q[stage-1];
        line_valid_q[stage] <= line_valid_q[stage-1];
      end
      lookup_req.valid <= tag_next.lookup;
      lookup_req.llid  <= parse_llid;
      lookup_rsp_q     <= IsOlt ? lookup_rsp : '0;
    end
  end

  // Decide on the frame whose Start word is at the decision stage

  rx_tag_t    decide;
  gep_xgmii_t decide_word;
  logic       decide_valid;
  gep_xgmii_t older_word;
  logic       decide_accept;
  logic       decide_counts;

  assign decide = tag_q[DecideStage];
  assign decide_word = line_q[DecideStage];
  assign decide_valid = line_valid_q[DecideStage];
  assign decide_accept = decide.accept || (decide.lookup && lookup_rsp_q.valid && lookup_rsp_q.enabled);
  assign decide_counts = decide.start && (decide.sld_bad || decide.crc_bad || !decide_accept);

  // Keep the word before the decision word, for the realigned byte
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) older_word <= XGMII_IDLE_WORD;
    else if (decide_valid) older_word <= decide_word;
  end

  // Hold cut and false-carrier events for a clock that no discard takes

  logic                cut_held;
  logic [CarrierW-1:0] carrier_held;
  logic [CarrierW-1:0] carrier_sum;
  logic                carrier_out;
  logic                cut_out;

  assign carrier_out = !decide_counts && (carrier_held != '0);
  assign cut_out     = !decide_counts && !carrier_out && cut_held;
  assign carrier_sum = carrier_held + CarrierW'(sel_carrier) - CarrierW'(carrier_out);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_held     <= 1'b0;
      carrier_held <= '0;
    end else begin
      carrier_held <= carrier_sum;
      if (sel_cut) cut_held <= 1'b1;
      else if (cut_out) cut_held <= 1'b0;
    end
  end

  // Count discards by cause, then the held events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt <= '0;
    end else begin
      cnt_evt      <= '0;
      cnt_evt.llid <= LLID_BCAST;
      if (decide.start) begin
        if (decide.sld_bad) begin
          cnt_evt.valid <= 1'b1;
          cnt_evt.id    <= CNT_RS_SLD_DISCARD;
        end else if (decide.crc_bad) begin
          cnt_evt.valid <= 1'b1;
          cnt_evt.id    <= CNT_RS_CRC8_DISCARD;
        end else if (!decide_accept) begin
          cnt_evt.valid <= 1'b1;
          cnt_evt.id    <= CNT_RS_LLID_DISCARD;
          if (IsOlt) cnt_evt.llid <= decide.llid;
        end
      end
      if (carrier_out) begin
        cnt_evt.valid <= 1'b1;
        cnt_evt.id    <= CNT_RS_FALSE_CARRIER;
      end
      if (cut_out) begin
        cnt_evt.valid <= 1'b1;
        cnt_evt.id    <= CNT_RS_RX_CUT;
      end
    end
  end

  // Restore the preamble and pass the frame up

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_SECOND,
    OUT_BODY
  } out_state_e;

  out_state_e       out_state;
  logic             out_realign;
  logic             out_restore;
  gep_xgmii_t       shifted;
  logic       [7:0] next_byte0;
  logic       [7:0] start_byte4;
  logic       [7:0] start_byte5;
  logic             start_coded;

  // Delay by one byte: lane 0 takes the last lane of the older word
  always_comb begin
    next_byte0   = line_q[DecideStage-1].data[7:0];
    shifted.data = {decide_word.data[23:0], older_word.data[31:24]};
    shifted.ctrl = {decide_word.ctrl[2:0], older_word.ctrl[3]};
    start_byte4  = decide.realign ? decide_word.data[23:16] : decide_word.data[31:24];
    start_byte5  = decide.realign ? decide_word.data[31:24] : next_byte0;
  end

  // Restore bytes 4 and 5 of an encrypted frame, so a key byte never looks like an SFD
  assign start_coded = decrypt_en && start_byte5[7];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state    <= OUT_IDLE;
      out_realign  <= 1'b0;
      out_restore  <= 1'b0;
      mac_rx       <= XGMII_IDLE_WORD;
      mac_rx_valid <= 1'b1;
      mac_rx_meta  <= '0;
    end else if (!decide_valid) begin
      mac_rx       <= XGMII_IDLE_WORD;
      mac_rx_valid <= 1'b0;
    end else if (decide.start) begin
      mac_rx_valid <= 1'b1;
      if (decide.pass) begin
        out_state <= OUT_SECOND;
        out_realign <= decide.realign;
        out_restore <= start_coded;
        mac_rx.ctrl <= 4'b0001;
        mac_rx.data <= {
          start_coded ? PREAMBLE_BYTE : start_byte4,
          PREAMBLE_BYTE,
          decide.realign ? PREAMBLE_BYTE : decide_word.data[15:8],
          XGMII_START
        };
        mac_rx_meta.llid <= decide.llid;
        mac_rx_meta.mode <= decide.mode;
        mac_rx_meta.burst_first <= decide.burst_first;
        mac_rx_meta.rejected <= !decide_accept;
        mac_rx_meta.realigned <= decide.realign;
        mac_rx_meta.pre45 <= {start_byte5, start_byte4};
        mac_rx_meta.rate <= decide.rate;
      end else begin
        out_state <= OUT_IDLE;
        mac_rx    <= XGMII_IDLE_WORD;
      end
    end else begin
      mac_rx_valid <= 1'b1;
      unique case (out_state)
        OUT_SECOND: begin
          out_state <= OUT_BODY;
          mac_rx.ctrl <= 4'h0;
          mac_rx.data <= {
            SFD_BYTE,
            PREAMBLE_BYTE,
            PREAMBLE_BYTE,
            out_restore ? PREAMBLE_BYTE : (out_realign ? shifted.data[7:0] : decide_word.data[7:0])
          };
        end
        OUT_BODY: begin
          mac_rx <= out_realign ? shifted : decide_word;
          if ((out_realign ? shifted.ctrl : decide_word.ctrl) != 4'h0) out_state <= OUT_IDLE;
        end
        default: mac_rx <= XGMII_IDLE_WORD;
      endcase
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{cfg_req.table_id, mac_tx_meta.data};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  localparam gep_xgmii_t IdleWord = XGMII_IDLE_WORD;

  // Transmit idles while the core is not ready
  a_tx_idle_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |=> xgmii_tx == IdleWord);

  // Lookups answered exactly LOOKUP_LATENCY clocks later
  if (IsOlt) begin : g_lookup_checks
    a_lookup_answered :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      lookup_req.valid |-> ##LOOKUP_LATENCY lookup_rsp.valid);
    a_lookup_unasked :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) lookup_rsp.valid |-> $past(
        lookup_req.valid, LOOKUP_LATENCY
    ));
    a_lookup_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) lookup_req.valid |=> !lookup_req.valid);
    a_lookup_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      lookup_req.valid |-> (32'(lookup_req.llid) < CFG.llids));
  end else begin : g_onu_checks
    a_no_lookup :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !lookup_req.valid);
  end

  // A passed frame always starts with the restored first word
  a_rx_start_word :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (mac_rx.ctrl[0] && mac_rx.data[7:0] == XGMII_START) |->
      (mac_rx.ctrl == 4'b0001 && mac_rx.data[23:16] == PREAMBLE_BYTE));

  a_rx_second_word :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (mac_rx.ctrl[0] && mac_rx.data[7:0] == XGMII_START) |=>
      (mac_rx.ctrl == 4'h0 && mac_rx.data[31:8] == {SFD_BYTE, PREAMBLE_BYTE, PREAMBLE_BYTE}));

  // Outside a frame only control words go up
  a_rx_idle_between :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_state == OUT_IDLE |-> mac_rx.ctrl != 4'h0);

  // Discard causes are exclusive
  a_one_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(
      {tag_q[0].sld_bad, tag_q[0].crc_bad, tag_q[0].pass}
  ));

  a_cnt_ids :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    cnt_evt.valid |-> cnt_evt.id inside {CNT_RS_SLD_DISCARD, CNT_RS_CRC8_DISCARD,
                                         CNT_RS_LLID_DISCARD, CNT_RS_RX_CUT,
                                         CNT_RS_FALSE_CARRIER});

  // Held events never overflow and a cut waits for no second cut
  a_carrier_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(carrier_held) + 32'(sel_carrier) < (32'd1 << CarrierW));

  a_cut_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sel_cut |-> !cut_held);

  // The 10 Gb/s path sets the qualifier in every clock
  a_valid_10g :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (rx_in0_rate == RATE_10G) |-> rx_in0_valid);

  // Start and second word leave in consecutive clocks
  a_second_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (mac_rx_valid && mac_rx.ctrl[0] && mac_rx.data[7:0] == XGMII_START) |=> mac_rx_valid);

  a_cfg_single_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_rsp.ack |=> !cfg_rsp.ack);
`endif

endmodule
