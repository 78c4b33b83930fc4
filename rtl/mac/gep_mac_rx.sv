// MAC receive framing and classifier

module gep_mac_rx
  import gep_pkg::*;
#(
    parameter type rx_beat_t = gep_rx_beat_t,
    parameter int unsigned PATH_CLOCKS = 0
) (
    input logic clk,
    input logic rst_n,

    input gep_now_t    now,
    input logic [15:0] max_frame,

    input  gep_xgmii_t      rs_rx,
    input  logic            rs_rx_valid,
    input  gep_rs_rx_meta_t rs_rx_meta,
    output rx_beat_t        rx_beat,
    output logic            rx_mpcp_valid,
    output logic            rx_host_valid,
    output logic            rx_data_valid,
    output gep_burst_evt_t  burst_evt,
    output gep_cnt_evt_t    done_evt
);

  // Receive latency from the pins to rs_rx, through gep_rs and any
  // fixed-latency unit placed between gep_rs and gep_mac
  localparam int unsigned RsRxLatency = LOOKUP_LATENCY + 5 + PATH_CLOCKS;

  // From the pins to the input register, for every word but a Start word
  localparam int unsigned WordBack = RsRxLatency + 1;

  // A realigned 1 Gb/s frame has its DA in lane 3, 7.5 clocks after lane 0
  localparam int unsigned LateLaneClocks = 8;
  localparam int unsigned LateBack = WordBack - LateLaneClocks;

  localparam logic [31:0] CrcResidue = 32'hdebb20e3;
  localparam logic [15:0] MinFrameBytes = 16'd64;

  typedef enum logic [1:0] {
    R_IDLE,
    R_PRE,
    R_DATA,
    R_SKIP
  } rx_state_e;

  typedef enum logic [1:0] {
    DEST_DATA,
    DEST_MPCP,
    DEST_HOST
  } dest_e;

  typedef struct packed {
    logic        start;
    logic        rejected;
    logic        early;
    logic        burst_first;
    gep_llid_t   llid;
    logic        data;
    logic        word3;
    logic        close;
    logic        counted;
    logic [1:0]  tail;
    logic        bad_end;
    logic        crc_ok;
    logic        oversize;
    logic [15:0] length;
  } tag_t;

  typedef struct packed {
    logic [31:0] data;
    tag_t        tag;
  } line_t;

  // Step local time back by a fixed number of clocks
  function automatic gep_now_t time_back(gep_now_t t, int unsigned whole, int unsigned rem);
    gep_now_t result;
    if (32'(t.phase) >= rem) begin
      result.phase = PHASE_W'(32'(t.phase) - rem);
      result.tq    = t.tq - TIME_W'(whole);
    end else begin
      result.phase = PHASE_W'(32'(t.phase) + CLOCKS_PER_TQ - rem);
      result.tq    = t.tq - TIME_W'(whole + 1);
    end
    return result;
  endfunction

  // Register the input

  gep_xgmii_t      in_q;
  logic            in_valid;
  gep_rs_rx_meta_t meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q     <= XGMII_IDLE_WORD;
      in_valid <= 1'b0;
      meta_q   <= '0;
    end else begin
      in_q     <= rs_rx;
      in_valid <= rs_rx_valid;
      meta_q   <= rs_rx_meta;
    end
  end

  // Delimit frames and check them

  rx_state_e        rx_state;
  logic      [ 2:0] word_index;
  logic      [15:0] length_q;
  logic      [31:0] crc_q;
  logic             in_start;
  logic             in_sfd_at4;
  logic      [ 2:0] ctrl_lane;
  logic      [ 2:0] crc_bytes;
  logic      [31:0] crc_next;
  logic      [15:0] length_next;
  logic             term_ok;
  tag_t             tag_next;
  rx_state_e        state_next;

  assign in_start   = in_valid && in_q.ctrl[0] && (in_q.data[7:0] == XGMII_START);
  assign in_sfd_at4 = !in_q.ctrl[3] && (in_q.data[31:24] == SFD_BYTE);

  always_comb begin
    unique casez (in_q.ctrl)
      4'b???1: ctrl_lane = 3'd0;
      4'b??10: ctrl_lane = 3'd1;
      4'b?100: ctrl_lane = 3'd2;
      4'b1000: ctrl_lane = 3'd3;
      default: ctrl_lane = 3'd4;
    endcase
    term_ok     = in_q.data[8*ctrl_lane[1:0]+:8] == XGMII_TERM;
    crc_bytes   = (rx_state == R_DATA) ? ctrl_lane : 3'd0;
    length_next = length_q + 16'(crc_bytes);
  end

  gep_crc32 u_crc32 (
      .crc_in (crc_q),
      .data   (in_q.data),
      .bytes  (crc_bytes),
      .crc_out(crc_next)
  );

  always_comb begin
    tag_next   = '0;
    state_next = rx_state;
    if (!in_valid) begin
      state_next = rx_state;
    end else if (in_start) begin
      // A Start inside a frame cuts the frame short
      if (rx_state == R_PRE || rx_state == R_DATA) begin
        tag_next.close   = 1'b1;
        tag_next.counted = 1'b1;
        tag_next.bad_end = 1'b1;
        tag_next.length  = length_q;
      end
      tag_next.start       = 1'b1;
      tag_next.rejected    = meta_q.rejected;
      tag_next.early       = meta_q.realigned || in_sfd_at4;
      tag_next.burst_first = meta_q.burst_first;
      tag_next.llid        = meta_q.llid;
      if (meta_q.rejected) state_next = R_SKIP;
      else if (in_sfd_at4) state_next = R_DATA;
      else state_next = R_PRE;
    end else begin
      unique case (rx_state)
        R_PRE: begin
          if (in_q.ctrl != 4'h0) begin
            tag_next.close   = 1'b1;
            tag_next.counted = 1'b1;
            tag_next.bad_end = 1'b1;
            state_next       = R_IDLE;
          end else begin
            state_next = R_DATA;
          end
        end
        R_DATA: begin
          tag_next.word3 = word_index == 3'd3;
          if (in_q.ctrl == 4'h0) begin
            if (length_next > max_frame) begin
              tag_next.close    = 1'b1;
              tag_next.counted  = 1'b1;
              tag_next.oversize = 1'b1;
              tag_next.length   = length_next;
              state_next        = R_SKIP;
            end else begin
              tag_next.data = 1'b1;
            end
          end else begin
            tag_next.close    = 1'b1;
            tag_next.counted  = 1'b1;
            tag_next.tail     = ctrl_lane[1:0];
            tag_next.bad_end  = !term_ok;
            tag_next.crc_ok   = crc_next == CrcResidue;
            tag_next.oversize = length_next > max_frame;
            tag_next.length   = length_next;
            state_next        = R_IDLE;
          end
        end
        R_SKIP:  if (in_q.ctrl != 4'h0) state_next = R_IDLE;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state   <= R_IDLE;
      word_index <= '0;
      length_q   <= '0;
      crc_q      <= '1;
    end else if (in_valid) begin
      rx_state <= state_next;
      if (in_start) begin
        word_index <= '0;
        length_q   <= '0;
        crc_q      <= '1;
      end else if (tag_next.data) begin
        if (word_index != 3'd4) word_index <= word_index + 3'd1;
        length_q <= length_next;
        crc_q    <= crc_next;
      end
    end
  end

  // Line of three words, so the FCS is found before a word leaves

  line_t line1;
  line_t line2;
  line_t line3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line1 <= '0;
      line2 <= '0;
      line3 <= '0;
    end else if (in_valid) begin
      line1 <= '{data: in_q.data, tag: tag_next};
      line2 <= line1;
      line3 <= line2;
    end
  end

  // Classify on the EtherType, which is in the input word when word 0 leaves

  dest_e        dest_now;
  logic  [15:0] ether_type;

  assign ether_type = {in_q.data[7:0], in_q.data[15:8]};

  always_comb begin
    dest_now = DEST_DATA;
    if (tag_next.word3 && in_q.ctrl[1:0] == 2'b00) begin
      if (ether_type == ETYPE_MPCP) dest_now = DEST_MPCP;
      else if (ether_type == ETYPE_SLOW) dest_now = DEST_HOST;
    end
  end

  // Decide each word at the end of the line

  function automatic logic frame_err(logic oversize, logic [15:0] length, logic bad_end,
                                     logic crc_ok);
    return oversize || (length < MinFrameBytes) || bad_end || !crc_ok;
  endfunction

  logic       emit;
  logic       emit_eof;
  logic [3:0] emit_keep;
  logic       emit_err;

  always_comb begin
    emit      = 1'b0;
    emit_eof  = 1'b0;
    emit_keep = 4'b1111;
    emit_err  = 1'b0;
    if (in_valid && line3.tag.data) begin
      if (line2.tag.close && line2.tag.tail == 2'd0) begin
        emit = 1'b0;
      end else if (line2.tag.close) begin
        emit = 1'b1;
        emit_eof = 1'b1;
        emit_keep = 4'((5'b1 << line2.tag.tail) - 5'd1);
        emit_err =
            frame_err(line2.tag.oversize, line2.tag.length, line2.tag.bad_end, line2.tag.crc_ok);
      end else if (line1.tag.close && line1.tag.tail == 2'd0 && line2.tag.data) begin
        emit = 1'b1;
        emit_eof = 1'b1;
        emit_err =
            frame_err(line1.tag.oversize, line1.tag.length, line1.tag.bad_end, line1.tag.crc_ok);
      end else begin
        emit = 1'b1;
      end
    end
  end

  // Take the arrival from the word that holds the DA

  logic      [1:0] da_count;
  logic            da_early;
  logic            da_late;
  logic            da_word;
  gep_now_t        word_time;
  gep_now_t        da_arrival;
  gep_rate_e       start_rate;

  assign da_word = in_valid && (da_count == (da_early ? 2'd1 : 2'd2));

  always_comb begin
    if (da_late) word_time = time_back(now, LateBack / 5, LateBack % 5);
    else word_time = time_back(now, WordBack / 5, WordBack % 5);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_count   <= '1;
      da_early   <= 1'b0;
      da_late    <= 1'b0;
      da_arrival <= '0;
      start_rate <= RATE_10G;
    end else if (in_valid) begin
      if (da_word) da_arrival <= word_time;
      if (in_start) begin
        da_count   <= 2'd1;
        da_early   <= tag_next.early;
        da_late    <= meta_q.realigned && (meta_q.rate == RATE_1G);
        start_rate <= meta_q.rate;
      end else if (da_count != '1) begin
        da_count <= da_count + 2'd1;
      end
    end
  end

  gep_llid_t frame_llid;
  gep_now_t  frame_arrival;
  gep_rate_e frame_rate;
  logic      sof_pending;
  dest_e     frame_dest;
  dest_e     beat_dest;

  assign beat_dest = sof_pending ? dest_now : frame_dest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_llid    <= '0;
      frame_arrival <= '0;
      frame_rate    <= RATE_10G;
      sof_pending   <= 1'b0;
      frame_dest    <= DEST_DATA;
      rx_beat       <= '0;
      rx_mpcp_valid <= 1'b0;
      rx_host_valid <= 1'b0;
      rx_data_valid <= 1'b0;
      burst_evt     <= '0;
      done_evt      <= '0;
    end else begin
      burst_evt     <= '0;
      done_evt      <= '0;
      rx_mpcp_valid <= 1'b0;
      rx_host_valid <= 1'b0;
      rx_data_valid <= 1'b0;

      // Count the frame that closes here
      if (in_valid && line3.tag.close && line3.tag.counted) begin
        done_evt.valid <= 1'b1;
        done_evt.llid  <= frame_llid;
        if (line3.tag.oversize) begin
          done_evt.id <= CNT_MAC_RX_OVERSIZE;
        end else if (line3.tag.length < MinFrameBytes) begin
          done_evt.id <= CNT_MAC_RX_RUNT;
        end else if (line3.tag.bad_end || !line3.tag.crc_ok) begin
          done_evt.id <= CNT_MAC_RX_FCS_ERR;
        end else if (frame_dest == DEST_DATA) begin
          done_evt.id     <= CNT_MAC_RX_DATA;
          done_evt.amount <= line3.tag.length;
        end else begin
          done_evt.valid <= 1'b0;
        end
      end

      // Open the next frame and report it to the burst monitor
      if (in_valid && line3.tag.start) begin
        frame_llid            <= line3.tag.llid;
        frame_arrival         <= da_arrival;
        frame_rate            <= start_rate;
        sof_pending           <= !line3.tag.rejected;
        frame_dest            <= DEST_DATA;
        burst_evt.valid       <= 1'b1;
        burst_evt.llid        <= line3.tag.llid;
        burst_evt.arrival     <= da_arrival.tq;
        burst_evt.phase       <= da_arrival.phase;
        burst_evt.burst_first <= line3.tag.burst_first;
        burst_evt.accepted    <= !line3.tag.rejected;
      end

      // Send the word
      if (emit) begin
        rx_beat.beat.data <= line3.data;
        rx_beat.beat.keep <= emit_keep;
        rx_beat.beat.sof  <= sof_pending;
        rx_beat.beat.eof  <= emit_eof;
        rx_beat.beat.err  <= emit_err;
        rx_beat.llid      <= frame_llid;
        rx_beat.arrival   <= frame_arrival.tq;
        rx_beat.phase     <= frame_arrival.phase;
        rx_beat.rate      <= frame_rate;
        rx_mpcp_valid     <= beat_dest == DEST_MPCP;
        rx_host_valid     <= beat_dest == DEST_HOST;
        rx_data_valid     <= beat_dest == DEST_DATA;
        sof_pending       <= 1'b0;
        frame_dest        <= beat_dest;
      end
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{meta_q.mode, meta_q.pre45};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  logic rx_any_valid;
  logic rx_in_frame;

  assign rx_any_valid = rx_mpcp_valid || rx_host_valid || rx_data_valid;

  logic [2:0] sof_dest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_in_frame <= 1'b0;
      sof_dest    <= '0;
    end else if (rx_any_valid) begin
      rx_in_frame <= !rx_beat.beat.eof;
      if (rx_beat.beat.sof) sof_dest <= {rx_mpcp_valid, rx_host_valid, rx_data_valid};
    end
  end

  // One destination per beat
  a_one_dest :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(
      {rx_mpcp_valid, rx_host_valid, rx_data_valid}
  ));

  // Frames are well formed: sof first, eof last, nothing between frames
  a_sof_opens :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (rx_any_valid && !rx_in_frame) |-> rx_beat.beat.sof);

  a_no_sof_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (rx_any_valid && rx_in_frame) |-> !rx_beat.beat.sof);

  // The destination holds for a whole frame
  a_dest_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (rx_any_valid && rx_in_frame) |-> {rx_mpcp_valid, rx_host_valid, rx_data_valid} == sof_dest);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    rx_any_valid |-> rx_beat.beat.keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_err_on_eof :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (rx_any_valid && rx_beat.beat.err) |-> rx_beat.beat.eof);

  // Only counted frames close with a counter event
  a_evt_from_close :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) done_evt.valid |-> $past(
      line3.tag.close
  ));

  // Beats and events follow a valid word only
  a_beat_from_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rx_any_valid |-> $past(
      in_valid
  ));

  a_burst_from_start :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) burst_evt.valid |-> $past(
      line3.tag.start
  ));
`endif

endmodule
