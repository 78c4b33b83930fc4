// MPCPDU receive parser

module gep_mpcp_parse
  import gep_pkg::*;
  import gep_mpcp_pkg::*;
#(
    parameter bit  OLT       = 1'b1,
    parameter type rx_beat_t = gep_rx_beat_t
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           enable,
    input  gep_rx_delays_t rx_delay,
    input  rx_beat_t       rx_beat,
    input  logic           rx_valid,
    output rx_msg_t        msg,       // every good MPCPDU
    output logic           msg_ok,    // opcode parsed by this mode, well formed
    output gep_cnt_evt_t   cnt_evt
);

  localparam int unsigned HDR_BYTES = 20 + BODY_BYTES;
  localparam int unsigned HDR_BEATS = HDR_BYTES / 4;
  localparam int unsigned IDX_W = 6;
  localparam int unsigned FIRST_BODY_BEAT = 5;

  typedef enum logic [2:0] {
    RP_COUNT  = 3'd0,
    RP_BITMAP = 3'd1,
    RP_HIGH   = 3'd2,
    RP_LOW    = 3'd3,
    RP_DONE   = 3'd4
  } rp_mode_e;

  typedef struct packed {
    rp_mode_e   mode;
    logic [2:0] sets;
    logic [1:0] set;
    logic [3:0] remaining;
    logic [7:0] high;
    logic       bad;
  } rp_state_t;

  logic       [HDR_BYTES-1:0][7:0] hdr;
  logic       [    IDX_W-1:0]      beat_idx;
  logic                            in_frame;
  logic       [    IDX_W+1:0]      length;
  logic                            done_beat;
  logic                            done;
  logic                            done_err;
  gep_llid_t                       llid;
  gep_time_t                       arrival;
  gep_phase_t                      phase;
  gep_rate_e                       rate;
  rp_state_t                       report_state;

  // Register the input beat, so the REPORT walk starts from a flop
  rx_beat_t                        beat_in;
  logic                            valid_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_in <= 1'b0;
    else valid_in <= rx_valid;
  end

  always_ff @(posedge clk) begin
    beat_in <= rx_beat;
  end

  logic             take;
  logic [IDX_W-1:0] idx_now;
  logic [      2:0] keep_bytes;

  assign take    = enable && valid_in && (in_frame || beat_in.beat.sof);
  assign idx_now = beat_in.beat.sof ? '0 : beat_idx;

  // Move the OLT arrival back by the receive delay of its path, whole TQ
  // first and then the clocks, borrowing a TQ where the phase goes below 0.
  // It is done here, once per frame, to keep it off the link pipeline.
  gep_time_t  moved_tq;
  gep_phase_t moved_phase;

  if (OLT) begin : g_delay
    gep_rx_delays_t delay_q;
    gep_rx_delay_t  delay;
    logic           borrow;
    logic           unused_clocks;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) delay_q <= '0;
      else delay_q <= rx_delay;
    end

    assign delay = delay_q[beat_in.rate];
    assign borrow = beat_in.phase < delay.phase;
    assign moved_tq = beat_in.arrival - TIME_W'(delay.tq) - TIME_W'(borrow);
    assign moved_phase = beat_in.phase - delay.phase + (borrow ? PHASE_W'(CLOCKS_PER_TQ) : '0);
    assign unused_clocks = ^delay.clocks;
  end else begin : g_no_delay
    logic unused_delay;

    assign moved_tq     = beat_in.arrival;
    assign moved_phase  = beat_in.phase;
    assign unused_delay = ^rx_delay;
  end

  always_comb begin
    keep_bytes = '0;
    for (int lane = 0; lane < 4; lane++) keep_bytes += 3'(beat_in.beat.keep[lane]);
  end

  // Track the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame  <= 1'b0;
      beat_idx  <= '0;
      length    <= '0;
      done      <= 1'b0;
      done_beat <= 1'b0;
      done_err  <= 1'b0;
      llid      <= '0;
      arrival   <= '0;
      phase     <= '0;
      rate      <= RATE_10G;
    end else begin
      done_beat <= take && beat_in.beat.eof;
      done      <= done_beat;
      if (take) begin
        in_frame <= !beat_in.beat.eof;
        if (beat_idx != '1 || beat_in.beat.sof) beat_idx <= idx_now + 1'b1;
        if (beat_in.beat.sof) begin
          llid    <= beat_in.llid;
          arrival <= moved_tq;
          phase   <= moved_phase;
          rate    <= beat_in.rate;
        end
        if (beat_in.beat.eof) begin
          done_err <= beat_in.beat.err;
          length   <= {idx_now, 2'b00} + (IDX_W + 2)'(keep_bytes);
        end
      end
    end
  end

  // Capture the fixed-offset bytes, clearing the rest at sof
  always_ff @(posedge clk) begin
    if (take) begin
      for (int beat = 0; beat < HDR_BEATS; beat++) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (idx_now == IDX_W'(beat)) begin
            hdr[4*beat+lane] <= beat_in.beat.keep[lane] ? beat_in.beat.data[8*lane+:8] : 8'h00;
          end else if (beat_in.beat.sof) begin
            hdr[4*beat+lane] <= 8'h00;
          end
        end
      end
    end
  end

  // One REPORT byte
  function automatic rp_state_t report_step(rp_state_t state, logic [7:0] value, output logic emit);
    rp_state_t next;
    logic [3:0] ones;
    next = state;
    emit = 1'b0;
    ones = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) ones += 4'(value[bit_index]);
    case (state.mode)
      RP_COUNT: begin
        next.sets = value[2:0];
        next.set  = '0;
        if (value == 8'd0) next.mode = RP_DONE;
        else if (value > 8'd4) begin
          next.mode = RP_DONE;
          next.bad  = 1'b1;
        end else next.mode = RP_BITMAP;
      end
      RP_BITMAP: begin
        next.remaining = ones;
        if (ones != '0) next.mode = RP_HIGH;
        else if ({1'b0, state.set} + 3'd1 == state.sets) next.mode = RP_DONE;
        else next.set = state.set + 1'b1;
      end
      RP_HIGH: begin
        next.high = value;
        next.mode = RP_LOW;
      end
      RP_LOW: begin
        emit = 1'b1;
        next.remaining = state.remaining - 1'b1;
        if (state.remaining != 4'd1) next.mode = RP_HIGH;
        else if ({1'b0, state.set} + 3'd1 == state.sets) next.mode = RP_DONE;
        else begin
          next.set  = state.set + 1'b1;
          next.mode = RP_BITMAP;
        end
      end
      default: ;
    endcase
    return next;
  endfunction

  logic [3:0][LEN_W-1:0] total;

  if (OLT) begin : g_report
    rp_state_t                  report_next;
    logic      [3:0]            emit;
    logic      [3:0][      1:0] emit_set;
    logic      [3:0][LEN_W-1:0] emit_value;
    logic      [3:0]            emit_q;
    logic      [3:0][      1:0] emit_set_q;
    logic      [3:0][LEN_W-1:0] emit_value_q;
    logic                       clear_q;

    // Walk the queue sets four bytes a beat, and note each finished queue
    // report. The sums are taken one cycle later to keep adders off the walk.
    always_comb begin
      rp_state_t prior;
      report_next = beat_in.beat.sof ? '0 : report_state;
      prior       = report_next;
      emit        = '0;
      emit_set    = '0;
      emit_value  = '0;
      if (idx_now >= IDX_W'(FIRST_BODY_BEAT)) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (beat_in.beat.keep[lane]) begin
            prior            = report_next;
            report_next      = report_step(prior, beat_in.beat.data[8*lane+:8], emit[lane]);
            emit_set[lane]   = prior.set;
            emit_value[lane] = {prior.high, beat_in.beat.data[8*lane+:8]};
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_state <= '0;
        emit_q       <= '0;
        clear_q      <= 1'b0;
      end else begin
        emit_q  <= take ? emit : '0;
        clear_q <= take && beat_in.beat.sof;
        if (take) report_state <= report_next;
      end
    end

    always_ff @(posedge clk) begin
      emit_set_q   <= emit_set;
      emit_value_q <= emit_value;
    end

    // Add at most two queue reports a cycle to each set, saturating
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        total <= '0;
      end else if (clear_q) begin
        total <= '0;
      end else begin
        for (int set = 0; set < 4; set++) begin
          logic [LEN_W+1:0] sum;
          sum = {2'b00, total[set]};
          for (int lane = 0; lane < 4; lane++) begin
            if (emit_q[lane] && emit_set_q[lane] == 2'(set))
              sum = sum + {2'b00, emit_value_q[lane]};
          end
          total[set] <= (sum > (LEN_W + 2)'({LEN_W{1'b1}})) ? '1 : sum[LEN_W-1:0];
        end
      end
    end
  end else begin : g_no_report
    assign report_state = '0;
    assign total        = '0;
  end

  // Measure the RTT. The timestamp and arrival are held from early in the
  // frame, so the difference is registered and ready by the time msg is valid.
  gep_time_t rtt_delta;

  always_ff @(posedge clk) begin
    rtt_delta <= arrival - msg.timestamp + TIME_W'(phase >= 3'd3);
  end

  // Present the message
  logic [15:0] opcode;
  logic [ 7:0] gate_flags;
  logic [ 6:0] min_length;
  logic        known;
  logic        well_formed;

  assign opcode     = be16(hdr[14], hdr[15]);
  assign gate_flags = hdr[20];

  always_comb begin
    known       = 1'b0;
    min_length  = 7'd20;
    well_formed = 1'b1;
    if (OLT) begin
      case (opcode)
        MPCP_OP_REPORT: begin
          known       = 1'b1;
          min_length  = 7'd21;
          well_formed = (report_state.mode == RP_DONE) && !report_state.bad;
        end
        MPCP_OP_REGISTER_REQ: begin
          known      = 1'b1;
          min_length = 7'd26;
        end
        MPCP_OP_REGISTER_ACK: begin
          known      = 1'b1;
          min_length = 7'd25;
        end
        default: ;
      endcase
    end else begin
      case (opcode)
        MPCP_OP_GATE: begin
          known       = 1'b1;
          min_length  = 7'd21 + 7'd6 * 7'(gate_flags[2:0]) + (gate_flags[3] ? 7'd4 : 7'd0);
          well_formed = (gate_flags[2:0] != 3'd0) && (gate_flags[2:0] <= 3'd4);
        end
        MPCP_OP_REGISTER: begin
          known      = 1'b1;
          min_length = 7'd28;
        end
        default: ;
      endcase
    end
  end

  assign msg.valid     = done && !done_err && (length >= (IDX_W + 2)'(20));
  assign msg.opcode    = opcode;
  assign msg.llid      = llid;
  assign msg.da        = {hdr[0], hdr[1], hdr[2], hdr[3], hdr[4], hdr[5]};
  assign msg.sa        = {hdr[6], hdr[7], hdr[8], hdr[9], hdr[10], hdr[11]};
  assign msg.timestamp = {hdr[16], hdr[17], hdr[18], hdr[19]};
  assign msg.arrival   = arrival;
  assign msg.phase     = phase;
  assign msg.rate      = rate;
  assign msg.rtt       = rtt_delta[LEN_W-1:0];
  assign msg.rtt_ok    = (rtt_delta[TIME_W-1:LEN_W] == '0) && (rtt_delta[LEN_W-1:0] <= RTT_LIMIT);
  assign msg.sets      = report_state.sets;
  assign msg.total     = total;

  for (genvar byte_index = 0; byte_index < BODY_BYTES; byte_index++) begin : g_body
    assign msg.body[byte_index] = hdr[20+byte_index];
  end

  // Bytes and state this mode does not use
  logic unused_fields;
  assign unused_fields = ^{hdr[12], hdr[13], gate_flags[7:4], report_state};

  assign msg_ok = msg.valid && known && well_formed && (length >= (IDX_W + 2)'(min_length));

  // The ONU build ignores a discovery GATE that opens no 10 Gb/s window, and
  // counts it neither as received nor as bad
  logic ignored;

  assign ignored = !OLT && msg_ok && (opcode == MPCP_OP_GATE) && gate_flags[3]
                && (llid == LLID_BCAST) && !hdr[30][DISC_WINDOW_10G];

  // Count good MPCPDUs and the ones this mode does not take
  always_comb begin
    cnt_evt        = '0;
    cnt_evt.valid  = msg.valid && !ignored;
    cnt_evt.id     = msg_ok ? CNT_MPCP_RX : CNT_MPCP_BAD_OPCODE;
    cnt_evt.llid   = OLT ? llid : LLID_BCAST;
    cnt_evt.amount = '0;
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // The sums and the header are read one cycle after the last beat, so the
  // next frame may start no earlier than two cycles after it
  a_frame_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    take && beat_in.beat.eof |=> !(valid_in && beat_in.beat.sof));
  a_msg_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) msg.valid |=> !msg.valid);
  a_delay_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    rx_delay[RATE_10G].phase < PHASE_W'(CLOCKS_PER_TQ)
    && rx_delay[RATE_1G].phase < PHASE_W'(CLOCKS_PER_TQ));
  a_report_sets :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) msg_ok && OLT && opcode == MPCP_OP_REPORT
    |-> msg.sets <= 3'd4);
`endif

endmodule
