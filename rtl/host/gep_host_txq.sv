// Host transmit frame queue

module gep_host_txq
  import gep_pkg::*;
  import gep_host_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type tx_beat_t = gep_tx_beat_t
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    // Software side, checked by the register block
    input  logic                                  push,
    input  logic      [                     31:0] push_data,
    input  logic                                  send,
    input  gep_llid_t                             send_llid,
    input  logic      [          FRAME_LEN_W-1:0] send_length,
    input  logic                                  abort,
    output logic      [$clog2(CFG.hostq_words):0] free_words,
    output logic      [$clog2(CFG.hostq_words):0] open_words,
    output logic                                  frames_full,

    output tx_beat_t tx_beat,
    output logic     tx_valid,
    input  logic     tx_ready,
    output logic     sent
);

  localparam int unsigned DEPTH = CFG.hostq_words;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned DESC_W = LLID_W + FRAME_LEN_W;
  localparam int unsigned PREFETCH = 4;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        sof;
    logic        eof;
    gep_llid_t   llid;
  } word_t;

  // Append words from software
  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] commit_ptr;
  logic [  AW:0] used;
  logic          beat_taken;

  assign free_words = (AW + 1)'(DEPTH) - used - open_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      commit_ptr <= '0;
      open_words <= '0;
    end else if (abort) begin
      wr_ptr     <= commit_ptr;
      open_words <= '0;
    end else if (send) begin
      commit_ptr <= wr_ptr;
      open_words <= '0;
    end else if (push) begin
      wr_ptr     <= wr_ptr + 1'b1;
      open_words <= open_words + 1'b1;
    end
  end

  // Free one word per beat sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) used <= '0;
    else used <= used + (send ? open_words : '0) - (AW + 1)'(beat_taken);
  end

  // Count a frame as queued until its last beat is taken, because its
  // descriptor leaves the FIFO below as soon as its last word is fetched
  logic [$clog2(HOSTQ_FRAMES):0] frames;
  logic                          frame_sent;

  assign frames_full = (frames == ($clog2(HOSTQ_FRAMES) + 1)'(HOSTQ_FRAMES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frames <= '0;
    else frames <= frames + ($bits(frames))'(send) - ($bits(frames))'(frame_sent);
  end

  // Queue frame descriptors
  logic [            DESC_W-1:0] desc_head;
  logic                          desc_empty;
  logic                          desc_full;
  logic                          desc_pop;
  logic [$clog2(HOSTQ_FRAMES):0] desc_count;
  logic                          unused_prefetch_full;

  gep_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(HOSTQ_FRAMES)
  ) u_desc (
      .clk  (clk),
      .rst_n(rst_n),
      .push (send),
      .wdata({send_llid, send_length}),
      .pop  (desc_pop),
      .rdata(desc_head),
      .empty(desc_empty),
      .full (desc_full),
      .count(desc_count)
  );

  // Fetch words ahead of the transmitter
  gep_llid_t                      head_llid;
  logic      [   FRAME_LEN_W-1:0] head_length;
  logic      [              AW:0] head_words;
  logic      [            AW-1:0] fetch_ptr;
  logic      [              AW:0] fetch_count;
  logic                           fetch;
  logic                           fetch_last;
  logic      [$clog2(PREFETCH):0] prefetch_count;
  logic                           prefetch_empty;
  word_t                          fetched;
  word_t                          issued;
  logic                           issued_valid;
  logic      [              31:0] ram_rdata;
  word_t                          head_word;

  assign head_llid   = desc_head[FRAME_LEN_W+:LLID_W];
  assign head_length = desc_head[FRAME_LEN_W-1:0];
  assign head_words  = (AW + 1)'(({1'b0, head_length} + 13'd3) >> 2);
  assign fetch       = !desc_empty && (32'(prefetch_count) + 32'(issued_valid) < PREFETCH);
  assign fetch_last  = (fetch_count + 1'b1 == head_words);
  assign desc_pop    = fetch && fetch_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr    <= '0;
      fetch_count  <= '0;
      issued_valid <= 1'b0;
      issued       <= '0;
    end else begin
      issued_valid <= fetch;
      if (fetch) begin
        fetch_ptr   <= fetch_ptr + 1'b1;
        fetch_count <= fetch_last ? '0 : fetch_count + 1'b1;
        issued.sof  <= (fetch_count == '0);
        issued.eof  <= fetch_last;
        issued.keep <= fetch_last ? last_keep(head_length[1:0]) : 4'b1111;
        issued.llid <= head_llid;
      end
    end
  end

  always_comb begin
    fetched      = issued;
    fetched.data = ram_rdata;
  end

  gep_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(32)
  ) u_data (
      .clk  (clk),
      .re   (fetch),
      .raddr(fetch_ptr),
      .rdata(ram_rdata),
      .we   (push && !abort && !send),
      .waddr(wr_ptr),
      .wdata(push_data)
  );

  gep_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk  (clk),
      .rst_n(rst_n),
      .push (issued_valid),
      .wdata(fetched),
      .pop  (beat_taken),
      .rdata(head_word),
      .empty(prefetch_empty),
      .full (unused_prefetch_full),
      .count(prefetch_count)
  );

  // Present beats
  assign tx_valid   = !prefetch_empty && core_ready;
  assign beat_taken = tx_valid && tx_ready;
  assign frame_sent = beat_taken && head_word.eof;

  always_comb begin
    tx_beat           = '0;
    tx_beat.beat.data = head_word.data;
    tx_beat.beat.keep = head_word.keep;
    tx_beat.beat.sof  = head_word.sof;
    tx_beat.beat.eof  = head_word.eof;
    tx_beat.llid      = head_word.llid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent <= 1'b0;
    else sent <= frame_sent;
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  logic on_stream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) on_stream <= 1'b0;
    else if (beat_taken) on_stream <= !head_word.eof;
  end

  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) on_stream |-> tx_valid);
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_beat
  ));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) push |-> free_words != '0);
  a_send_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      send |-> !frames_full && (AW + 1)'(({1'b0, send_length} + 13'd3) >> 2) == open_words);
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) send |-> !desc_full);
  a_frames_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) frames <= ($clog2(
      HOSTQ_FRAMES
  ) + 1)'(HOSTQ_FRAMES) && desc_count <= frames);
  a_no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) used + open_words <= (AW + 1)'(DEPTH));
`endif

endmodule
