// Keystream contexts, engines and buffers

module gep_crypt_ks
  import gep_pkg::*;
  import gep_crypt_pkg::*;
#(
    parameter int unsigned START_LEAD = 7,  // allocation to the earliest start stamp
    parameter int unsigned NEXT_AFTER_NOW = 5,  // earliest start of a frame behind one in progress
    parameter int unsigned NEXT_AFTER_START = 21  // start to start of two frames
) (
    input logic clk,
    input logic rst_n,

    // Open a context, then give its contents two clocks later, and a clock
    // before that as early values
    input  logic       alloc,
    input  logic       alloc_started,
    output logic       alloc_ready,
    input  logic       fill,
    input  logic       fill_encrypt,
    input  logic       fill_blank,
    input  gep_block_t fill_key,
    input  gep_time_t  fill_iv,
    input  gep_llid_t  fill_llid,
    input  logic       fill_index,
    input  gep_block_t early_key,
    input  gep_time_t  early_iv,
    input  gep_llid_t  early_llid,
    input  logic       early_index,
    input  logic       cancel,
    input  logic       drop,

    // Frame progress at the datapath input
    input logic           start,
    input logic           finish,
    input gep_block_idx_t finish_blocks,

    // Keystream at the XOR stage
    input  logic       need,
    input  logic       pop_block,
    input  logic       release_ctx,
    output gep_block_t head_block,
    output logic       head_ready,

    // Context of the next frame to start
    output logic      next_valid,
    output logic      next_encrypt,
    output logic      next_blank,
    output gep_time_t next_iv,
    output logic      next_index,
    output gep_llid_t next_llid,
    output logic      idle
);

  localparam int unsigned CTXS = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned ENGINES = 3;
  localparam int unsigned SLOTS = 6;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned STAMP_W = 16;

  typedef logic [STAMP_W-1:0] stamp_t;
  typedef gep_block_idx_t block_idx_t;
  typedef logic [CTX_W-1:0] ctx_t;

  // Count clocks for deadlines
  stamp_t stamp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp <= '0;
    else stamp <= stamp + 1'b1;
  end

  // Hold the contexts in frame order
  logic       [CTXS-1:0] ctx_valid;
  logic       [CTXS-1:0] ctx_encrypt;
  logic       [CTXS-1:0] ctx_blank;
  logic       [CTXS-1:0] ctx_started;
  logic       [CTXS-1:0] ctx_finished;
  stamp_t                ctx_lead       [CTXS];
  stamp_t                ctx_lead_next  [CTXS];
  stamp_t                ctx_start_stamp[CTXS];
  stamp_t                ctx_start_next [CTXS];
  block_idx_t            ctx_issued     [CTXS];
  block_idx_t            ctx_popped     [CTXS];
  gep_block_t            ctx_key        [CTXS];
  gep_time_t             ctx_iv         [CTXS];
  gep_llid_t             ctx_llid       [CTXS];
  logic       [CTXS-1:0] ctx_index;

  ctx_t                  ctx_head;
  ctx_t                  ctx_tail;
  logic                  alloc_q;
  ctx_t                  ctx_alloc_q;
  ctx_t                  ctx_fill;
  ctx_t                  ctx_cancel;
  ctx_t                  ctx_start;
  ctx_t                  ctx_finish;
  ctx_t                  ctx_drop;
  ctx_t                  ctx_new;
  logic                  drop_near;

  // Drop the youngest context, whose slot a context opened in the same clock
  // takes over
  assign ctx_drop = ctx_tail - 1'b1;
  assign ctx_new = drop ? ctx_drop : ctx_tail;
  assign drop_near = drop && ((ctx_drop - ctx_head) < CTX_W'(2));

  assign alloc_ready = !ctx_valid[ctx_tail];
  assign idle = (ctx_valid == '0);

  // Find the oldest context not started and the oldest not finished
  always_comb begin
    ctx_start  = ctx_head;
    ctx_finish = ctx_head;
    for (int offset = CTXS - 1; offset >= 0; offset--) begin
      if (ctx_valid[ctx_head+CTX_W'(offset)] && !ctx_started[ctx_head+CTX_W'(offset)]) begin
        ctx_start = ctx_head + CTX_W'(offset);
      end
      if (ctx_valid[ctx_head+CTX_W'(offset)] && !ctx_finished[ctx_head+CTX_W'(offset)]) begin
        ctx_finish = ctx_head + CTX_W'(offset);
      end
    end
  end

  // Track the engines
  typedef struct packed {
    logic       valid;
    ctx_t       ctx;
    block_idx_t block;
  } tag_t;

  typedef struct packed {
    logic                       valid;
    logic [$clog2(ENGINES)-1:0] engine;
    ctx_t                       ctx;
    block_idx_t                 block;
  } issue_t;

  tag_t                     engine_tag     [ENGINES];
  logic       [ENGINES-1:0] engine_busy;
  logic       [ENGINES-1:0] engine_final;
  logic       [        1:0] engine_preload [ENGINES];
  logic       [ENGINES-1:0] engine_load;
  logic       [ENGINES-1:0] engine_kill;
  gep_block_t               engine_result  [ENGINES];
  issue_t                   issue_q;
  gep_block_t [        1:0] first_state;
  gep_block_t [        1:0] first_key;
  logic                     issue_early;
  logic                     load_go;
  logic                     load_from_fill;

  // Load the engine chosen a clock earlier, which holds the block and key
  // from that clock. A block whose context stops in the same clock is loaded
  // anyway without a tag and stopped in the next clock, which keeps the stop
  // off the path into the first round.
  logic                     load_doomed;

  assign load_from_fill = fill && (issue_q.ctx == ctx_fill);
  assign load_go = issue_q.valid && (!load_from_fill || fill_encrypt);
  assign load_doomed = (finish && (issue_q.ctx == ctx_finish) && (issue_q.block >= finish_blocks)) ||
      (cancel && (issue_q.ctx == ctx_cancel)) || (release_ctx && (issue_q.ctx == ctx_head)) ||
      (drop && (issue_q.ctx == ctx_drop));

  // Stop the blocks that a finished frame does not need, and every block of
  // a cancelled context
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_load[engine] = load_go && (issue_q.engine == engine[$clog2(ENGINES)-1:0]);
      engine_kill[engine] = (engine_busy[engine] && !engine_tag[engine].valid) ||
          (engine_tag[engine].valid &&
           ((finish && (engine_tag[engine].ctx == ctx_finish) &&
             (engine_tag[engine].block >= finish_blocks)) ||
            (cancel && (engine_tag[engine].ctx == ctx_cancel)) ||
            (release_ctx && (engine_tag[engine].ctx == ctx_head)) ||
            (drop && (engine_tag[engine].ctx == ctx_drop))));
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    gep_crypt_engine u_engine (
        .clk        (clk),
        .rst_n      (rst_n),
        .preload    (engine_preload[engine]),
        .load       (engine_load[engine]),
        .kill       (engine_kill[engine]),
        .first_state(first_state),
        .first_key  (first_key),
        .busy       (engine_busy[engine]),
        .final_round(engine_final[engine]),
        .result     (engine_result[engine])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        engine_tag[engine] <= '0;
      end else if (engine_load[engine]) begin
        engine_tag[engine] <= '{valid: !load_doomed, ctx: issue_q.ctx, block: issue_q.block};
      end else if (engine_kill[engine] || engine_final[engine]) begin
        engine_tag[engine] <= '0;
      end
    end
  end

  // Write each finished block into the bank of its context a clock after its
  // last round. Blocks finish in issue order, at most one a clock, because
  // every engine takes ten clocks. A block stopped in its last round is still
  // written, which keeps the stop off the write path. The bank has room for
  // it, and it is never read.
  logic       [       1:0] bank_write;
  gep_block_t              done_block;
  logic                    done_valid;
  logic                    done_bank;
  gep_block_t              done_block_q;
  logic                    done_valid_q;
  logic                    done_bank_q;
  gep_block_t              bank_data    [2] [SLOTS];
  logic       [SLOT_W-1:0] bank_wr      [2];
  logic       [SLOT_W-1:0] bank_rd      [2];
  logic       [SLOT_W-1:0] bank_count   [2];

  always_comb begin
    done_valid = 1'b0;
    done_bank  = 1'b0;
    done_block = engine_result[0];
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (engine_final[engine] && engine_tag[engine].valid) begin
        done_valid = 1'b1;
        done_bank  = engine_tag[engine].ctx[0];
        done_block = engine_result[engine];
      end
    end
    bank_write = '0;
    if (done_valid_q) bank_write[done_bank_q] = 1'b1;
  end

  function automatic logic [SLOT_W-1:0] slot_next(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  logic [1:0] bank_pop;
  logic [1:0] bank_clear;

  always_comb begin
    bank_pop   = '0;
    bank_clear = '0;
    if (pop_block) bank_pop[ctx_head[0]] = 1'b1;
    if (release_ctx) bank_clear[ctx_head[0]] = 1'b1;

    // Clear the bank of a dropped context only while it issues into one
    if (drop_near) bank_clear[ctx_drop[0]] = 1'b1;
  end

  // Register the finished block, unless its bank is cleared meanwhile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_bank_q  <= 1'b0;
    end else begin
      done_valid_q <= done_valid && !bank_clear[done_bank];
      done_bank_q  <= done_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) done_block_q <= done_block;
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_wr[bank]    <= '0;
        bank_rd[bank]    <= '0;
        bank_count[bank] <= '0;
      end else if (bank_clear[bank]) begin
        bank_wr[bank]    <= '0;
        bank_rd[bank]    <= '0;
        bank_count[bank] <= '0;
      end else begin
        if (bank_write[bank]) bank_wr[bank] <= slot_next(bank_wr[bank]);
        if (bank_pop[bank]) bank_rd[bank] <= slot_next(bank_rd[bank]);
        bank_count[bank] <= bank_count[bank] + SLOT_W'(bank_write[bank]) - SLOT_W'(bank_pop[bank]);
      end
    end

    // Decode the slot, because the pointer can also name two slots that do
    // not exist
    always_ff @(posedge clk) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (bank_write[bank] && (bank_wr[bank] == SLOT_W'(slot))) begin
          bank_data[bank][slot] <= done_block_q;
        end
      end
    end
  end

  // Read the head bank. An empty bank passes the block that is written into
  // it in this clock, so a block issued in clock L serves from L + 11 as if
  // the engine wrote its bank directly.
  gep_block_t stored_block;
  logic       head_stored;

  always_comb begin
    stored_block = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (bank_rd[ctx_head[0]] == SLOT_W'(slot)) stored_block = bank_data[ctx_head[0]][slot];
    end
  end

  assign head_stored  = (bank_count[ctx_head[0]] != '0);
  assign head_block   = head_stored ? stored_block : done_block_q;
  assign head_ready   = head_stored || bank_write[ctx_head[0]];
  assign next_valid   = ctx_valid[ctx_start] && !ctx_started[ctx_start];
  assign next_encrypt = ctx_encrypt[ctx_start];
  assign next_blank   = ctx_blank[ctx_start];
  assign next_iv      = ctx_iv[ctx_start];
  assign next_index   = ctx_index[ctx_start];
  assign next_llid    = ctx_llid[ctx_start];

  // Bound the start of a frame not yet started, from its allocation, the
  // clock and the frame ahead of it. Every sum with a constant is kept in a
  // register of its own, so only comparisons remain on the path.
  function automatic stamp_t later(stamp_t left, stamp_t right);
    stamp_t difference;
    difference = right - left;
    return difference[STAMP_W-1] ? left : right;
  endfunction

  stamp_t stamp_soon;
  stamp_t stamp_behind;
  stamp_t stamp_soon_next;
  stamp_t stamp_lead;

  // The bounds are registered for use in the next clock, so each stamp runs
  // one clock ahead of its name
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_soon      <= STAMP_W'(2);
      stamp_behind    <= STAMP_W'(1 + NEXT_AFTER_NOW);
      stamp_soon_next <= STAMP_W'(2 + NEXT_AFTER_START);
      stamp_lead      <= STAMP_W'(START_LEAD);
    end else begin
      stamp_soon      <= stamp_soon + 1'b1;
      stamp_behind    <= stamp_behind + 1'b1;
      stamp_soon_next <= stamp_soon_next + 1'b1;
      stamp_lead      <= stamp_lead + 1'b1;
    end
  end

  stamp_t     bound_head;
  stamp_t     bound_head_next;
  stamp_t     bound_second;
  stamp_t     lead_second;
  stamp_t     bound_head_q;
  stamp_t     bound_second_q;
  logic       release_q;
  ctx_t       cand_ctx             [2];
  logic       cand_ok              [2];
  block_idx_t cand_issued          [2];
  stamp_t     deadline_gap;
  stamp_t     gap_second_issued;
  stamp_t     gap_head_issued;
  logic       prefer_plain;
  logic       prefer_second_issued;
  logic       prefer_head_issued;
  logic       issued_second;
  logic       issued_head;
  logic       prefer_second;
  logic       issue_go;
  ctx_t       issue_ctx;
  logic       pick_second;

  assign cand_ctx[0] = ctx_head;
  assign cand_ctx[1] = ctx_head + 1'b1;

  // Judge every context in parallel and let the head pick only among the
  // results, which keeps the room sums off the head's path to the engines
  logic [CTXS-1:0] ctx_ready;

  always_comb begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      ctx_ready[ctx] = ctx_valid[ctx] && ctx_encrypt[ctx] && !ctx_finished[ctx] &&
          (ctx_issued[ctx] - ctx_popped[ctx] < $bits(gep_block_idx_t)'(SLOTS)) &&
          (ctx_issued[ctx] != '1) && !(cancel && (ctx_cancel == CTX_W'(ctx))) &&
          !(fill && !fill_encrypt && (ctx_fill == CTX_W'(ctx))) &&
          !(release_ctx && (ctx_head == CTX_W'(ctx))) && !(drop && (ctx_drop == CTX_W'(ctx))) &&
          !(finish && (ctx_finish == CTX_W'(ctx)));
    end
  end

  always_comb begin
    // Head context
    if (ctx_started[cand_ctx[0]]) begin
      bound_head      = ctx_start_stamp[cand_ctx[0]];
      bound_head_next = ctx_start_next[cand_ctx[0]];
    end else begin
      bound_head      = later(ctx_lead[cand_ctx[0]], stamp_soon);
      bound_head_next = later(ctx_lead_next[cand_ctx[0]], stamp_soon_next);
    end

    // Context behind it, which waits for the head frame when it is not
    // finished. An empty slot is bounded as if it opened in this clock,
    // because its bound is used in the two clocks after it opens.
    lead_second = ctx_valid[cand_ctx[1]] ? ctx_lead[cand_ctx[1]] : stamp_lead;
    if (ctx_valid[cand_ctx[1]] && ctx_started[cand_ctx[1]]) begin
      bound_second = ctx_start_stamp[cand_ctx[1]];
    end else if (!ctx_finished[cand_ctx[0]] && ctx_valid[cand_ctx[0]]) begin
      bound_second = later(later(lead_second, stamp_behind), bound_head_next);
    end else begin
      bound_second = later(lead_second, stamp_soon);
    end

    // Compare with and without the block issued in this clock, which is
    // chosen only after the comparison
    for (int cand = 0; cand < 2; cand++) cand_issued[cand] = ctx_issued[cand_ctx[cand]];
    deadline_gap = (bound_second_q + STAMP_W'({cand_issued[1], 2'b00})) -
        (bound_head_q + STAMP_W'({cand_issued[0], 2'b00}));
    gap_second_issued = (bound_second_q + STAMP_W'({cand_issued[1], 2'b00}) + STAMP_W'(4)) -
        (bound_head_q + STAMP_W'({cand_issued[0], 2'b00}));
    gap_head_issued = (bound_second_q + STAMP_W'({cand_issued[1], 2'b00})) -
        (bound_head_q + STAMP_W'({cand_issued[0], 2'b00}) + STAMP_W'(4));

    for (int cand = 0; cand < 2; cand++) cand_ok[cand] = ctx_ready[cand_ctx[cand]];
  end

  // Serve a frame in progress ahead of the frame behind it while it has room.
  // The frame behind cannot start before this one ends, and the end stops the
  // blocks beyond it and frees their engines a clock later. Comparing
  // deadlines here would let a context opened behind a frame in progress, as
  // after a late cancel, take the engines while the bank of the frame in
  // progress runs low.
  logic head_running;

  assign head_running = ctx_valid[ctx_head] && ctx_started[ctx_head] && !ctx_finished[ctx_head];

  // Bound the starts in one clock and compare the deadlines in the next, a
  // clock ahead of their use, which keeps both off the issue path. For two
  // clocks after a release or a drop the head is preferred, because the
  // candidates have changed.
  always_ff @(posedge clk) begin
    bound_head_q   <= bound_head;
    bound_second_q <= bound_second;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q            <= 1'b0;
      prefer_plain         <= 1'b0;
      prefer_second_issued <= 1'b0;
      prefer_head_issued   <= 1'b0;
      issued_second        <= 1'b0;
      issued_head          <= 1'b0;
    end else begin
      release_q            <= release_ctx || drop;
      prefer_plain         <= deadline_gap[STAMP_W-1] && !release_ctx && !drop && !release_q &&
          !head_running;
      prefer_second_issued <= gap_second_issued[STAMP_W-1] && !release_ctx && !drop && !release_q &&
          !head_running;
      prefer_head_issued   <= gap_head_issued[STAMP_W-1] && !release_ctx && !drop && !release_q &&
          !head_running;
      issued_second        <= issue_go && pick_second;
      issued_head          <= issue_go && !pick_second;
    end
  end

  assign prefer_second = issued_second ? prefer_second_issued :
      (issued_head ? prefer_head_issued : prefer_plain);

  // Pick the earlier deadline, the head on a tie
  logic [$clog2(ENGINES)-1:0] free_engine;
  logic                       engine_free;

  assign pick_second = cand_ok[1] && (!cand_ok[0] || prefer_second);
  assign issue_ctx = pick_second ? cand_ctx[1] : cand_ctx[0];
  assign issue_go = (cand_ok[0] || cand_ok[1]) && engine_free;

  always_comb begin
    engine_free = 1'b0;
    free_engine = '0;
    for (int engine = ENGINES - 1; engine >= 0; engine--) begin
      if ((!engine_busy[engine] && !engine_load[engine]) || engine_final[engine] ||
          engine_kill[engine]) begin
        engine_free = 1'b1;
        free_engine = engine[$clog2(ENGINES)-1:0];
      end
    end
  end

  // Lay out a counter block
  function automatic gep_block_t counter_block(gep_time_t iv, gep_llid_t llid, logic index,
                                               block_idx_t block);
    return {iv, 1'b0, llid, 7'd0, index, 56'd0, 16'(block)};
  endfunction

  // Form the block of both candidates and add their keys, from the early
  // values for a context that fills in the next clock and from the fill port
  // for one that fills in this clock. This runs beside the pick, which then
  // only chooses between the two at the engine's register. A cancelled
  // announcement stops the fill that the early values stand for, and the
  // load is then doomed.
  gep_block_t cand_key  [2];
  gep_time_t  cand_iv   [2];
  gep_llid_t  cand_llid [2];
  logic       cand_index[2];
  gep_block_t cand_block[2];

  always_comb begin
    for (int cand = 0; cand < 2; cand++) begin
      if (alloc_q && (cand_ctx[cand] == ctx_alloc_q)) begin
        cand_key[cand]   = early_key;
        cand_iv[cand]    = early_iv;
        cand_llid[cand]  = early_llid;
        cand_index[cand] = early_index;
      end else if (fill && (cand_ctx[cand] == ctx_fill)) begin
        cand_key[cand]   = fill_key;
        cand_iv[cand]    = fill_iv;
        cand_llid[cand]  = fill_llid;
        cand_index[cand] = fill_index;
      end else begin
        cand_key[cand]   = ctx_key[cand_ctx[cand]];
        cand_iv[cand]    = ctx_iv[cand_ctx[cand]];
        cand_llid[cand]  = ctx_llid[cand_ctx[cand]];
        cand_index[cand] = ctx_index[cand_ctx[cand]];
      end
      cand_block[cand] = counter_block(cand_iv[cand], cand_llid[cand], cand_index[cand],
                                       ctx_issued[cand_ctx[cand]]);
    end
  end

  always_comb begin
    for (int cand = 0; cand < 2; cand++) begin
      first_state[cand] = cand_block[cand] ^ cand_key[cand];
      first_key[cand]   = cand_key[cand];
    end
  end

  assign issue_early = alloc_q && (issue_ctx == ctx_alloc_q);

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_preload[engine][0] = issue_go && !pick_second &&
          (free_engine == engine[$clog2(ENGINES)-1:0]);
      engine_preload[engine][1] = issue_go && pick_second &&
          (free_engine == engine[$clog2(ENGINES)-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else begin
      issue_q.valid  <= issue_go;
      issue_q.engine <= free_engine;
      issue_q.ctx    <= issue_ctx;
      issue_q.block  <= ctx_issued[issue_ctx];
    end
  end

  // Update the contexts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid    <= '0;
      ctx_encrypt  <= '0;
      ctx_blank    <= '0;
      ctx_started  <= '0;
      ctx_finished <= '0;
      ctx_head     <= '0;
      ctx_tail     <= '0;
      alloc_q      <= 1'b0;
      ctx_alloc_q  <= '0;
      ctx_fill     <= '0;
      ctx_cancel   <= '0;
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        ctx_issued[ctx] <= '0;
        ctx_popped[ctx] <= '0;
      end
    end else begin
      if (drop) begin
        ctx_valid[ctx_drop] <= 1'b0;
        ctx_tail            <= ctx_drop;
      end
      if (alloc) begin
        ctx_valid[ctx_new]    <= 1'b1;
        ctx_encrypt[ctx_new]  <= 1'b1;
        ctx_blank[ctx_new]    <= 1'b0;
        ctx_started[ctx_new]  <= alloc_started;
        ctx_finished[ctx_new] <= 1'b0;
        ctx_issued[ctx_new]   <= '0;
        ctx_popped[ctx_new]   <= '0;
        ctx_tail              <= ctx_new + 1'b1;
      end
      alloc_q     <= alloc;
      ctx_alloc_q <= ctx_new;
      ctx_fill    <= ctx_alloc_q;
      if (fill) begin
        ctx_encrypt[ctx_fill] <= fill_encrypt;
        ctx_blank[ctx_fill]   <= fill_blank;
        ctx_cancel            <= ctx_fill;
        if (!fill_encrypt) ctx_issued[ctx_fill] <= '0;
      end
      if (cancel) begin
        ctx_encrypt[ctx_cancel] <= 1'b0;
        ctx_blank[ctx_cancel]   <= 1'b1;
        ctx_issued[ctx_cancel]  <= '0;
      end
      if (issue_go) ctx_issued[issue_ctx] <= ctx_issued[issue_ctx] + 1'b1;
      if (start) ctx_started[ctx_start] <= 1'b1;
      if (finish) begin
        ctx_finished[ctx_finish] <= 1'b1;
        if (ctx_issued[ctx_finish] > finish_blocks) ctx_issued[ctx_finish] <= finish_blocks;
      end
      if (pop_block) ctx_popped[ctx_head] <= ctx_popped[ctx_head] + 1'b1;
      if (release_ctx) begin
        ctx_valid[ctx_head] <= 1'b0;
        ctx_head            <= ctx_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      ctx_lead[ctx_new]        <= stamp + STAMP_W'(START_LEAD);
      ctx_lead_next[ctx_new]   <= stamp + STAMP_W'(START_LEAD + NEXT_AFTER_START);
      ctx_start_stamp[ctx_new] <= stamp;
      ctx_start_next[ctx_new]  <= stamp + STAMP_W'(NEXT_AFTER_START);
    end
    if (fill) begin
      ctx_key[ctx_fill]   <= fill_key;
      ctx_iv[ctx_fill]    <= fill_iv;
      ctx_llid[ctx_fill]  <= fill_llid;
      ctx_index[ctx_fill] <= fill_index;
    end
    if (start) begin
      ctx_start_stamp[ctx_start] <= stamp;
      ctx_start_next[ctx_start]  <= stamp + STAMP_W'(NEXT_AFTER_START);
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

  a_keystream_never_late :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) need |-> head_ready);

  a_context_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) alloc |-> alloc_ready);

  a_fill_follows_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) fill |-> $past(alloc, 2));

  a_drop_not_started :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    drop |-> ctx_valid[ctx_drop] && !ctx_started[ctx_drop] && !(start && (ctx_start == ctx_drop)));

  // Every frame closes before the next one starts, so contexts stay in step
  a_one_frame_open :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(
      ctx_valid & ctx_started & ~ctx_finished
  ));

  a_cancel_follows_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cancel |-> $past(fill));

  a_start_has_context :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    start |-> ctx_valid[ctx_start] && !ctx_started[ctx_start]);

  a_finish_has_context :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    finish |-> ctx_valid[ctx_finish] && ctx_started[ctx_finish] && !ctx_finished[ctx_finish]);

  a_release_when_finished :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    release_ctx |-> ctx_valid[ctx_head] && ctx_finished[ctx_head]);

  a_pop_stored :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pop_block |-> head_ready);

  a_bank_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    bank_count[0] <= SLOT_W'(SLOTS) && bank_count[1] <= SLOT_W'(SLOTS));

  a_bank_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    bank_rd[0] < SLOT_W'(SLOTS) && bank_rd[1] < SLOT_W'(SLOTS) &&
    bank_wr[0] < SLOT_W'(SLOTS) && bank_wr[1] < SLOT_W'(SLOTS));

  a_early_fill_unused :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) engine_load != '0 && $past(
      issue_early
  ) && !fill |-> load_doomed);

  a_early_key_matches :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) fill |-> fill_key == $past(
      early_key
  ));

  a_early_fields_match :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fill |-> {fill_iv, fill_llid, fill_index} == $past(
      {early_iv, early_llid, early_index}
  ));

  // Free the engines and the bank of a dropped context in the clock of the drop.
  // Only the two oldest contexts issue, so a younger one has nothing to free.
  logic               dropped;
  logic               dropped_near;
  ctx_t               dropped_ctx;
  logic [ENGINES-1:0] dropped_in_engine;
  logic               far_issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped      <= 1'b0;
      dropped_near <= 1'b0;
      dropped_ctx  <= '0;
    end else begin
      dropped      <= drop;
      dropped_near <= drop_near;
      dropped_ctx  <= ctx_drop;
    end
  end

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      dropped_in_engine[engine] = engine_tag[engine].valid && (engine_tag[engine].ctx == dropped_ctx);
    end
    far_issued = 1'b0;
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      if (ctx_valid[ctx] && ((CTX_W'(ctx) - ctx_head) >= CTX_W'(2)) && (ctx_issued[ctx] != '0)) begin
        far_issued = 1'b1;
      end
    end
  end

  a_drop_frees_engines :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    dropped |-> dropped_in_engine == '0);

  a_drop_frees_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    dropped && dropped_near |-> bank_count[dropped_ctx[0]] == '0 &&
      !(done_valid_q && (done_bank_q == dropped_ctx[0])));

  a_far_context_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !far_issued);

  a_one_block_done :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(
      engine_final & {engine_tag[2].valid, engine_tag[1].valid, engine_tag[0].valid}
  ));
`endif

endmodule
