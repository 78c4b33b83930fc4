// MAC transmit framing

module gep_mac_tx
  import gep_pkg::*;
#(
    parameter type tx_beat_t = gep_tx_beat_t,
    parameter int unsigned PATH_CLOCKS = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic timing_ready,

    input gep_now_t    now,
    input logic [ 9:0] tx_delay_clocks,
    input logic [15:0] ipg_num,
    input logic [15:0] ipg_den,

    input  tx_beat_t     tx_beat,
    input  logic         tx_valid,
    output logic         tx_ready,
    output gep_xgmii_t   rs_tx,
    output gep_tx_meta_t rs_tx_meta,

    output logic [15:0] ts_offset,
    output gep_phase_t hold_phase,

    output logic             done_valid,
    output gep_llid_t        done_llid,
    output logic      [15:0] done_bytes,
    output logic             done_mpcpdu,
    output logic             done_underrun,
    output logic             done_errored
);

  // Clocks from the sof handshake to the DA at gep_rs's output, with any
  // fixed-latency unit placed between gep_mac and gep_rs
  localparam int unsigned PinClocks = 4 + PATH_CLOCKS;
  localparam logic [3:0] LastPadWord = 4'd14;
  localparam logic [3:0] StampWord = 4'd4;
  localparam logic [1:0] MinIdleWords = 2'd3;

  // floor(x / 5) as (x * 3277) >> 14, exact below 16,384
  localparam logic [11:0] FifthScale = 12'd3277;

  localparam gep_xgmii_t StartWord = '{ctrl: 4'b0001, data: {{3{PREAMBLE_BYTE}}, XGMII_START}};
  localparam gep_xgmii_t SfdWord = '{ctrl: 4'b0000, data: {SFD_BYTE, {3{PREAMBLE_BYTE}}}};
  localparam gep_xgmii_t CutWord = '{
      ctrl: 4'b1111,
      data: {XGMII_IDLE, XGMII_IDLE, XGMII_TERM, XGMII_ERROR}
  };
  localparam gep_xgmii_t TermWord = '{
      ctrl: 4'b1111,
      data: {XGMII_IDLE, XGMII_IDLE, XGMII_IDLE, XGMII_TERM}
  };

  typedef struct packed {
    logic        valid;
    logic [31:0] data;
    logic [2:0]  bytes;
    logic        last;
    logic        cut;
    logic        errored;
  } word_t;

  typedef enum logic [1:0] {
    IN_IDLE,
    IN_FRAME,
    IN_PAD,
    IN_DISCARD
  } in_state_e;

  // Derive the hold phase and timestamp offset from the delay line

  logic [10:0] delay_total_q;
  logic [10:0] delay_copy_q;
  logic [10:0] delay_quot_q;
  logic [22:0] delay_scaled;
  logic [ 2:0] delay_rem;
  logic [ 2:0] timing_fill;

  assign delay_scaled = delay_total_q * FifthScale;
  assign delay_rem = 3'(delay_copy_q - {delay_quot_q[8:0], 2'b00} - delay_quot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_total_q <= 11'(PinClocks);
      delay_copy_q  <= 11'(PinClocks);
      delay_quot_q  <= '0;
      ts_offset     <= '0;
      hold_phase    <= '0;
      timing_fill   <= '0;
    end else begin
      delay_total_q <= 11'(tx_delay_clocks) + 11'(PinClocks);
      delay_copy_q  <= delay_total_q;
      delay_quot_q  <= 11'(delay_scaled[22:14]);
      ts_offset     <= 16'(delay_quot_q) + 16'(delay_rem != 3'd0);
      hold_phase    <= (delay_rem == 3'd0) ? 3'd0 : 3'(5 - delay_rem);
      timing_fill   <= {timing_fill[1:0], 1'b1};
    end
  end

  assign timing_ready = timing_fill[2];

  // Accept beats

  in_state_e        in_state;
  logic      [ 3:0] in_word;
  logic      [ 3:0] pad_left;
  logic             frame_mpcpdu;
  gep_llid_t        frame_llid;
  logic      [31:0] ts_q;
  word_t            stage1;
  word_t            stage2;
  logic             take;
  logic             gap_clear;
  logic      [ 2:0] beat_bytes;
  logic      [31:0] beat_masked;
  logic      [31:0] beat_word;

  assign take = tx_valid && tx_ready;

  always_comb begin
    unique case (in_state)
      IN_IDLE: tx_ready = core_ready && gap_clear && (!tx_beat.mpcpdu || now.phase == hold_phase);
      IN_FRAME, IN_DISCARD: tx_ready = core_ready;
      default: tx_ready = 1'b0;
    endcase
  end

  always_comb begin
    unique casez (tx_beat.beat.keep)
      4'b1???: beat_bytes = 3'd4;
      4'b01??: beat_bytes = 3'd3;
      4'b001?: beat_bytes = 3'd2;
      default: beat_bytes = 3'd1;
    endcase
    for (int lane = 0; lane < 4; lane++) begin
      beat_masked[8*lane+:8] = tx_beat.beat.keep[lane] ? tx_beat.beat.data[8*lane+:8] : 8'h00;
    end
    // Timestamp goes into bytes 16 to 19, most significant first
    if (in_state == IN_FRAME && frame_mpcpdu && in_word == StampWord) begin
      beat_word = {ts_q[7:0], ts_q[15:8], ts_q[23:16], ts_q[31:24]};
    end else begin
      beat_word = beat_masked;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state     <= IN_IDLE;
      in_word      <= '0;
      pad_left     <= '0;
      frame_mpcpdu <= 1'b0;
      frame_llid   <= '0;
      ts_q         <= '0;
      stage1       <= '0;
    end else begin
      stage1 <= '0;
      unique case (in_state)
        IN_IDLE: begin
          if (take) begin
            frame_mpcpdu <= tx_beat.mpcpdu;
            frame_llid   <= tx_beat.llid;
            ts_q         <= now.tq + 32'(ts_offset);
            in_word      <= 4'd1;
            stage1.valid <= 1'b1;
            stage1.data  <= beat_masked;
            stage1.bytes <= 3'd4;
            if (tx_beat.beat.eof && tx_beat.beat.err) begin
              stage1.cut     <= 1'b1;
              stage1.errored <= 1'b1;
              in_state       <= IN_IDLE;
            end else if (tx_beat.beat.eof) begin
              pad_left <= LastPadWord;
              in_state <= IN_PAD;
            end else begin
              in_state <= IN_FRAME;
            end
          end
        end
        IN_FRAME: begin
          if (take) begin
            if (in_word != 4'hf) in_word <= in_word + 4'd1;
            stage1.valid <= 1'b1;
            stage1.data  <= beat_word;
            stage1.bytes <= 3'd4;
            if (tx_beat.beat.eof && tx_beat.beat.err) begin
              // End a frame marked bad with an Error in place of its last beat
              stage1.cut     <= 1'b1;
              stage1.errored <= 1'b1;
              in_state       <= IN_IDLE;
            end else if (tx_beat.beat.eof) begin
              // Pad up to word 14, the one that holds bytes 56 to 59
              if (in_word < LastPadWord) begin
                pad_left <= LastPadWord - in_word;
                in_state <= IN_PAD;
              end else begin
                stage1.last <= 1'b1;
                if (in_word != LastPadWord) stage1.bytes <= beat_bytes;
                in_state <= IN_IDLE;
              end
            end
          end else begin
            stage1.valid <= 1'b1;
            stage1.cut   <= 1'b1;
            in_state     <= IN_DISCARD;
          end
        end
        IN_PAD: begin
          stage1.valid <= 1'b1;
          stage1.bytes <= 3'd4;
          pad_left     <= pad_left - 4'd1;
          if (pad_left == 4'd1) begin
            stage1.last <= 1'b1;
            in_state    <= IN_IDLE;
          end
        end
        default: begin
          if (take && tx_beat.beat.eof) in_state <= IN_IDLE;
        end
      endcase
    end
  end

  // Frame check sequence

  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic [31:0] fcs;

  gep_crc32 u_crc32 (
      .crc_in (crc_q),
      .data   (stage1.data),
      .bytes  (stage1.bytes),
      .crc_out(crc_next)
  );

  assign fcs = ~crc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q  <= '1;
      stage2 <= '0;
    end else begin
      stage2 <= stage1;
      if (take && in_state == IN_IDLE) crc_q <= '1;
      else if (stage1.valid && !stage1.cut) crc_q <= crc_next;
    end
  end

  // Drive the XGMII words

  logic              tx_busy;
  logic              pre_pending;
  logic              tail_pending;
  logic              term_pending;
  logic       [ 2:0] tail_bytes;
  logic       [31:0] fcs_q;
  logic       [ 1:0] gap_left;
  logic       [15:0] bytes_out;
  gep_xgmii_t        last_word;
  gep_xgmii_t        tail_word;

  always_comb begin
    last_word.ctrl = 4'h0;
    tail_word      = TermWord;
    unique case (stage2.bytes)
      3'd1:    last_word.data = {fcs[23:0], stage2.data[7:0]};
      3'd2:    last_word.data = {fcs[15:0], stage2.data[15:0]};
      3'd3:    last_word.data = {fcs[7:0], stage2.data[23:0]};
      default: last_word.data = stage2.data;
    endcase
    unique case (tail_bytes)
      3'd1:
      tail_word = '{ctrl: 4'b1110, data: {XGMII_IDLE, XGMII_IDLE, XGMII_TERM, fcs_q[31:24]}};
      3'd2: tail_word = '{ctrl: 4'b1100, data: {XGMII_IDLE, XGMII_TERM, fcs_q[31:16]}};
      3'd3: tail_word = '{ctrl: 4'b1000, data: {XGMII_TERM, fcs_q[31:8]}};
      default: tail_word = '{ctrl: 4'b0000, data: fcs_q};
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_tx         <= XGMII_IDLE_WORD;
      rs_tx_meta    <= '{llid: LLID_BCAST, data: 1'b0, pre45: PRE45_CLEAR};
      tx_busy       <= 1'b0;
      pre_pending   <= 1'b0;
      tail_pending  <= 1'b0;
      term_pending  <= 1'b0;
      tail_bytes    <= '0;
      fcs_q         <= '0;
      gap_left      <= '0;
      bytes_out     <= '0;
      done_valid    <= 1'b0;
      done_llid     <= '0;
      done_bytes    <= '0;
      done_mpcpdu   <= 1'b0;
      done_underrun <= 1'b0;
      done_errored  <= 1'b0;
    end else begin
      done_valid    <= 1'b0;
      done_llid     <= frame_llid;
      done_mpcpdu   <= frame_mpcpdu;
      done_underrun <= 1'b0;
      done_errored  <= 1'b0;
      if (take && in_state == IN_IDLE) begin
        rs_tx       <= StartWord;
        rs_tx_meta  <= '{llid: tx_beat.llid, data: tx_beat.data, pre45: PRE45_CLEAR};
        tx_busy     <= 1'b1;
        pre_pending <= 1'b1;
        bytes_out   <= '0;
      end else if (pre_pending) begin
        rs_tx       <= SfdWord;
        pre_pending <= 1'b0;
      end else if (stage2.valid && stage2.cut) begin
        rs_tx         <= CutWord;
        tx_busy       <= 1'b0;
        gap_left      <= MinIdleWords;
        done_valid    <= 1'b1;
        done_bytes    <= bytes_out;
        done_underrun <= !stage2.errored;
        done_errored  <= stage2.errored;
      end else if (stage2.valid && stage2.last) begin
        rs_tx        <= last_word;
        tail_pending <= 1'b1;
        tail_bytes   <= stage2.bytes;
        fcs_q        <= fcs;
        done_valid   <= 1'b1;
        done_bytes   <= bytes_out + 16'(stage2.bytes) + 16'd4;
      end else if (stage2.valid) begin
        rs_tx.ctrl <= 4'h0;
        rs_tx.data <= stage2.data;
        bytes_out  <= bytes_out + 16'd4;
      end else if (tail_pending) begin
        rs_tx        <= tail_word;
        tail_pending <= 1'b0;
        if (tail_bytes == 3'd4) begin
          term_pending <= 1'b1;
        end else begin
          tx_busy  <= 1'b0;
          gap_left <= MinIdleWords;
        end
      end else if (term_pending) begin
        rs_tx        <= TermWord;
        term_pending <= 1'b0;
        tx_busy      <= 1'b0;
        gap_left     <= MinIdleWords;
      end else begin
        rs_tx <= XGMII_IDLE_WORD;
        if (gap_left != 2'd0) gap_left <= gap_left - 2'd1;
      end
    end
  end

  // Stretch the gap by frame bytes times IPG_NUM / IPG_DEN

  logic        stretch_on;
  logic [17:0] four_den;
  logic        product_valid;
  logic [31:0] product;
  logic [33:0] stretch_acc;
  logic [33:0] stretch_next;
  logic        stretch_due;
  logic        stretch_step;

  assign stretch_on = (ipg_num != 16'd0) && (ipg_den != 16'd0);
  assign four_den = {ipg_den, 2'b00};
  assign stretch_step = !tx_busy && (gap_left == 2'd0) && !done_valid && !product_valid && stretch_due;
  assign gap_clear = !tx_busy && (gap_left == 2'd0) && !done_valid && !product_valid && !stretch_due;

  always_comb begin
    if (!stretch_on) stretch_next = '0;
    else if (product_valid) stretch_next = stretch_acc + 34'(product);
    else if (stretch_step) stretch_next = stretch_acc - 34'(four_den);
    else stretch_next = stretch_acc;
  end

  // Keep the comparison in a flop, so tx_ready leaves from registers only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product       <= '0;
      stretch_acc   <= '0;
      stretch_due   <= 1'b0;
    end else begin
      product_valid <= done_valid && stretch_on;
      product       <= done_bytes * ipg_num;
      stretch_acc   <= stretch_next;
      stretch_due   <= stretch_on && (stretch_next >= 34'(four_den));
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{delay_scaled[13:0], tx_beat.has_deadline, tx_beat.deadline, tx_beat.slot};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Ready stays high from sof to eof
  a_ready_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (in_state == IN_FRAME || in_state == IN_DISCARD) |-> tx_ready);

  a_no_ready_unless_core :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |-> !tx_ready);

  a_sof_first :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (take && in_state == IN_IDLE) |-> tx_beat.beat.sof);

  a_no_sof_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (take && in_state == IN_FRAME) |-> !tx_beat.beat.sof);

  // An MPCPDU's DA leaves the pins at phase 0
  a_mpcpdu_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (take && in_state == IN_IDLE && tx_beat.mpcpdu) |-> now.phase == hold_phase);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (take && tx_beat.beat.eof) |->
      tx_beat.beat.keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (take && !tx_beat.beat.eof) |-> tx_beat.beat.keep == 4'b1111);

  // The next Start never meets a word still in flight
  a_start_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (take && in_state == IN_IDLE) |->
      (!stage1.valid && !stage2.valid && !tail_pending && !term_pending && !pre_pending));

  a_stretch_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(product_valid && stretch_step));

  a_timing_before_frames :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) take |-> timing_ready);
`endif

endmodule
