// Upstream store-and-forward buffer

module gep_usq_store
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type rx_beat_t = gep_rx_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,

    input rx_beat_t rx_beat,
    input logic     rx_valid,

    output logic [31:0] m_axis_tdata,
    output logic [ 3:0] m_axis_tkeep,
    output logic        m_axis_tlast,
    output logic [15:0] m_axis_tuser,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready
);

  localparam int unsigned DEPTH = CFG.usq_words;
  localparam int unsigned AW = CFG.usq_aw;
  localparam int unsigned PW = AW + 1;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned WORD_W = 64 + TAG_W;
  localparam int unsigned WQ_DEPTH = 8;
  localparam int unsigned WQ_AW = 3;
  localparam int unsigned RQ_DEPTH = 4;
  localparam int unsigned RQ_AW = 2;
  localparam int unsigned FRAMES_W = AW;
  localparam logic [PW-1:0] DEPTH_WORDS = PW'(DEPTH);
  localparam logic [AW-1:0] ADMIT_RESET = AW'(252);

  localparam logic [9:0] REG_ADMIT = 10'd0;
  localparam logic [9:0] REG_LEVEL = 10'd1;
  localparam logic [9:0] REG_FRAMES = 10'd2;
  localparam logic [9:0] REG_STATUS = 10'd3;

  typedef struct packed {
    logic       last;
    logic [2:0] bytes_m1;
  } tag_t;

  typedef struct packed {
    tag_t        tag;
    logic [63:0] data;
  } word_t;

  // Pending RAM write, a header commits its frame
  typedef struct packed {
    logic [AW-1:0] addr;
    word_t         word;
    logic          commit;
    logic [PW-1:0] commit_ptr;
  } wr_entry_t;

  function automatic logic [2:0] keep_bytes(logic [3:0] keep);
    return 3'(keep[0]) + 3'(keep[1]) + 3'(keep[2]) + 3'(keep[3]);
  endfunction

  function automatic logic [3:0] keep_mask(logic [2:0] bytes);
    case (bytes)
      3'd1: return 4'b0001;
      3'd2: return 4'b0011;
      3'd3: return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  // Register received beats at the port, because admission and word packing take the whole cycle
  rx_beat_t rx_q;
  logic     rx_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_valid_q <= 1'b0;
    else rx_valid_q <= rx_valid && core_ready;
  end

  always_ff @(posedge clk) begin
    rx_q <= rx_beat;
  end

  logic unused_inputs;

  assign unused_inputs = ^{cfg_req.table_id, rx_q.arrival, rx_q.phase, rx_q.rate};

  // Configuration registers

  logic [AW-1:0] admit_words;
  logic [PW-1:0] level_words;
  logic [FRAMES_W-1:0] frames_waiting;
  logic null_pending;
  logic in_frame;
  logic in_drop;
  logic cfg_hit;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_USQ) && !cfg_rsp.ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp     <= '0;
      admit_words <= ADMIT_RESET;
    end else begin
      cfg_rsp <= '0;
      if (cfg_hit) begin
        cfg_rsp.ack <= 1'b1;
        if (cfg_req.is_table) begin
          cfg_rsp.err <= 1'b1;
        end else begin
          case (cfg_req.index[9:0])
            REG_ADMIT: begin
              if (cfg_req.write) admit_words <= cfg_req.wdata[AW-1:0];
              cfg_rsp.rdata[AW-1:0] <= admit_words;
            end
            REG_LEVEL: cfg_rsp.rdata[PW-1:0] <= level_words;
            REG_FRAMES: cfg_rsp.rdata[FRAMES_W-1:0] <= frames_waiting;
            REG_STATUS: cfg_rsp.rdata[2:0] <= {in_drop, in_frame, null_pending};
            default: cfg_rsp.err <= 1'b1;
          endcase
          if (|cfg_req.index[15:10]) cfg_rsp.err <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= 1'b1;
  end

  // Alternate write and read slots

  logic write_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_slot <= 1'b1;
    else write_slot <= !write_slot;
  end

  // Write side pointers

  logic      [   PW-1:0] wr_ptr;
  logic      [   PW-1:0] hdr_ptr;
  logic      [   PW-1:0] rd_ptr;
  logic      [   PW-1:0] commit_ptr;

  logic                  beat_take;
  logic                  beat_sof;
  logic                  beat_eof;
  logic      [      2:0] beat_bytes;
  logic      [   PW-1:0] base_ptr;
  logic      [   PW-1:0] free_words;
  logic                  admit;

  logic                  half_full;
  logic      [     31:0] low_half;
  logic      [LEN_W-1:0] frame_bytes;
  logic      [LEN_W-1:0] next_bytes;
  gep_llid_t             frame_llid;
  logic                  seen_ready;

  // Ignore beats until core_ready and the first sof after it
  assign beat_take  = rx_valid_q && (seen_ready || rx_q.beat.sof);
  assign beat_sof   = beat_take && rx_q.beat.sof;
  assign beat_eof   = beat_take && rx_q.beat.eof;
  assign beat_bytes = keep_bytes(rx_q.beat.keep);

  // An open frame cut by a new sof is rewound before the new one is admitted
  assign base_ptr   = in_frame ? hdr_ptr : wr_ptr;
  assign free_words = DEPTH_WORDS - (base_ptr - rd_ptr);
  assign admit      = (free_words >= {1'b0, admit_words}) && (free_words >= PW'(2));
  assign next_bytes = (beat_sof ? '0 : frame_bytes) + LEN_W'(beat_bytes);

  // Pack beats into words

  logic           word_emit;
  word_t          word_out;
  logic  [PW-1:0] word_ptr;
  logic           word_room;
  logic           frame_active;
  logic           frame_overflow;

  assign frame_active = beat_sof ? admit : (in_frame && beat_take);
  assign word_ptr     = beat_sof ? base_ptr + PW'(1) : wr_ptr;
  assign word_room    = (word_ptr - rd_ptr) != DEPTH_WORDS;

  always_comb begin
    word_out = '0;
    if (!half_full || beat_sof) begin
      word_emit             = frame_active && rx_q.beat.eof;
      word_out.data         = {32'd0, rx_q.beat.data};
      word_out.tag.last     = 1'b1;
      word_out.tag.bytes_m1 = beat_bytes - 3'd1;
    end else begin
      word_emit             = frame_active;
      word_out.data         = {rx_q.beat.data, low_half};
      word_out.tag.last     = rx_q.beat.eof;
      word_out.tag.bytes_m1 = beat_bytes + 3'd3;
    end
  end

  assign frame_overflow = word_emit && !word_room;

  // Write queue, two pushes per cycle

  wr_entry_t [WQ_DEPTH-1:0] wq_mem;
  logic      [     WQ_AW:0] wq_wp;
  logic      [     WQ_AW:0] wq_rp;
  logic      [     WQ_AW:0] wq_count;
  logic                     wq_push_word;
  logic                     wq_push_hdr;
  wr_entry_t                wq_word_entry;
  wr_entry_t                wq_hdr_entry;
  logic                     wq_pop;
  wr_entry_t                wq_head;
  logic                     frame_good_end;

  assign wq_count       = wq_wp - wq_rp;
  assign wq_head        = wq_mem[wq_rp[WQ_AW-1:0]];
  assign wq_pop         = write_slot && (wq_count != '0);
  assign wq_push_word   = word_emit && word_room;
  assign frame_good_end = frame_active && beat_eof && !rx_q.beat.err && !frame_overflow;
  assign wq_push_hdr    = frame_good_end;

  always_comb begin
    wq_word_entry = '0;
    wq_word_entry.addr = word_ptr[AW-1:0];
    wq_word_entry.word = word_out;

    wq_hdr_entry = '0;
    wq_hdr_entry.addr = beat_sof ? base_ptr[AW-1:0] : hdr_ptr[AW-1:0];
    wq_hdr_entry.word.data = {32'd0, 1'b0, (beat_sof ? rx_q.llid : frame_llid), next_bytes};
    wq_hdr_entry.commit = 1'b1;
    wq_hdr_entry.commit_ptr = word_ptr + PW'(1);
  end

  // Write both entries into free places every cycle and let the pushes move the pointer alone,
  // which keeps the late admission result off the write enables. A header always follows the last
  // word of its frame.
  always_ff @(posedge clk) begin
    if (wq_count < (WQ_AW + 1)'(WQ_DEPTH)) wq_mem[wq_wp[WQ_AW-1:0]] <= wq_word_entry;
    if (wq_count < (WQ_AW + 1)'(WQ_DEPTH - 1))
      wq_mem[WQ_AW'(wq_wp[WQ_AW-1:0]+WQ_AW'(1))] <= wq_hdr_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wp <= '0;
      wq_rp <= '0;
    end else begin
      wq_wp <= wq_wp + (WQ_AW + 1)'(wq_push_word) + (WQ_AW + 1)'(wq_push_hdr);
      if (wq_pop) wq_rp <= wq_rp + 1'b1;
    end
  end

  // Frame state

  logic drop_event;
  logic [LEN_W-1:0] drop_bytes;
  gep_llid_t drop_llid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_ready  <= 1'b0;
      in_frame    <= 1'b0;
      in_drop     <= 1'b0;
      half_full   <= 1'b0;
      wr_ptr      <= '0;
      hdr_ptr     <= '0;
      frame_bytes <= '0;
      frame_llid  <= '0;
      low_half    <= '0;
      drop_event  <= 1'b0;
      drop_bytes  <= '0;
      drop_llid   <= '0;
    end else begin
      drop_event <= 1'b0;
      if (beat_sof) seen_ready <= 1'b1;

      if (beat_take && (beat_sof || in_frame || in_drop)) begin
        frame_bytes <= next_bytes;
        if (beat_sof) frame_llid <= rx_q.llid;
      end

      if (beat_sof) begin
        half_full <= 1'b0;
        if (admit) begin
          hdr_ptr  <= base_ptr;
          wr_ptr   <= base_ptr + PW'(1);
          in_frame <= 1'b1;
          in_drop  <= 1'b0;
        end else begin
          wr_ptr   <= base_ptr;
          in_frame <= 1'b0;
          in_drop  <= 1'b1;
        end
      end

      if (frame_active) begin
        if (frame_overflow) begin
          wr_ptr   <= beat_sof ? base_ptr : hdr_ptr;
          in_frame <= 1'b0;
          in_drop  <= !beat_eof;
        end else begin
          if (wq_push_word) wr_ptr <= word_ptr + PW'(1);
          if (!half_full || beat_sof) begin
            low_half  <= rx_q.beat.data;
            half_full <= !rx_q.beat.eof;
          end else begin
            half_full <= 1'b0;
          end
        end
      end

      // Commit through the queue or rewind on error
      if (frame_active && beat_eof && !frame_overflow) begin
        in_frame  <= 1'b0;
        half_full <= 1'b0;
        if (rx_q.beat.err) wr_ptr <= beat_sof ? base_ptr : hdr_ptr;
        else wr_ptr <= word_ptr + PW'(1);
      end

      // Count good frames that found no room
      if (beat_eof && !rx_q.beat.err && ((in_drop && !beat_sof) || (beat_sof && !admit) ||
                                            frame_overflow)) begin
        drop_event <= 1'b1;
        drop_bytes <= next_bytes;
        drop_llid  <= beat_sof ? rx_q.llid : frame_llid;
      end
      if (beat_eof && (in_drop || (beat_sof && !admit) || frame_overflow)) in_drop <= 1'b0;
    end
  end

  // Buffer RAM

  logic           ram_en;
  logic           ram_we;
  logic  [AW-1:0] ram_addr;
  word_t          ram_wdata;
  word_t          ram_rdata;
  logic           rd_issue;

  assign ram_en    = wq_pop || rd_issue;
  assign ram_we    = wq_pop;
  assign ram_addr  = wq_pop ? wq_head.addr : rd_ptr[AW-1:0];
  assign ram_wdata = wq_head.word;

  gep_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W),
      .MACRO(1'b0)
  ) u_data (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Read side

  word_t [RQ_DEPTH-1:0] rq_mem;
  logic  [     RQ_AW:0] rq_wp;
  logic  [     RQ_AW:0] rq_rp;
  logic  [     RQ_AW:0] rq_count;
  logic                 rq_pop;
  word_t                rq_head;
  logic                 read_pending;
  logic                 read_valid;
  word_t                read_word;
  logic  [         2:0] read_credit;

  assign rq_count    = rq_wp - rq_rp;
  assign rq_head     = rq_mem[rq_rp[RQ_AW-1:0]];
  assign read_credit = 3'(rq_count) + 3'(read_pending) + 3'(read_valid);
  assign rd_issue    = !write_slot && (rd_ptr != commit_ptr) && (read_credit < 3'(RQ_DEPTH));

  always_ff @(posedge clk) begin
    if (read_pending) read_word <= ram_rdata;
    if (read_valid) rq_mem[rq_wp[RQ_AW-1:0]] <= read_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr       <= '0;
      commit_ptr   <= '0;
      read_pending <= 1'b0;
      read_valid   <= 1'b0;
      rq_wp        <= '0;
      rq_rp        <= '0;
    end else begin
      read_pending <= rd_issue;
      read_valid   <= read_pending;
      if (rd_issue) rd_ptr <= rd_ptr + PW'(1);
      if (wq_pop && wq_head.commit) commit_ptr <= wq_head.commit_ptr;
      if (read_valid) rq_wp <= rq_wp + 1'b1;
      if (rq_pop) rq_rp <= rq_rp + 1'b1;
    end
  end

  // Unpack words into beats

  logic                  expect_hdr;
  logic                  second_half;
  gep_llid_t             cur_llid;
  logic      [LEN_W-1:0] cur_bytes;
  logic                  hdr_pop;
  logic                  src_valid;
  logic      [     31:0] src_data;
  logic      [      3:0] src_keep;
  logic                  src_last;
  logic                  src_take;
  logic      [      3:0] word_bytes;

  logic                  out_valid;
  logic      [     31:0] out_data;
  logic      [      3:0] out_keep;
  logic                  out_last;
  logic                  out_err;
  gep_llid_t             out_llid;
  logic      [LEN_W-1:0] out_bytes;
  logic                  out_null;
  logic                  out_free;

  assign word_bytes = 4'(rq_head.tag.bytes_m1) + 4'd1;
  assign hdr_pop    = expect_hdr && (rq_count != '0);
  assign out_free   = !out_valid || m_axis_tready;

  always_comb begin
    src_valid = !expect_hdr && (rq_count != '0);
    src_data  = second_half ? rq_head.data[63:32] : rq_head.data[31:0];
    src_keep  = 4'hf;
    src_last  = 1'b0;
    if (!second_half) begin
      if (rq_head.tag.last && (word_bytes <= 4'd4)) begin
        src_keep = keep_mask(word_bytes[2:0]);
        src_last = 1'b1;
      end
    end else if (rq_head.tag.last) begin
      src_keep = keep_mask(3'(word_bytes - 4'd4));
      src_last = 1'b1;
    end
  end

  assign src_take = src_valid && out_free && !null_pending && core_ready;
  assign rq_pop   = hdr_pop || (src_take && (second_half || src_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_hdr  <= 1'b1;
      second_half <= 1'b0;
      cur_llid    <= '0;
      cur_bytes   <= '0;
    end else begin
      if (hdr_pop) begin
        expect_hdr <= 1'b0;
        cur_llid   <= rq_head.data[LEN_W+:LLID_W];
        cur_bytes  <= rq_head.data[LEN_W-1:0];
      end
      if (src_take) begin
        second_half <= !second_half && !src_last;
        if (src_last) expect_hdr <= 1'b1;
      end
    end
  end

  // Egress register, null beat first after reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      null_pending <= 1'b1;
      out_valid    <= 1'b0;
      out_data     <= '0;
      out_keep     <= '0;
      out_last     <= 1'b0;
      out_err      <= 1'b0;
      out_llid     <= '0;
      out_bytes    <= '0;
      out_null     <= 1'b0;
    end else begin
      if (out_valid && m_axis_tready) out_valid <= 1'b0;
      if (null_pending && core_ready && !out_valid) begin
        null_pending <= 1'b0;
        out_valid    <= 1'b1;
        out_data     <= '0;
        out_keep     <= '0;
        out_last     <= 1'b1;
        out_err      <= 1'b1;
        out_llid     <= LLID_BCAST;
        out_null     <= 1'b1;
      end else if (src_take) begin
        out_valid <= 1'b1;
        out_data  <= src_data;
        out_keep  <= src_keep;
        out_last  <= src_last;
        out_err   <= 1'b0;
        out_llid  <= cur_llid;
        out_bytes <= cur_bytes;
        out_null  <= 1'b0;
      end
    end
  end

  assign m_axis_tvalid = out_valid;
  assign m_axis_tdata  = out_data;
  assign m_axis_tkeep  = out_keep;
  assign m_axis_tlast  = out_last;
  assign m_axis_tuser  = {out_err, out_llid};

  // Status

  logic delivered;

  assign delivered = out_valid && m_axis_tready && out_last && !out_null;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_words    <= '0;
      frames_waiting <= '0;
    end else begin
      level_words <= wr_ptr - rd_ptr;
      frames_waiting <= frames_waiting + FRAMES_W'(wq_pop && wq_head.commit) - FRAMES_W'(hdr_pop);
    end
  end

  // Counter events, drop before delivery when both are waiting

  logic                  deliver_pend;
  gep_llid_t             deliver_llid;
  logic      [LEN_W-1:0] deliver_bytes;
  logic                  drop_pend;
  gep_llid_t             drop_pend_llid;
  logic      [LEN_W-1:0] drop_pend_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt         <= '0;
      deliver_pend    <= 1'b0;
      deliver_llid    <= '0;
      deliver_bytes   <= '0;
      drop_pend       <= 1'b0;
      drop_pend_llid  <= '0;
      drop_pend_bytes <= '0;
    end else begin
      cnt_evt <= '0;
      if (drop_pend) begin
        cnt_evt <= '{
            valid: 1'b1,
            id: CNT_USQ_DROP,
            llid: drop_pend_llid,
            amount: drop_pend_bytes
        };
      end else if (deliver_pend) begin
        cnt_evt <= '{
            valid: 1'b1,
            id: CNT_USQ_DELIVERED,
            llid: deliver_llid,
            amount: deliver_bytes
        };
      end

      if (drop_event) begin
        drop_pend       <= 1'b1;
        drop_pend_llid  <= drop_llid;
        drop_pend_bytes <= drop_bytes;
      end else if (drop_pend) begin
        drop_pend <= 1'b0;
      end

      if (delivered) begin
        deliver_pend  <= 1'b1;
        deliver_llid  <= out_llid;
        deliver_bytes <= out_bytes;
      end else if (deliver_pend && !drop_pend) begin
        deliver_pend <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    wq_count + (WQ_AW + 1)'(wq_push_word) + (WQ_AW + 1)'(wq_push_hdr) <= (WQ_AW + 1)'(WQ_DEPTH));

  a_rq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rq_count <= (RQ_AW + 1)'(RQ_DEPTH));

  a_rq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rq_pop |-> rq_count != '0);

  a_read_behind_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (commit_ptr - rd_ptr) <= DEPTH_WORDS);

  a_write_within_space :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (wr_ptr - rd_ptr) <= DEPTH_WORDS);

  logic [52:0] axis_word;

  assign axis_word = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};

  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      axis_word
  ));

  a_no_valid_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |-> !m_axis_tvalid);

  a_header_after_word :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) wq_push_hdr |-> wq_push_word);

  a_drop_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) drop_event |-> !drop_pend);

  a_deliver_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) delivered |-> !deliver_pend || !drop_pend);
`endif

endmodule
