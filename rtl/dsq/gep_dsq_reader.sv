// Downstream buffer reader

module gep_dsq_reader
  import gep_pkg::*;
  import gep_dsq_pkg::*;
#(
    parameter type tx_beat_t = gep_tx_beat_t,
    parameter int unsigned WORDS_PER_CELL = CELL_WORDS,
    parameter int unsigned ADDR_W = BANK_AW
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,
    input logic phase,

    // Scheduler request
    input  gep_dsq_rd_req_t rd_req,
    input  logic            rd_req_valid,
    output logic            rd_req_ready,

    // Read start through the queue pipeline
    output logic      rstart_req,
    output logic      rstart_candidate,
    output gep_llid_t rstart_llid,
    input  logic      rstart_free,
    input  logic      rstart_rsp_valid,
    input  logic      rstart_rsp_frames,
    input  logic      rstart_rsp_follow,
    input  cell_t     rstart_rsp_cell,
    input  off_t      rstart_rsp_off,

    // Read end
    output logic      rend_req,
    output gep_llid_t rend_llid,
    output cell_t     rend_cell,
    output off_t      rend_off,
    output fbytes_t   rend_bytes,
    output cells_t    rend_cells,
    input  logic      rend_grant,
    input  logic      rend_rsp_valid,
    input  logic      rend_rsp_frames,
    input  logic      rend_rsp_follow,

    // Queue closes, which end a kept position
    input  gep_llid_msg_t closed,
    output logic          armed,

    // Head of a queue that went from no frames to one
    input  gep_llid_msg_t nonempty,
    input  cell_t         nonempty_cell,
    input  off_t          nonempty_off,
    output logic          fresh,
    output gep_llid_t     fresh_llid,
    output cell_t         fresh_cell,
    output off_t          fresh_off,

    // Reads started from a kept position or a fresh head
    output logic      resumed,
    output gep_llid_t resumed_llid,

    // Cell crossing and release
    output logic  xr_req,
    output cell_t xr_cell,
    input  logic  xr_valid,
    input  cell_t xr_next,
    output logic  free_valid,
    output cell_t free_cell,

    // Bank read port
    output logic               bank_re,
    output logic  [ADDR_W-1:0] bank_addr,
    input  word_t              bank_rdata,

    // Writer position and its last link
    input logic  hold_valid,
    input cell_t hold_from,
    input cell_t hold_to,
    input logic  pub_active,
    input cell_t pub_cell,
    input off_t  pub_off,

    // Frame beats
    output tx_beat_t rd_beat,
    output logic     rd_valid,
    input  logic     rd_ready,

    output logic      busy,
    output gep_llid_t busy_llid,

    // Beats of a closing queue still to leave
    input  gep_llid_t leave_llid,
    output logic      leaving
);

  localparam int unsigned WORD_AW = $clog2(WORDS_PER_CELL);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_AW = 3;
  // A cell crossing stops the reads for up to 7 cycles. Four words already in the output cover it,
  // and so do six words before it once three are on their way (reads flowing back to back).
  localparam int unsigned START_WORDS = 4;
  localparam int unsigned START_FLOWING = 3;
  localparam int unsigned START_AHEAD = 6;
  localparam int unsigned START_PACED = 2;

  typedef enum logic [2:0] {
    R_IDLE,
    R_WAIT,
    R_READ,
    R_XWAIT,
    R_END
  } rstate_e;

  typedef struct packed {
    logic  valid;
    cell_t cell_ptr;
    off_t  off;
  } inflight_t;

  rstate_e                state;
  gep_llid_t              llid;
  cell_t                  cell_ptr;
  off_t                   off;
  fbytes_t                frame_bytes;
  cells_t                 cells_freed;
  logic                   first_word;
  logic                   follow;
  cell_t                  end_cell;
  off_t                   end_off;

  inflight_t              read_s1;
  inflight_t              read_s2;
  word_t                  rdata_q;

  // Buffer words for the output

  out_word_t              out_mem      [OUT_DEPTH];
  logic      [OUT_AW-1:0] out_wptr;
  logic      [OUT_AW-1:0] out_rptr;
  logic      [  OUT_AW:0] out_count;
  logic                   out_push;
  out_word_t              out_in;
  logic                   out_pop;
  out_word_t              out_head;
  logic                   half;
  logic      [  OUT_AW:0] out_lasts;
  logic                   start_ok;
  logic                   start_shown;
  logic                   met_writer;
  logic                   armed_follow;
  logic                   fresh_follow;

  // Decode the returned word
  logic      [ TAG_W-1:0] tag;
  logic                   ret_last;
  logic                   ret_err;
  logic      [       3:0] ret_bytes;
  logic                   ret_valid;

  assign tag       = rdata_q[64+:TAG_W];
  assign ret_valid = read_s2.valid;
  assign ret_last  = tag[3] || (tag == TAG_TRUNC);
  assign ret_err   = (tag == TAG_TRUNC);
  assign ret_bytes = tag[3] ? 4'({1'b0, tag[2:0]} + 4'd1) : 4'd8;

  // Issue a word read
  logic  [OUT_AW+1:0] committed;
  logic               space_ok;
  logic               issue;
  logic               ending;
  logic               cross_ok;

  // Read from a kept position or a fresh head while idle, so that a resumed read issues in its
  // request cycle. Both positions and their issue checks are worked out from registers alone, and
  // the scheduler's request, which arrives late in the cycle, only picks one of them.
  cell_t              read_cell;
  off_t               read_off;
  logic               resume;
  logic               resume_kept;
  logic               resume_fresh;
  logic               kept_match;
  logic               fresh_match;
  logic               kept_linked;
  logic               kept_hold;
  logic               kept_waits;
  cell_t              kept_next;
  cell_t              kept_cell;
  off_t               kept_off;
  off_t               kept_off_next;
  logic               kept_issue;
  off_t               fresh_off_next;
  logic               fresh_issue;
  logic               read_issue;

  // Look up the next cell of the cell a read ended in, one cycle after the read end and before the
  // queue can be asked for again. The link may be made after the lookup, so every later link from
  // that cell seen in the writer's hold replaces the looked-up value. The value is used only once
  // the link is known to exist.
  logic               probe;
  logic               probe_s1;
  logic               probe_s2;
  logic               probe_hold;
  cell_t              probe_target;
  logic               next_valid;
  logic               next_seen;
  cell_t              next_from;
  cell_t              next_cell;

  assign probe_target = probe ? end_cell : next_from;
  assign probe_hold = hold_valid && (hold_from == probe_target);

  // Resume a kept position at the end of a cell in the cell linked to it. A crossing in R_READ would
  // cost a lookup, and for a frame still being written it would put the first read one or two
  // cycles behind the writer. While the writer still sits at the end of the kept cell, the next
  // cell is not linked yet, and the read waits for the link in R_READ.
  assign kept_hold = hold_valid && (hold_from == end_cell);
  assign kept_waits = pub_active && (pub_cell == end_cell) && (pub_off == off_t'(WORDS_PER_CELL)) && !kept_hold;
  assign kept_linked = (end_off == off_t'(WORDS_PER_CELL))
      && (kept_hold || (next_valid && (next_from == end_cell) && !kept_waits));
  assign kept_next = kept_hold ? hold_to : next_cell;
  assign kept_cell = kept_linked ? kept_next : end_cell;
  assign kept_off = kept_linked ? '0 : end_off;

  assign committed = (OUT_AW + 2)'(out_count) + (OUT_AW + 2)'(read_s1.valid) + (OUT_AW + 2)'(read_s2.valid);
  assign ending = ret_valid && ret_last;
  assign space_ok = committed < (OUT_AW + 2)'(OUT_DEPTH);

  // A word is written once the writer has moved past it. The first word of the
  // writer's newest cell counts as unwritten while the writer still sits at the
  // end of the cell before it.
  logic writer_linking;
  logic kept_at_writer;
  logic fresh_at_writer;
  logic reading_at_writer;

  assign writer_linking = hold_valid && (pub_off == off_t'(WORDS_PER_CELL)) && (hold_from == pub_cell);
  assign kept_at_writer = pub_active && (((pub_cell == kept_cell) && (pub_off == kept_off))
      || (writer_linking && (kept_cell == hold_to) && (kept_off == '0)));
  assign fresh_at_writer = pub_active && (((pub_cell == fresh_cell) && (pub_off == fresh_off))
      || (writer_linking && (fresh_cell == hold_to) && (fresh_off == '0)));
  assign reading_at_writer = (state == R_READ) && pub_active && (((pub_cell == cell_ptr) && (pub_off == off))
      || (writer_linking && (cell_ptr == hold_to) && (off == '0)));

  // Check each read position against the end of its cell, its bank and the writer
  assign read_issue = (state == R_READ) && (off != off_t'(WORDS_PER_CELL)) && (off[0] != phase)
      && !reading_at_writer && space_ok && !ending;
  assign kept_issue = (kept_off != off_t'(WORDS_PER_CELL)) && (kept_off[0] != phase) && !kept_at_writer
      && space_ok && !ending;
  assign fresh_issue = (fresh_off != off_t'(WORDS_PER_CELL)) && (fresh_off[0] != phase) && !fresh_at_writer
      && space_ok && !ending;
  assign kept_off_next = kept_issue ? kept_off + 1'b1 : kept_off;
  assign fresh_off_next = fresh_issue ? fresh_off + 1'b1 : fresh_off;

  assign cross_ok  = (state == R_READ) && (off == off_t'(WORDS_PER_CELL)) && !read_s1.valid && !read_s2.valid
      && !(pub_active && (pub_cell == cell_ptr) && (pub_off == off));

  // While the frame being read is still being written, a link from this cell
  // proves the frame goes on, so the reads in flight need not come back first
  logic cross_follow;

  assign cross_follow = (state == R_READ) && (off == off_t'(WORDS_PER_CELL)) && follow && pub_active
      && hold_valid && (hold_from == cell_ptr) && !ending;

  // Step into the linked cell with the read of the last word of a cell. A reader that trails the
  // writer has about one word in hand, and the extra cycle of a crossing at off 32 would drain it.
  logic cross_early;

  assign cross_early = read_issue && (off == off_t'(WORDS_PER_CELL - 1)) && follow && pub_active
      && hold_valid && (hold_from == cell_ptr);

  // Follow the writer's own link or the looked-up one without a RAM read
  logic  cross_hold;
  logic  cross_known;
  logic  cross_held;
  logic  cross_lookup;
  cell_t cross_next;

  assign cross_hold = hold_valid && (hold_from == cell_ptr);
  assign cross_known = cross_hold || (next_valid && (next_from == cell_ptr));
  assign cross_held = (cross_ok && cross_known) || cross_follow;
  assign cross_next = cross_hold ? hold_to : next_cell;
  assign cross_lookup = cross_ok && !cross_held;
  assign xr_req = cross_lookup || probe;
  assign xr_cell = probe ? end_cell : cell_ptr;

  // Start the next frame of the queue just read from the kept position, a queue that has just
  // gone non-empty from its fresh head, and send any other request to the queue pipeline
  logic request_open;

  assign kept_match = rd_req.llid == llid;
  assign fresh_match = rd_req.llid == fresh_llid;
  assign resume_kept = armed && kept_match;
  assign resume_fresh = fresh && fresh_match && !resume_kept;
  assign request_open = (state == R_IDLE) && rd_req_valid && core_ready;
  assign resume = request_open && (resume_kept || resume_fresh);
  assign resumed = resume;
  assign resumed_llid = rd_req.llid;
  assign rstart_candidate = (state == R_IDLE) && core_ready && !resume_kept && !resume_fresh;
  assign rstart_req = rstart_candidate && rd_req_valid;
  assign rstart_llid = rd_req.llid;

  // Build rd_req_ready from flat match terms rather than from resume, with core_ready at the last
  // gate. Synthesis otherwise shares the slower priority form with the registers, and core_ready
  // comes through a wide tree.
  logic rstart_taken;
  logic taken;

  assign rd_req_ready = core_ready && (state == R_IDLE) && rd_req_valid
      && ((armed && kept_match) || (fresh && fresh_match) || rstart_free);
  assign rstart_taken = rstart_req && rstart_free;
  assign taken = resume || rstart_taken;

  // Issue the first read of a resumed frame in its request cycle
  assign issue = read_issue || (resume && (resume_fresh ? fresh_issue : kept_issue));
  assign read_cell = (state == R_IDLE) ? (resume_fresh ? fresh_cell : kept_cell) : cell_ptr;
  assign read_off = (state == R_IDLE) ? (resume_fresh ? fresh_off : kept_off) : off;
  assign bank_re = issue;
  assign bank_addr = {read_cell, read_off[WORD_AW-1:1]};

  // Offer the read end in the cycle the last word returns, and hold it in R_END if it waits
  logic end_now;

  assign end_now = (state == R_READ) && ending;
  assign rend_req = (state == R_END) || end_now;
  assign rend_llid = llid;
  assign rend_cell = end_now ? read_s2.cell_ptr : end_cell;
  assign rend_off = end_now ? read_s2.off + 1'b1 : end_off;
  assign rend_bytes = end_now ? frame_bytes + fbytes_t'(ret_bytes) : frame_bytes;
  assign rend_cells = cells_freed;

  assign busy = (state != R_IDLE);
  assign busy_llid = llid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= R_IDLE;
      llid         <= '0;
      cell_ptr     <= '0;
      off          <= '0;
      frame_bytes  <= '0;
      cells_freed  <= '0;
      first_word   <= 1'b0;
      follow       <= 1'b0;
      end_cell     <= '0;
      end_off      <= '0;
      read_s1      <= '0;
      read_s2      <= '0;
      free_valid   <= 1'b0;
      free_cell    <= '0;
      met_writer   <= 1'b0;
      armed        <= 1'b0;
      armed_follow <= 1'b0;
      fresh        <= 1'b0;
      fresh_llid   <= '0;
      fresh_cell   <= '0;
      fresh_off    <= '0;
      fresh_follow <= 1'b0;
      probe        <= 1'b0;
      probe_s1     <= 1'b0;
      probe_s2     <= 1'b0;
      next_valid   <= 1'b0;
      next_seen    <= 1'b0;
      next_from    <= '0;
      next_cell    <= '0;
    end else begin
      free_valid <= 1'b0;
      if (reading_at_writer) met_writer <= 1'b1;

      // Track reads in flight, dropping those past the last word
      read_s1 <= '{valid: issue, cell_ptr: read_cell, off: read_off};
      read_s2 <= ending ? '0 : read_s1;
      if (issue) off <= off + 1'b1;

      if (ret_valid) begin
        first_word  <= 1'b0;
        frame_bytes <= frame_bytes + fbytes_t'(ret_bytes);
        if (ret_last) begin
          end_cell <= read_s2.cell_ptr;
          end_off  <= read_s2.off + 1'b1;
          state    <= rend_grant ? R_IDLE : R_END;
        end
      end

      case (state)
        R_IDLE: begin
          if (resume) begin
            frame_bytes <= '0;
            cells_freed <= cells_t'(resume_kept && kept_linked);
            if (resume_kept && kept_linked) begin
              free_valid <= 1'b1;
              free_cell  <= end_cell;
            end
            first_word  <= 1'b1;
            met_writer  <= 1'b0;
            follow      <= (resume_fresh ? fresh_follow : armed_follow) && pub_active;
            cell_ptr    <= resume_fresh ? fresh_cell : kept_cell;
            off         <= resume_fresh ? fresh_off_next : kept_off_next;
            state       <= R_READ;

            // Take the LLID from the matched position, not from the request, so that the enables
            // of llid stay off the rd_req_ready net. A kept position already holds its LLID.
            if (resume_fresh) llid <= fresh_llid;
          end else if (rstart_taken) begin
            llid  <= rd_req.llid;
            state <= R_WAIT;
          end
        end

        R_WAIT: begin
          frame_bytes <= '0;
          cells_freed <= '0;
          first_word  <= 1'b1;
          met_writer  <= 1'b0;
          if (rstart_rsp_valid) begin
            follow    <= rstart_rsp_follow;
            cell_ptr  <= rstart_rsp_cell;
            off   <= rstart_rsp_off;
            state <= rstart_rsp_frames ? R_READ : R_IDLE;
          end
        end

        R_READ: begin
          if (!pub_active) follow <= 1'b0;
          if (cross_held) begin
            free_valid  <= 1'b1;
            free_cell   <= cell_ptr;
            cells_freed <= cells_freed + 1'b1;
            cell_ptr    <= cross_next;
            off         <= '0;
          end else if (cross_early) begin
            free_valid  <= 1'b1;
            free_cell   <= cell_ptr;
            cells_freed <= cells_freed + 1'b1;
            cell_ptr    <= hold_to;
            off         <= '0;
          end else if (cross_ok) begin
            state <= R_XWAIT;
          end
        end

        R_XWAIT: begin
          if (xr_valid && !probe_s2) begin
            free_valid  <= 1'b1;
            free_cell   <= cell_ptr;
            cells_freed <= cells_freed + 1'b1;
            cell_ptr    <= xr_next;
            off         <= '0;
            state       <= R_READ;
          end
        end

        R_END: begin
          if (rend_grant) state <= R_IDLE;
        end

        default: state <= R_IDLE;
      endcase

      // Keep the queue's next frame position after a read that left frames behind
      if (taken) begin
        armed <= 1'b0;
      end else if (rend_rsp_valid && (state == R_IDLE)) begin
        armed        <= rend_rsp_frames;
        armed_follow <= rend_rsp_follow && pub_active;
      end else if (closed.valid && (closed.llid == llid)) begin
        armed <= 1'b0;
      end
      if (armed && !pub_active) armed_follow <= 1'b0;

      // Take the next cell of the cell a read ended in
      probe    <= end_now;
      probe_s1 <= probe;
      probe_s2 <= probe_s1;
      if (probe) begin
        next_valid <= 1'b0;
        next_seen  <= 1'b0;
        next_from  <= end_cell;
      end
      if (probe_hold) begin
        next_valid <= 1'b1;
        next_seen  <= 1'b1;
        next_cell  <= hold_to;
      end else if (probe_s2 && xr_valid && !next_seen) begin
        next_valid <= 1'b1;
        next_cell  <= xr_next;
      end

      // Keep the head of the newest queue to go non-empty until the reader or a close meets it.
      // It is taken one cycle after nonempty, with the writer's position, so that a read started
      // from it never runs ahead of the writer.
      if (!pub_active) fresh_follow <= 1'b0;
      if ((taken && fresh_match) || (closed.valid && closed.llid == fresh_llid))
        fresh <= 1'b0;
      if (nonempty.valid && !(busy && llid == nonempty.llid)
          && !(taken && rd_req.llid == nonempty.llid)) begin
        fresh        <= 1'b1;
        fresh_llid   <= nonempty.llid;
        fresh_cell   <= nonempty_cell;
        fresh_off    <= nonempty_off;
        fresh_follow <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    rdata_q <= bank_rdata;
  end

  // Split words into beats

  assign out_push = ret_valid;
  assign out_in = '{
          data: rdata_q[63:0],
          nbytes: ret_bytes,
          last: ret_last,
          err: ret_err,
          sof: first_word,
          llid: llid
      };
  assign out_head = out_mem[out_rptr];

  logic       two_beats;
  logic       final_beat;
  logic [3:0] beat_bytes;

  assign two_beats  = out_head.nbytes > 4'd4;
  assign final_beat = half || !two_beats;
  assign beat_bytes = half ? out_head.nbytes - 4'd4 : (two_beats ? 4'd4 : out_head.nbytes);

  // Hold back the first beat of a frame until a crossing cannot drain the output. A frame whose
  // reader has reached the writer starts with its second word on the way, because the writer
  // lands its words one and three cycles apart in turn as it waits for its bank.
  logic [OFF_W:0] words_ahead;
  logic           paced;

  assign words_ahead = (OFF_W + 1)'(committed) + (OFF_W + 1)'(off_t'(WORDS_PER_CELL) - off);
  assign paced = met_writer || reading_at_writer;
  assign start_ok = half || !out_head.sof || start_shown
      || (paced && (committed >= (OUT_AW + 2)'(START_PACED)))
      || (out_count >= (OUT_AW + 1)'(START_WORDS)) || (out_lasts != '0)
      || ((state == R_READ) && (committed >= (OUT_AW + 2)'(START_FLOWING))
          && (words_ahead >= (OFF_W + 1)'(START_AHEAD)));
  assign rd_valid = (out_count != '0) && start_ok;
  assign out_pop = rd_valid && rd_ready && final_beat;

  always_comb begin
    rd_beat           = '0;
    rd_beat.beat.data = half ? out_head.data[63:32] : out_head.data[31:0];
    rd_beat.beat.keep = (out_head.last && final_beat) ? keep_mask(beat_bytes) : 4'hf;
    rd_beat.beat.sof  = out_head.sof && !half;
    rd_beat.beat.eof  = out_head.last && final_beat;
    rd_beat.beat.err  = out_head.err && out_head.last && final_beat;
    rd_beat.llid      = out_head.llid;
  end

  always_ff @(posedge clk) begin
    if (out_push) out_mem[out_wptr] <= out_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wptr    <= '0;
      out_rptr    <= '0;
      out_count   <= '0;
      half        <= 1'b0;
      out_lasts   <= '0;
      start_shown <= 1'b0;
    end else begin
      if (out_push) out_wptr <= out_wptr + 1'b1;
      if (out_pop) out_rptr <= out_rptr + 1'b1;
      out_count <= out_count + (OUT_AW + 1)'(out_push) - (OUT_AW + 1)'(out_pop);
      out_lasts <= out_lasts + (OUT_AW + 1)'(out_push && out_in.last) - (OUT_AW + 1)'(out_pop && out_head.last);
      if (rd_valid && rd_ready) half <= !final_beat;

      // Keep an offered first beat valid until it is taken
      start_shown <= rd_valid && !rd_ready;
    end
  end

  // Look for words of the closing queue in the output. The result is registered to keep the scan
  // off the queue pipeline's select path, so it also counts the word pushed in this cycle and ends
  // one cycle after the queue's last beat is taken.
  logic [OUT_DEPTH-1:0] out_held;
  logic                 out_holds;
  logic [   OUT_AW-1:0] out_age   [OUT_DEPTH];

  always_comb begin
    for (int slot = 0; slot < OUT_DEPTH; slot++) begin
      out_age[slot] = OUT_AW'(slot) - out_rptr;
      out_held[slot] = ((OUT_AW + 1)'(out_age[slot]) < out_count) && (out_mem[slot].llid == leave_llid);
    end
  end

  assign out_holds = |out_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) leaving <= 1'b0;
    else leaving <= out_holds || (out_push && (llid == leave_llid));
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check that the leaving flag is clear only while no word of its queue is in the output, and
  // that it clears in the cycle after the last one leaves
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !leaving && $stable(
      leave_llid
  ) |-> !out_holds);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !out_holds && !(out_push && llid == leave_llid)
      |=> !leaving);

  // Check FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(out_push && !out_pop && out_count == (OUT_AW + 1)'(OUT_DEPTH)));

  // Check that offered beats hold
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_beat
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_lasts <= out_count);

  // Check the scheduler handshake
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rstart_req == ((state == R_IDLE) && rd_req_valid && core_ready && !resume));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_req_valid && !rd_req_ready && core_ready |=> rd_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_req_ready == taken);

  // Check that a crossing has every read back
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cross_lookup |-> !read_s1.valid && !read_s2.valid);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cross_follow |-> !(ret_valid && ret_last));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) xr_valid && !probe_s2 |-> state == R_XWAIT);

  // Check that a link lookup after a read end meets no crossing and no other lookup
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) probe |-> !cross_lookup && !probe_s1 && !probe_s2);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) probe_s2 |-> xr_valid);

  // Check that a kept position at a used-up cell knows its next cell once the writer has linked it
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) armed && (end_off == off_t'(WORDS_PER_CELL))
      && !kept_waits |-> kept_linked);

  // Check that a read never meets the writer or the other bank
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) issue |-> !(pub_active && (((pub_cell == read_cell)
      && (pub_off == read_off)) || (writer_linking && (read_cell == hold_to) && (read_off == '0)))));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) issue |-> read_off[0] != phase);

  // Check that a position is kept only while idle
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) armed |-> state == R_IDLE);

  // Check that reads stay inside a cell and a frame
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) issue |-> read_off < off_t'(WORDS_PER_CELL));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ret_valid |-> state == R_READ);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ret_valid |-> 32'(frame_bytes) + 32'(ret_bytes) <= MAX_FRAME_BYTES);
`endif

endmodule
