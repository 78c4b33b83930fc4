// Downstream buffer proof harness

module formal_dsq
  import gep_pkg::*;
  import gep_dsq_pkg::*;
(
    input logic clk,

    // Free inputs
    input logic [31:0] in_data,
    input logic [ 3:0] in_keep,
    input logic        in_last,
    input logic [ 1:0] in_dest,
    input logic        in_valid,
    input logic        ctl_valid,
    input logic        ctl_open,
    input logic [ 2:0] pick,
    input logic [ 1:0] req_dest,
    input logic        req_valid,
    input logic        out_ready
);

  localparam int unsigned LLIDS = 1;
  localparam int unsigned QUEUES = LLIDS + 1;
  localparam int unsigned CELL_COUNT = 4;
  localparam int unsigned WORDS_PER_CELL = 4;
  localparam int unsigned ADMIT_FREE_CELLS = 2;
  localparam int unsigned MAX_BEATS = 5;
  localparam gep_cfg_t CFG = gep_cfg_make(GEP_OLT, LLIDS);
  localparam int unsigned BCAST_Q = LLIDS;

  typedef logic [0:0] q_t;

  // Map a destination code to an LLID: one link, broadcast, two out of range
  function automatic gep_llid_t dest_llid(logic [1:0] dest);
    case (dest)
      2'd0: return 15'd0;
      2'd1: return LLID_BCAST;
      2'd2: return 15'd1;
      default: return 15'd2;
    endcase
  endfunction

  function automatic q_t queue_of(gep_llid_t llid);
    return (llid == LLID_BCAST) ? q_t'(BCAST_Q) : q_t'(llid);
  endfunction

  // Reset in the first cycle only
  logic rst_n;
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  // Register every unit's init_done once, as the top does
  logic core_ready;
  logic init_done;

  always_ff @(posedge clk) core_ready <= rst_n && init_done;

  initial core_ready = 1'b0;

  // Unit under proof

  logic             s_axis_tready;
  gep_xoff_evt_t    xoff_evt;
  gep_qctl_t        qctl;
  gep_llid_msg_t    flushed;
  gep_llid_msg_t    nonempty;
  gep_dsq_rd_req_t  rd_req;
  logic             rd_req_ready;
  gep_tx_beat_t     rd_beat;
  logic             rd_valid;
  gep_dsq_rd_done_t rd_done;
  gep_cfg_rsp_t     cfg_rsp;
  gep_cnt_evt_t     cnt_evt;

  assign qctl = '{valid: ctl_valid, llid: '0, open: ctl_open};
  assign rd_req.llid = dest_llid(req_dest);

  gep_dsq #(
      .CFG             (CFG),
      .CELL_COUNT      (CELL_COUNT),
      .WORDS_PER_CELL  (WORDS_PER_CELL),
      .ADMIT_FREE_CELLS(ADMIT_FREE_CELLS)
  ) u_dsq (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_ready   (core_ready),
      .init_done    (init_done),
      .cfg_req      ('0),
      .cfg_rsp      (cfg_rsp),
      .cnt_evt      (cnt_evt),
      .s_axis_tdata (in_data),
      .s_axis_tkeep (in_keep),
      .s_axis_tlast (in_last),
      .s_axis_tuser (dest_llid(in_dest)),
      .s_axis_tvalid(in_valid),
      .s_axis_tready(s_axis_tready),
      .xoff_evt     (xoff_evt),
      .qctl         (qctl),
      .flushed      (flushed),
      .nonempty     (nonempty),
      .rd_req       (rd_req),
      .rd_req_valid (req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_beat      (rd_beat),
      .rd_valid     (rd_valid),
      .rd_ready     (out_ready),
      .rd_done      (rd_done)
  );

  // Hold stalled beats and requests
  logic        in_stall;
  logic [38:0] in_held;
  logic        req_stall;
  logic [ 1:0] req_held;

  always_ff @(posedge clk) begin
    in_stall  <= rst_n && in_valid && !s_axis_tready;
    in_held   <= {in_data, in_keep, in_last, in_dest};
    req_stall <= rst_n && req_valid && !rd_req_ready;
    req_held  <= req_dest;
  end

  initial in_stall = 1'b0;
  initial req_stall = 1'b0;

  always_comb begin
    if (in_stall) assume (in_valid && ({in_data, in_keep, in_last, in_dest} == in_held));
    if (req_stall) assume (req_valid && (req_dest == req_held));
  end

  // Keep lanes contiguous and frames short, so that a frame needs at most one new cell
  logic [2:0] in_beats;
  logic       in_take;

  assign in_take = in_valid && s_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) in_beats <= '0;
    else if (in_take) in_beats <= in_last ? '0 : in_beats + 1'b1;
  end

  // Keep payload words narrow, which is enough to tell frames apart
  always_comb begin
    assume (in_data[31:4] == '0);
    assume (in_last ? (in_keep == 4'h1 || in_keep == 4'h3 || in_keep == 4'h7 || in_keep == 4'hf)
                    : (in_keep == 4'hf));
    assume (!(in_valid && !in_last && in_beats == 3'(MAX_BEATS - 1)));
  end

  // Open a queue only once its last close has flushed, close only an open queue
  typedef enum logic [1:0] {
    LINK_CLOSED,
    LINK_OPEN,
    LINK_CLOSING
  } link_e;

  link_e link_state;

  always_ff @(posedge clk) begin
    if (!rst_n) link_state <= LINK_CLOSED;
    else begin
      if (ctl_valid) link_state <= ctl_open ? LINK_OPEN : LINK_CLOSING;
      if (flushed.valid && flushed.llid == '0) link_state <= LINK_CLOSED;
    end
  end

  // Request reads of the link and broadcast queues only
  always_comb begin
    if (ctl_valid)
      assume (ctl_open ? (link_state == LINK_CLOSED) : (link_state == LINK_OPEN));
    assume (!req_dest[1]);
  end

  // Hold rd_ready high, except where beats are held at the read port
`ifndef CHECK_LEAVE
  always_comb assume (out_ready);
`endif

  // Pipeline stage 2 of the queue pipeline
  op_t    s2;
  entry_t base;
  q_t     s2_q;
  logic   s2_valid;

  assign s2       = u_dsq.u_pipe.s2_op;
  assign base     = u_dsq.u_pipe.base;
  assign s2_q     = q_t'(s2.qidx);
  assign s2_valid = rst_n && !s2.bad && (s2.kind != OP_NONE) && (s2.kind != OP_CFG);

  // Count the frames of every queue from the operations alone
  logic [3:0] shadow_frames[QUEUES];

  always_ff @(posedge clk) begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (!rst_n) shadow_frames[queue] <= '0;
      else if (s2_valid && s2_q == q_t'(queue)) begin
        if (u_dsq.u_pipe.admit_ok) shadow_frames[queue] <= shadow_frames[queue] + 1'b1;
        if (s2.kind == OP_REND) shadow_frames[queue] <= shadow_frames[queue] - 1'b1;
        if (s2.kind == OP_FLUSH) shadow_frames[queue] <= '0;
      end
    end
  end

`ifdef CHECK_COUNT
  // Frames counted by the pipeline match the count of admissions, reads and flushes
  always_ff @(posedge clk) begin
    if (s2_valid) assert (base.frames == FRAMES_W'(shadow_frames[s2_q]));
    if (s2_valid && s2.kind == OP_REND) assert (shadow_frames[s2_q] != '0);
  end
`endif

  // Number the frames offered after the reset discard, and remember one of them
  logic [2:0] pick_held;

  always_ff @(posedge clk) pick_held <= pick;

  always_comb begin
    if (rst_n) assume (pick == pick_held);
  end

  logic        axi_discard;
  logic        axi_in_frame;
  logic [ 3:0] axi_index;
  logic [15:0] pick_bytes;
  logic [31:0] pick_data;
  logic [ 1:0] pick_dest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_discard  <= 1'b1;
      axi_in_frame <= 1'b0;
      axi_index    <= '0;
      pick_bytes   <= '0;
    end else if (in_take) begin
      if (axi_discard) begin
        if (in_last) axi_discard <= 1'b0;
      end else begin
        axi_in_frame <= !in_last;
        if (in_last) axi_index <= axi_index + 1'b1;
        if (axi_index == 4'(pick)) begin
          pick_bytes <= pick_bytes + 16'(keep_bytes(in_keep));
          if (!axi_in_frame) begin
            pick_data <= in_data;
            pick_dest <= in_dest;
          end
        end
      end
    end
  end

  // Start a read through the queue pipeline, or resume the queue just read from its kept position
  // or a queue that has just gone non-empty from its head
  logic resumed;
  q_t   resumed_q;
  logic read_begins;
  q_t   read_q;

  assign resumed     = req_valid && rd_req_ready
      && ((u_dsq.rd_armed && (rd_req.llid == u_dsq.rd_busy_llid))
          || (u_dsq.rd_fresh && (rd_req.llid == u_dsq.rd_fresh_llid)));
  assign resumed_q   = queue_of(rd_req.llid);
  assign read_begins = (s2_valid && s2.kind == OP_RSTART && u_dsq.u_pipe.frames_left) || resumed;
  assign read_q      = resumed ? resumed_q : s2_q;

`ifdef CHECK_COUNT
  // A resumed read finds a frame in its queue and never meets a pipeline start
  always_ff @(posedge clk) begin
    if (rst_n && resumed) begin
      assert (shadow_frames[resumed_q] != '0);
      assert (!(s2_valid && s2.kind == OP_RSTART));
    end
  end
`endif

  // Follow the picked frame from its admission to its read or flush
  typedef enum logic [2:0] {
    PICK_WAIT,
    PICK_HELD,
    PICK_LEFT,
    PICK_FLUSHED,
    PICK_DROPPED
  } pick_e;

  pick_e       pick_state;
  q_t          pick_q;
  logic  [3:0] pick_pos;
  logic  [3:0] admit_index;
  logic  [3:0] reads;
  logic  [3:0] pick_read;
  logic        pick_reading;
  logic        pick_done_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_state    <= PICK_WAIT;
      pick_q        <= '0;
      pick_pos      <= '0;
      admit_index   <= '0;
      reads         <= '0;
      pick_read     <= '0;
      pick_reading  <= 1'b0;
      pick_done_due <= 1'b0;
    end else begin
      pick_done_due <= 1'b0;
      if (s2.kind == OP_ADMIT) begin
        admit_index <= admit_index + 1'b1;
        if (admit_index == 4'(pick)) begin
          pick_state <= u_dsq.u_pipe.admit_ok ? PICK_HELD : PICK_DROPPED;
          pick_q     <= s2_q;
          pick_pos   <= shadow_frames[s2_q] + 1'b1;
        end
      end
      // Reads run one at a time, so the picked frame is the read that starts at its turn
      if (read_begins && pick_state == PICK_HELD && read_q == pick_q && pick_pos == 4'd1) begin
        pick_reading <= 1'b1;
        pick_read    <= reads;
      end
      if (s2_valid && s2.kind == OP_REND) begin
        reads <= reads + 1'b1;
        if (pick_state == PICK_HELD && s2_q == pick_q) begin
          pick_pos <= pick_pos - 1'b1;
          if (pick_pos == 4'd1) begin
            pick_state    <= PICK_LEFT;
            pick_done_due <= 1'b1;
          end
        end
      end
      if (s2_valid && s2.kind == OP_FLUSH && pick_state == PICK_HELD && s2_q == pick_q)
        pick_state <= PICK_FLUSHED;
    end
  end

`ifdef CHECK_FRAME
  // The admission of the picked frame is for its own LLID
  always_ff @(posedge clk) begin
    if (rst_n && s2.kind == OP_ADMIT && admit_index == 4'(pick))
      assert (s2.llid == dest_llid(pick_dest));
  end

  // The picked frame leaves once, with its own length
  always_ff @(posedge clk) begin
    if (s2_valid && s2.kind == OP_REND && pick_state == PICK_HELD && s2_q == pick_q
        && pick_pos == 4'd1)
      assert (s2.fbytes == fbytes_t'(pick_bytes));
    if (rst_n && pick_done_due) assert (rd_done.valid && rd_done.bytes == pick_bytes);
    if (rst_n && pick_state == PICK_HELD)
      assert (pick_pos != '0 && pick_pos <= shadow_frames[pick_q]);
  end
`endif

  // Check the picked frame's beats on the way out
  logic [ 3:0] out_frames;
  logic        out_in_pick;
  logic [15:0] out_bytes;
  logic        out_take;
  logic [15:0] out_total;

  assign out_take  = rd_valid && out_ready;
  assign out_total = out_bytes + 16'(keep_bytes(rd_beat.beat.keep));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_frames  <= '0;
      out_in_pick <= 1'b0;
      out_bytes   <= '0;
    end else if (out_take) begin
      if (rd_beat.beat.eof) out_frames <= out_frames + 1'b1;
      if (rd_beat.beat.sof) out_bytes <= 16'(keep_bytes(rd_beat.beat.keep));
      else out_bytes <= out_total;
      if (rd_beat.beat.sof) out_in_pick <= pick_reading && (out_frames == pick_read);
      if (rd_beat.beat.eof) out_in_pick <= 1'b0;
    end
  end

`ifdef CHECK_BEAT
  always_ff @(posedge clk) begin
    if (rst_n && out_take && rd_beat.beat.sof && pick_reading && out_frames == pick_read)
      assert (rd_beat.beat.data == pick_data);
    if (rst_n && out_take && rd_beat.beat.eof && out_in_pick) assert (out_total == pick_bytes);
  end
`endif

  // No splice while the writer or the reader is inside a frame of the queue
  logic [QUEUES-1:0] writer_in;
  logic [QUEUES-1:0] reader_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_in <= '0;
      reader_in <= '0;
    end else begin
      if (resumed) reader_in[resumed_q] <= 1'b1;
      if (s2_valid) begin
        if (u_dsq.u_pipe.admit_ok) writer_in[s2_q] <= 1'b1;
        if (s2.kind == OP_WEND) writer_in[s2_q] <= 1'b0;
        if (s2.kind == OP_RSTART && u_dsq.u_pipe.frames_left) reader_in[s2_q] <= 1'b1;
        if (s2.kind == OP_REND) reader_in[s2_q] <= 1'b0;
      end
    end
  end

`ifdef CHECK_COUNT
  always_ff @(posedge clk) begin
    if (s2_valid && s2.kind == OP_FLUSH) assert (!writer_in[s2_q] && !reader_in[s2_q]);
  end
`endif

`ifdef CHECK_LEAVE
  // Find words of the flushed queue and of the flushed message's LLID in the reader's output
  logic       flush_meets;
  logic       flushed_meets;
  logic [2:0] out_age;

  always_comb begin
    flush_meets   = 1'b0;
    flushed_meets = 1'b0;
    for (int slot = 0; slot < 8; slot++) begin
      out_age = 3'(slot) - u_dsq.u_reader.out_rptr;
      if (4'(out_age) < u_dsq.u_reader.out_count) begin
        if (u_dsq.u_reader.out_mem[slot].llid == s2.llid) flush_meets = 1'b1;
        if (u_dsq.u_reader.out_mem[slot].llid == flushed.llid) flushed_meets = 1'b1;
      end
    end
  end

  // No flush inside a frame of the queue or while a word of it waits to leave, and no flushed
  // message while one waits
  always_ff @(posedge clk) begin
    if (s2_valid && s2.kind == OP_FLUSH) assert (!writer_in[s2_q] && !reader_in[s2_q] && !flush_meets);
    if (rst_n && flushed.valid) assert (!flushed_meets);
  end

  // Note a beat of LLID 0 held at the read port while its close waits
  logic close_held;

  always_ff @(posedge clk) begin
    if (!rst_n || link_state != LINK_CLOSING) close_held <= 1'b0;
    else if (rd_valid && !out_ready && rd_beat.llid == '0) close_held <= 1'b1;
  end
`endif

  // Own every cell: free, or held by one queue
  logic  [CELL_COUNT-1:0] owned;
  q_t                     owner       [CELL_COUNT];
  logic                   chain_rend;
  logic                   chain_flush;
  cell_t                  chain_cell;
  q_t                     chain_q;

  logic                   ing_take;
  logic                   pipe_take;
  cell_t                  take_cell;
  q_t                     take_q;

  assign ing_take  = u_dsq.ing_alloc_take;
  assign pipe_take = u_dsq.pipe_alloc_take;
  assign take_cell = u_dsq.alloc_cell;
  assign take_q    = pipe_take ? s2_q : queue_of(u_dsq.u_ingress.wr_llid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_rend  <= 1'b0;
      chain_flush <= 1'b0;
    end else begin
      chain_rend  <= u_dsq.u_pipe.ret_chain && s2.kind == OP_REND;
      chain_flush <= u_dsq.u_pipe.ret_chain && s2.kind == OP_FLUSH;
    end
    chain_cell <= s2.cell_ptr;
    chain_q    <= s2_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) owned <= '0;
    else begin
      for (int number = 0; number < CELL_COUNT; number++) begin
        if (chain_flush && owned[number] && owner[number] == chain_q) owned[number] <= 1'b0;
        if (chain_rend && chain_cell == cell_t'(number)) owned[number] <= 1'b0;
        if (u_dsq.rd_free_valid && u_dsq.rd_free_cell == cell_t'(number)) owned[number] <= 1'b0;
        if ((ing_take || pipe_take) && take_cell == cell_t'(number)) begin
          owned[number] <= 1'b1;
          owner[number] <= take_q;
        end
      end
    end
  end

  // Cells handed out are free, cells handed back are owned
  logic [3:0] owned_count;
  logic [3:0] flush_count;

  always_comb begin
    owned_count = '0;
    flush_count = '0;
    for (int number = 0; number < CELL_COUNT; number++) begin
      owned_count = owned_count + 4'(owned[number]);
      flush_count = flush_count + 4'(owned[number] && owner[number] == chain_q);
    end
  end

`ifdef CHECK_CELL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(ing_take && pipe_take));
      if (ing_take || pipe_take) assert (take_cell < cell_t'(CELL_COUNT) && !owned[take_cell[1:0]]);
      if (u_dsq.rd_free_valid) assert (owned[u_dsq.rd_free_cell[1:0]]);
      if (chain_rend) assert (owned[chain_cell[1:0]]);
      if (chain_flush) assert (cells_t'(flush_count) == u_dsq.chain_cells);
    end
  end

  // Free, returning and owned cells add up to the whole buffer
  always_ff @(posedge clk) begin
    if (rst_n && u_dsq.u_free.init_done)
      assert (32'(u_dsq.u_free.list_count) + 32'(u_dsq.u_free.pf_count)
              + 32'(u_dsq.u_free.pending_cells) + 32'(owned_count) == CELL_COUNT);
  end

  // No owned cell sits on the free list's ends or in the prefetch
  always_ff @(posedge clk) begin
    if (rst_n && u_dsq.u_free.init_done) begin
      if (u_dsq.u_free.list_count != '0) assert (!owned[u_dsq.u_free.list_tail[1:0]]);
      if (u_dsq.u_free.list_count != '0 && !u_dsq.u_free.pop_busy)
        assert (!owned[u_dsq.u_free.list_head[1:0]]);
      for (int slot = 0; slot < 4; slot++) begin
        if (3'(2'(slot - 32'(u_dsq.u_free.pf_rptr))) < u_dsq.u_free.pf_count)
          assert (!owned[u_dsq.u_free.pf_mem[slot][1:0]]);
      end
    end
  end
`endif

  // Follow a resumed read to its end
  logic resumed_reading;

  always_ff @(posedge clk) begin
    if (!rst_n) resumed_reading <= 1'b0;
    else if (resumed) resumed_reading <= 1'b1;
    else if (s2_valid && s2.kind == OP_REND) resumed_reading <= 1'b0;
  end

`ifdef REACH
  // Fail on a resumed read that crosses into a new cell, which the reach task expects
  always_ff @(posedge clk) begin
    if (rst_n) assert (!(resumed_reading && u_dsq.rd_free_valid));
  end
`elsif CHECK_LEAVE
  // Reach a flush that waited for a held beat, and its flushed message
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (s2_valid && s2.kind == OP_FLUSH && s2.llid == '0 && close_held);
      cover (flushed.valid && flushed.llid == '0 && close_held);
    end
  end
`else
  // Reach a read end and a flush
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (s2_valid && s2.kind == OP_REND && pick_state == PICK_HELD && s2_q == pick_q
             && pick_pos == 4'd1);
      cover (pick_state == PICK_FLUSHED);
      cover (chain_flush && flush_count != '0);
    end
  end
`endif

endmodule
