// Host receive frame queue

module gep_host_rxq
  import gep_pkg::*;
  import gep_host_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type rx_beat_t = gep_rx_beat_t,
    parameter type cnt_evt_t = gep_cnt_evt_t
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    input rx_beat_t rx_beat,
    input logic     rx_valid,

    // Head frame and fill level
    output logic                                  info_valid,
    output gep_llid_t                             info_llid,
    output logic      [          FRAME_LEN_W-1:0] info_length,
    output logic      [$clog2(CFG.hostq_words):0] level_words,
    output logic      [   $clog2(HOSTQ_FRAMES):0] level_frames,

    // Software reads, one at a time
    input  logic        read,
    output logic        read_ack,
    output logic [31:0] read_data,
    input  logic        discard,

    output logic     queued,
    output logic     dropped,
    output cnt_evt_t drop_evt
);

  localparam int unsigned DEPTH = CFG.hostq_words;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned DESC_W = LLID_W + FRAME_LEN_W;

  // Register the incoming beat, so that the fill checks start from flops
  rx_beat_t beat_q;
  logic     valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= 1'b0;
    else valid_q <= rx_valid && core_ready;
  end

  always_ff @(posedge clk) begin
    beat_q <= rx_beat;
  end

  // Follow the frame being written
  logic                   in_frame;
  logic                   dropping;
  gep_llid_t              frame_llid;
  logic      [      AW:0] frame_words;
  gep_len_t               frame_bytes;
  logic      [    AW-1:0] wr_ptr;
  logic      [    AW-1:0] commit_ptr;
  logic      [      AW:0] used;
  logic                   beat_in;
  logic                   has_room;
  logic                   store;
  gep_len_t               bytes_next;
  logic                   frame_end;
  logic                   frame_good;
  logic                   cut_short;
  logic                   commit;
  logic                   desc_full;
  logic                   desc_empty;
  logic      [DESC_W-1:0] desc_head;
  logic      [      AW:0] release_words;
  logic                   release_frame;

  logic                   unused_arrival;
  assign unused_arrival = ^{beat_q.arrival, beat_q.phase, beat_q.rate};

  assign beat_in = valid_q;
  assign has_room = (used + (beat_q.beat.sof ? '0 : frame_words)) < (AW + 1)'(DEPTH);
  assign store = beat_in && (beat_q.beat.sof || (in_frame && !dropping)) && has_room;
  assign bytes_next = (beat_q.beat.sof ? '0 : frame_bytes) + LEN_W'(keep_bytes(beat_q.beat.keep));
  assign frame_end = beat_in && beat_q.beat.eof && (beat_q.beat.sof || in_frame);

  // Keep a frame that ends clean, fitted every word and has a descriptor slot
  assign frame_good = !beat_q.beat.err && !desc_full && (bytes_next < LEN_W'(1 << FRAME_LEN_W))
                      && (beat_q.beat.sof ? has_room : (!dropping && has_room));
  assign commit = frame_end && frame_good;

  // Drop a frame whose eof never came when the next sof arrives
  assign cut_short = beat_in && beat_q.beat.sof && in_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame    <= 1'b0;
      dropping    <= 1'b0;
      frame_llid  <= '0;
      frame_words <= '0;
      frame_bytes <= '0;
      wr_ptr      <= '0;
      commit_ptr  <= '0;
      queued      <= 1'b0;
      dropped     <= 1'b0;
      drop_evt    <= '0;
    end else begin
      queued   <= 1'b0;
      dropped  <= 1'b0;
      drop_evt <= '0;

      // Track the frame
      if (beat_in && (beat_q.beat.sof || in_frame)) begin
        frame_bytes <= bytes_next;
        if (beat_q.beat.sof) begin
          in_frame    <= 1'b1;
          dropping    <= !has_room;
          frame_llid  <= beat_q.llid;
          frame_words <= (AW + 1)'(has_room);
          wr_ptr      <= has_room ? commit_ptr + 1'b1 : commit_ptr;
        end else if (store) begin
          frame_words <= frame_words + 1'b1;
          wr_ptr      <= wr_ptr + 1'b1;
        end else begin
          dropping <= 1'b1;
        end
      end

      // Commit or drop at the end
      if (frame_end) begin
        in_frame    <= 1'b0;
        dropping    <= 1'b0;
        frame_words <= '0;
        if (commit) begin
          commit_ptr <= beat_q.beat.sof ? commit_ptr + 1'b1 : wr_ptr + 1'b1;
          wr_ptr     <= beat_q.beat.sof ? commit_ptr + 1'b1 : wr_ptr + 1'b1;
          queued     <= 1'b1;
        end else begin
          wr_ptr <= commit_ptr;
        end
      end

      // Count drops against the frame's LLID
      if (frame_end && !commit) begin
        dropped         <= 1'b1;
        drop_evt.valid  <= 1'b1;
        drop_evt.id     <= CNT_HOST_RXQ_DROP;
        drop_evt.llid   <= beat_q.beat.sof ? beat_q.llid : frame_llid;
        drop_evt.amount <= bytes_next;
      end else if (cut_short) begin
        dropped         <= 1'b1;
        drop_evt.valid  <= 1'b1;
        drop_evt.id     <= CNT_HOST_RXQ_DROP;
        drop_evt.llid   <= frame_llid;
        drop_evt.amount <= frame_bytes;
      end
    end
  end

  // Count committed words, added at commit and released by the reader
  logic [AW:0] commit_words;

  assign commit_words = beat_q.beat.sof ? (AW + 1)'(1) : frame_words + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) used <= '0;
    else used <= used + (commit ? commit_words : '0) - (release_frame ? release_words : '0);
  end

  // Queue frame descriptors
  gep_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(HOSTQ_FRAMES)
  ) u_desc (
      .clk  (clk),
      .rst_n(rst_n),
      .push (commit),
      .wdata({beat_q.beat.sof ? beat_q.llid : frame_llid, FRAME_LEN_W'(bytes_next)}),
      .pop  (release_frame),
      .rdata(desc_head),
      .empty(desc_empty),
      .full (desc_full),
      .count(level_frames)
  );

  assign info_valid  = !desc_empty;
  assign info_llid   = desc_head[FRAME_LEN_W+:LLID_W];
  assign info_length = desc_head[FRAME_LEN_W-1:0];
  assign level_words = used;

  // Read words for software
  logic [AW-1:0] rd_ptr;
  logic [  AW:0] read_count;
  logic [  AW:0] head_words;
  logic          read_word;
  logic          last_word;
  logic          pending_1;
  logic          valid_1;
  logic [  31:0] ram_rdata;

  assign head_words    = (AW + 1)'(({1'b0, info_length} + 13'd3) >> 2);
  assign read_word     = read && info_valid;
  assign last_word     = (read_count + 1'b1 == head_words);
  assign release_frame = (read_word && last_word) || (discard && info_valid);
  assign release_words = head_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr     <= '0;
      read_count <= '0;
      pending_1  <= 1'b0;
      valid_1    <= 1'b0;
      read_ack   <= 1'b0;
    end else begin
      if (read_word) begin
        rd_ptr     <= rd_ptr + 1'b1;
        read_count <= last_word ? '0 : read_count + 1'b1;
      end else if (discard && info_valid) begin
        rd_ptr     <= rd_ptr + AW'(head_words - read_count);
        read_count <= '0;
      end
      pending_1 <= read;
      valid_1   <= read_word;
      read_ack  <= pending_1;
    end
  end

  always_ff @(posedge clk) begin
    read_data <= valid_1 ? ram_rdata : 32'd0;
  end

  gep_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(32)
  ) u_data (
      .clk  (clk),
      .re   (read_word),
      .raddr(rd_ptr),
      .rdata(ram_rdata),
      .we   (store),
      .waddr(beat_q.beat.sof ? commit_ptr : wr_ptr),
      .wdata(beat_q.beat.data)
  );

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) used <= (AW + 1)'(DEPTH));
  a_release_committed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) release_frame |-> used >= release_words);
  a_one_read_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) read |-> !pending_1 && !discard);
`endif

endmodule
