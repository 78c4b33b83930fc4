// Queue pipeline of the downstream buffer

module gep_dsq_queue
  import gep_pkg::*;
  import gep_dsq_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter int unsigned ADMIT_FREE_CELLS = ADMIT_CELLS
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_busy,

    // Queue open and close
    input  gep_qctl_t     qctl,
    output gep_llid_msg_t flushed,
    output gep_llid_msg_t closed,

    // Writer
    input  logic      admit_req,
    input  gep_llid_t admit_llid,
    output logic      admit_grant,
    output logic      admit_rsp_valid,
    output logic      admit_rsp_ok,
    output cell_t     admit_rsp_cell,
    output off_t      admit_rsp_off,
    input  logic      wend_valid,
    input  gep_llid_t wend_llid,
    input  cell_t     wend_cell,
    input  off_t      wend_off,
    input  fbytes_t   wend_bytes,
    input  cells_t    wend_cells,
    input  logic      ing_busy,
    input  gep_llid_t ing_busy_llid,

    // Reader
    input  logic      rstart_req,
    input  logic      rstart_candidate,
    input  gep_llid_t rstart_llid,
    output logic      rstart_free,
    output logic      rstart_rsp_valid,
    output logic      rstart_rsp_frames,
    output logic      rstart_rsp_follow,
    output cell_t     rstart_rsp_cell,
    output off_t      rstart_rsp_off,
    input  logic      rend_req,
    input  gep_llid_t rend_llid,
    input  cell_t     rend_cell,
    input  off_t      rend_off,
    input  fbytes_t   rend_bytes,
    input  cells_t    rend_cells,
    output logic      rend_grant,
    output logic      rend_rsp_valid,
    output logic      rend_rsp_frames,
    output logic      rend_rsp_follow,
    input  logic      rd_busy,
    input  gep_llid_t rd_busy_llid,
    output gep_llid_t rd_leave_llid,
    input  logic      rd_leaving,

    // Kept read positions, for the checks
    input logic      rd_armed,
    input logic      rd_fresh,
    input gep_llid_t rd_fresh_llid,
    input cell_t     rd_fresh_cell,
    input off_t      rd_fresh_off,
    input logic      rd_resume,
    input gep_llid_t rd_resume_llid,

    // Cells
    input  logic   alloc_valid,
    input  cell_t  alloc_cell,
    output logic   pipe_alloc_take,
    input  cells_t free_cells,
    output logic   chain_valid,
    output cell_t  chain_head,
    output cell_t  chain_tail,
    output cells_t chain_cells,

    // Events
    output gep_xoff_evt_t                   xoff_evt,
    output gep_llid_msg_t                   nonempty,
    output cell_t                           nonempty_cell,
    output off_t                            nonempty_off,
    output gep_dsq_rd_done_t                rd_done,
    output logic                            flush_go,
    output gep_llid_t                       flush_llid,
    output logic             [QBYTES_W-1:0] flush_bytes,
    input  logic                            chunk_busy,

    // Configuration access
    input  logic                          cfg_table_rd,
    input  gep_cfg_req_t                  cfg_q,
    input  logic                          thr_cfg_we,
    input  thr_t                          bcast_thr,
    output logic                          cfg_op_issued,
    output logic                          cfg_op_rsp,
    output logic         [CFG_DATA_W-1:0] cfg_op_rdata,
    output entry_t                        bcast_entry
);

  localparam int unsigned LLIDS = CFG.llids;
  localparam int unsigned LLID_AW = CFG.llid_aw;
  localparam qidx_t BCAST_QIDX = qidx_t'(LLIDS);
  localparam logic [3:0] TBL_QUEUE = 4'd0;

  function automatic qidx_t to_qidx(gep_llid_t llid);
    return (llid == LLID_BCAST) ? BCAST_QIDX : qidx_t'(llid);
  endfunction

  function automatic logic bad_llid(gep_llid_t llid);
    return (llid != LLID_BCAST) && (32'(llid) >= LLIDS);
  endfunction

  // Queue open, close and flush requests

  localparam int unsigned QCTL_DEPTH = 4;
  // A flush that waits long is moved behind the others. At most three queues wait long at once (the
  // writer's and two with frames in the reader), so every close in the request FIFO still fits.
  localparam int unsigned FLUSH_DEPTH = 8;
  localparam int unsigned FLUSH_CW = $clog2(FLUSH_DEPTH + 1);

  typedef struct packed {
    gep_llid_t llid;
    logic      open;
  } qctl_entry_t;

  qctl_entry_t                qctl_head;
  logic                       qctl_pop;
  logic        [         2:0] qctl_count;
  logic                       unused_qctl_full;
  gep_llid_t                  flush_head;
  logic                       flush_push;
  logic                       flush_pop;
  gep_llid_t                  flush_push_llid;
  logic                       flush_rotate;
  logic        [FLUSH_CW-1:0] flush_count;
  logic                       unused_flush_full;
  logic                       unused_qctl_empty;
  logic                       unused_flush_empty;

  gep_fifo #(
      .WIDTH($bits(qctl_entry_t)),
      .DEPTH(QCTL_DEPTH)
  ) u_qctl_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (qctl.valid),
      .wdata({qctl.llid, qctl.open}),
      .pop  (qctl_pop),
      .rdata(qctl_head),
      .empty(unused_qctl_empty),
      .full (unused_qctl_full),
      .count(qctl_count)
  );

  gep_fifo #(
      .WIDTH($bits(gep_llid_t)),
      .DEPTH(FLUSH_DEPTH)
  ) u_flush_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (flush_push || flush_rotate),
      .wdata(flush_rotate ? flush_head : flush_push_llid),
      .pop  (flush_pop || flush_rotate),
      .rdata(flush_head),
      .empty(unused_flush_empty),
      .full (unused_flush_full),
      .count(flush_count)
  );

  // Queue pipeline

  op_t                     sel_op;
  op_t                     other_op;
  op_t                     s1_op;
  op_t                     s2_op;
  op_e                     s3_kind;
  qidx_t                   s3_qidx;
  gep_llid_t               s3_llid;
  logic                    flush_ok;

  logic                    q_init_busy;
  logic      [LLID_AW-1:0] q_init_index;

  // Give the reader the queue to flush next. Its answer comes a cycle later, so a new head waits
  // one cycle for it.
  logic                    flush_settled;

  assign rd_leave_llid = flush_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_settled <= 1'b0;
    else flush_settled <= !flush_pop && !flush_rotate && !(flush_push && flush_count == '0);
  end

  // Wait while a frame of the queue is being written, read or still leaving the reader. Such a wait
  // can last as long as the line holds the frame back, so move the head behind the others then.
  logic flush_waits_long;

  assign flush_waits_long = flush_settled && (rd_leaving || (ing_busy && ing_busy_llid == flush_head)
      || (rd_busy && rd_busy_llid == flush_head));
  assign flush_rotate = flush_waits_long && (flush_count > FLUSH_CW'(1)) && !flush_push;

  assign flush_ok = (flush_count != '0) && !chunk_busy && flush_settled && !rd_leaving
      && !(ing_busy && ing_busy_llid == flush_head)
      && !(rd_busy && rd_busy_llid == flush_head)
      && !(s1_op.kind != OP_NONE && s1_op.llid == flush_head)
      && !(s2_op.kind != OP_NONE && s2_op.llid == flush_head)
      && !(s3_kind != OP_NONE && s3_llid == flush_head)
      && (s1_op.kind != OP_FLUSH) && (s2_op.kind != OP_FLUSH) && (s3_kind != OP_FLUSH);

  logic cells_enough;

  assign cells_enough = (free_cells >= cells_t'(ADMIT_FREE_CELLS));

  // Let a waiting admission pass a read start to the same queue, so that the read finds its frame
  logic rstart_waits;

  assign rstart_waits = admit_req && (admit_llid == rstart_llid);

  // Pick one operation a cycle. The scheduler's request is late, so the others are picked first and
  // a requested read start then takes the place of any operation below it. The reader builds
  // rd_req_ready from rstart_free rather than from the grant, which keeps the request and core_ready
  // paths short.
  logic rstart_first;
  logic rstart_grant;
  op_t  rstart_op;

  assign rstart_free  = !wend_valid && !rend_req && !cfg_table_rd && !rstart_waits;
  assign rstart_first = core_ready && rstart_free;

  always_comb begin
    rstart_op      = '0;
    rstart_op.kind = OP_RSTART;
    rstart_op.llid = rstart_llid;
    rstart_op.qidx = to_qidx(rstart_llid);
    rstart_op.bad  = bad_llid(rstart_llid);
  end

  always_comb begin
    other_op      = '0;
    admit_grant   = 1'b0;
    rend_grant    = 1'b0;
    qctl_pop      = 1'b0;
    flush_pop     = 1'b0;
    cfg_op_issued = 1'b0;
    if (!core_ready) begin
      other_op = '0;
    end else if (wend_valid) begin
      other_op.kind = OP_WEND;
      other_op.llid = wend_llid;
    end else if (rend_req) begin
      rend_grant    = 1'b1;
      other_op.kind = OP_REND;
      other_op.llid = rend_llid;
    end else if (cfg_table_rd) begin
      cfg_op_issued = 1'b1;
      other_op.kind = OP_CFG;
      other_op.llid = gep_llid_t'(cfg_q.index);
    end else if (qctl_count != '0) begin
      qctl_pop      = 1'b1;
      other_op.kind = qctl_head.open ? OP_OPEN : OP_CLOSE;
      other_op.llid = qctl_head.llid;
    end else if (flush_ok) begin
      flush_pop     = 1'b1;
      other_op.kind = OP_FLUSH;
      other_op.llid = flush_head;
    end else if (admit_req && (alloc_valid || !cells_enough)) begin
      // With cells free the prefetch refills within a few cycles, so wait for it
      admit_grant   = 1'b1;
      other_op.kind = OP_ADMIT;
      other_op.llid = admit_llid;
    end
    other_op.qidx = to_qidx(other_op.llid);
    other_op.bad = bad_llid(other_op.llid);

    // Take the cell, offset and sizes of a write or read end apart from core_ready and the other
    // operations. They are read only under OP_WEND and OP_REND, and leaving them out of the
    // core_ready gate keeps that port's tree small.
    other_op.cell_ptr = wend_valid ? wend_cell : rend_cell;
    other_op.off      = wend_valid ? wend_off : rend_off;
    other_op.fbytes   = wend_valid ? wend_bytes : rend_bytes;
    other_op.ncells   = wend_valid ? wend_cells : rend_cells;

    // Take the read start
    rstart_grant = rstart_first && rstart_req;
    sel_op = other_op;
    if (rstart_grant) begin
      sel_op      = rstart_op;
      qctl_pop    = 1'b0;
      flush_pop   = 1'b0;
      admit_grant = 1'b0;
    end
  end

  // Queue and threshold tables

  logic                 q_re;
  logic   [LLID_AW-1:0] q_raddr;
  logic                 q_we;
  logic   [LLID_AW-1:0] q_waddr;
  entry_t               q_wdata;
  entry_t               q_rdata;
  logic                 t_we;
  logic   [LLID_AW-1:0] t_waddr;
  thr_t                 t_wdata;
  thr_t                 t_rdata;

  // Read at a read start that may still be requested, so that only the address waits for the
  // request. A read that no operation uses is harmless.
  logic                 rstart_reads;
  logic                 other_reads;
  logic                 rstart_port;

  assign rstart_reads = rstart_first && rstart_candidate && !rstart_op.bad && (rstart_op.qidx != BCAST_QIDX);
  assign other_reads = (other_op.kind != OP_NONE) && !other_op.bad && (other_op.qidx != BCAST_QIDX);
  assign rstart_port = rstart_first && rstart_candidate && (rstart_req || (other_op.kind == OP_NONE));
  assign q_re = rstart_reads || other_reads;
  assign q_raddr = rstart_port ? rstart_op.qidx[LLID_AW-1:0] : other_op.qidx[LLID_AW-1:0];

  gep_ram_1r1w #(
      .DEPTH(LLIDS),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk  (clk),
      .re   (q_re),
      .raddr(q_raddr),
      .rdata(q_rdata),
      .we   (q_we),
      .waddr(q_waddr),
      .wdata(q_wdata)
  );

  gep_ram_1r1w #(
      .DEPTH(LLIDS),
      .WIDTH($bits(thr_t))
  ) u_thresh (
      .clk  (clk),
      .re   (q_re),
      .raddr(q_raddr),
      .rdata(t_rdata),
      .we   (t_we),
      .waddr(t_waddr),
      .wdata(t_wdata)
  );

  // Stage registers
  entry_t q_rdata_q;
  thr_t   t_rdata_q;
  entry_t s3_entry;
  logic   s3_we;
  logic   hist1_we;
  qidx_t  hist1_qidx;
  entry_t hist1_entry;
  logic   hist2_we;
  qidx_t  hist2_qidx;
  entry_t hist2_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_op <= '0;
      s2_op <= '0;
    end else begin
      s1_op <= sel_op;
      s2_op <= s1_op;
    end
  end

  always_ff @(posedge clk) begin
    q_rdata_q <= q_rdata;
    t_rdata_q <= t_rdata;
  end

  // Forward the writes of the last three cycles, which the RAM read missed
  entry_t base;
  thr_t   thr;
  logic   s2_bcast;

  assign s2_bcast = (s2_op.qidx == BCAST_QIDX) && !s2_op.bad;

  always_comb begin
    base = s2_bcast ? bcast_entry : q_rdata_q;
    if (hist2_we && hist2_qidx == s2_op.qidx) base = hist2_entry;
    if (hist1_we && hist1_qidx == s2_op.qidx) base = hist1_entry;
    if (s3_we && s3_qidx == s2_op.qidx) base = s3_entry;
    if (s2_op.bad) base = '0;
    thr = s2_bcast ? bcast_thr : t_rdata_q;
  end

  // Find an admission to the queue of this operation that is behind it in the pipeline
  logic  admit_coming;
  logic  admit_waits;
  qidx_t admit_qidx;

  assign admit_qidx = to_qidx(admit_llid);
  assign admit_waits = admit_req && !bad_llid(admit_llid) && (admit_qidx == s2_op.qidx);
  assign admit_coming = ((s1_op.kind == OP_ADMIT) && !s1_op.bad && (s1_op.qidx == s2_op.qidx))
      || admit_waits;

  // Apply the operation
  entry_t next_entry;
  logic   next_we;
  logic   admit_ok;
  logic   frames_left;
  logic   evt_xoff;
  logic   evt_xon;
  logic   evt_nonempty;
  logic   evt_done;
  logic   ret_chain;
  cell_t  ret_head;
  cell_t  ret_tail;
  cells_t ret_cells;

  always_comb begin
    next_entry      = base;
    next_we         = 1'b0;
    admit_ok        = 1'b0;
    frames_left     = 1'b0;
    evt_xoff        = 1'b0;
    evt_xon         = 1'b0;
    evt_nonempty    = 1'b0;
    evt_done        = 1'b0;
    ret_chain       = 1'b0;
    ret_head        = base.head_cell;
    ret_tail        = base.tail_cell;
    ret_cells       = base.cells;
    pipe_alloc_take = 1'b0;
    case (s2_op.kind)
      OP_ADMIT: begin
        admit_ok = !s2_op.bad && base.open && (base.cells < thr.drop) && cells_enough
            && (base.has_cell || alloc_valid);
        if (admit_ok) begin
          next_we            = 1'b1;
          next_entry.frames  = base.frames + 1'b1;
          next_entry.writing = 1'b1;
          evt_nonempty       = (base.frames == '0);
          if (!base.has_cell) begin
            pipe_alloc_take      = 1'b1;
            next_entry.has_cell  = 1'b1;
            next_entry.head_cell = alloc_cell;
            next_entry.head_off  = '0;
            next_entry.tail_cell = alloc_cell;
            next_entry.tail_off  = '0;
            next_entry.cells     = cells_t'(1);
          end
        end
      end

      OP_WEND: begin
        next_we              = 1'b1;
        next_entry.writing   = 1'b0;
        next_entry.tail_cell = s2_op.cell_ptr;
        next_entry.tail_off  = s2_op.off;
        next_entry.cells     = base.cells + s2_op.ncells;
        next_entry.bytes     = base.bytes + QBYTES_W'(s2_op.fbytes);
        if (!base.xoff && (next_entry.cells >= thr.xoff)) begin
          next_entry.xoff = 1'b1;
          evt_xoff        = 1'b1;
        end
      end

      // Answer a closed queue as empty, so that its flush waits for no further read
      OP_RSTART: begin
        frames_left = (base.frames != '0) && base.open;
        evt_done    = !frames_left;
      end

      OP_REND: begin
        next_we              = 1'b1;
        evt_done             = 1'b1;
        next_entry.frames    = base.frames - 1'b1;
        next_entry.bytes     = base.bytes - QBYTES_W'(s2_op.fbytes);
        next_entry.cells     = base.cells - s2_op.ncells;
        next_entry.head_cell = s2_op.cell_ptr;
        next_entry.head_off  = s2_op.off;
        if (next_entry.frames == '0) begin
          // Hand the last cell back so that an idle queue owns none
          ret_chain           = 1'b1;
          ret_head            = s2_op.cell_ptr;
          ret_tail            = s2_op.cell_ptr;
          ret_cells           = cells_t'(1);
          next_entry.has_cell = 1'b0;
          next_entry.cells    = next_entry.cells - 1'b1;
        end
        if (base.xoff && (next_entry.cells <= thr.xon)) begin
          next_entry.xoff = 1'b0;
          evt_xon         = 1'b1;
        end
      end

      OP_OPEN: begin
        if (!s2_op.bad && !s2_bcast) begin
          next_we         = 1'b1;
          next_entry.open = 1'b1;
          next_entry.xoff = 1'b0;
          evt_xon         = 1'b1;
        end
      end

      OP_CLOSE: begin
        if (!s2_op.bad && !s2_bcast) begin
          next_we         = 1'b1;
          next_entry.open = 1'b0;
        end
      end

      OP_FLUSH: begin
        next_we             = 1'b1;
        ret_chain           = base.has_cell;
        next_entry.has_cell = 1'b0;
        next_entry.frames   = '0;
        next_entry.bytes    = '0;
        next_entry.cells    = '0;
        next_entry.xoff     = 1'b0;
        next_entry.writing  = 1'b0;
      end

      default: ;
    endcase
    if (s2_op.bad) next_we = 1'b0;
  end

  // Register results and events

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_kind           <= OP_NONE;
      s3_qidx           <= '0;
      s3_llid           <= '0;
      s3_we             <= 1'b0;
      s3_entry          <= '0;
      hist1_we          <= 1'b0;
      hist1_qidx        <= '0;
      hist1_entry       <= '0;
      hist2_we          <= 1'b0;
      hist2_qidx        <= '0;
      hist2_entry       <= '0;
      admit_rsp_valid   <= 1'b0;
      admit_rsp_ok      <= 1'b0;
      admit_rsp_cell    <= '0;
      admit_rsp_off     <= '0;
      rstart_rsp_valid  <= 1'b0;
      rstart_rsp_frames <= 1'b0;
      rstart_rsp_follow <= 1'b0;
      rstart_rsp_cell   <= '0;
      rstart_rsp_off    <= '0;
      rend_rsp_valid    <= 1'b0;
      rend_rsp_frames   <= 1'b0;
      rend_rsp_follow   <= 1'b0;
      closed            <= '0;
      xoff_evt          <= '0;
      nonempty          <= '0;
      nonempty_cell     <= '0;
      nonempty_off      <= '0;
      rd_done           <= '0;
      flushed           <= '0;
      chain_valid       <= 1'b0;
      chain_head        <= '0;
      chain_tail        <= '0;
      chain_cells       <= '0;
      flush_push        <= 1'b0;
      flush_push_llid   <= '0;
      flush_go          <= 1'b0;
      flush_bytes       <= '0;
      cfg_op_rsp        <= 1'b0;
      cfg_op_rdata      <= '0;
    end else begin
      s3_kind <= s2_op.kind;
      s3_qidx <= s2_op.qidx;
      s3_llid <= s2_op.llid;
      s3_we <= next_we;
      s3_entry <= next_entry;
      hist1_we <= s3_we;
      hist1_qidx <= s3_qidx;
      hist1_entry <= s3_entry;
      hist2_we <= hist1_we;
      hist2_qidx <= hist1_qidx;
      hist2_entry <= hist1_entry;

      admit_rsp_valid <= (s2_op.kind == OP_ADMIT);
      admit_rsp_ok <= admit_ok;
      admit_rsp_cell <= next_entry.tail_cell;
      admit_rsp_off <= next_entry.tail_off;
      rstart_rsp_valid <= (s2_op.kind == OP_RSTART);
      rstart_rsp_frames <= frames_left;
      rstart_rsp_follow <= base.writing && (base.frames == FRAMES_W'(1));
      rstart_rsp_cell <= base.head_cell;
      rstart_rsp_off <= base.head_off;

      xoff_evt.valid <= evt_xoff || evt_xon;
      xoff_evt.llid <= s2_op.llid;
      xoff_evt.xoff <= evt_xoff;
      nonempty.valid <= evt_nonempty;
      nonempty.llid <= s2_op.llid;
      nonempty_cell <= next_entry.head_cell;
      nonempty_off <= next_entry.head_off;
      rd_done.valid <= evt_done;
      rd_done.llid <= s2_op.llid;
      rd_done.bytes <= (s2_op.kind == OP_REND) ? gep_len_t'(s2_op.fbytes) : '0;
      rd_done.empty <= (s2_op.kind == OP_REND) ? ((next_entry.frames == '0) && !admit_coming) : 1'b1;
      rend_rsp_valid <= (s2_op.kind == OP_REND);
      rend_rsp_frames <= (next_entry.frames != '0) && base.open;
      rend_rsp_follow <= base.writing && (next_entry.frames == FRAMES_W'(1));
      closed.valid <= (s2_op.kind == OP_CLOSE) && !s2_op.bad;
      closed.llid <= s2_op.llid;
      flushed.valid <= (s2_op.kind == OP_FLUSH);
      flushed.llid <= s2_op.llid;

      chain_valid <= ret_chain;
      chain_head <= ret_head;
      chain_tail <= ret_tail;
      chain_cells <= ret_cells;

      flush_push <= (s2_op.kind == OP_CLOSE) && !s2_op.bad && !s2_bcast;
      flush_push_llid <= s2_op.llid;
      flush_go <= (s2_op.kind == OP_FLUSH) && (base.bytes != '0);
      flush_bytes <= base.bytes;

      cfg_op_rsp <= (s2_op.kind == OP_CFG);
      cfg_op_rdata <= (cfg_q.table_id == TBL_QUEUE) ? CFG_DATA_W'(base)
          : CFG_DATA_W'({5'b0, thr.xon, 5'b0, thr.xoff, 5'b0, thr.drop});
    end
  end

  // Walk the tables after reset, then take pipeline and software writes

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_init_busy  <= 1'b1;
      q_init_index <= '0;
    end else if (q_init_busy) begin
      q_init_index <= q_init_index + 1'b1;
      if (32'(q_init_index) == LLIDS - 1) q_init_busy <= 1'b0;
    end
  end

  assign q_we = q_init_busy || (s3_we && s3_qidx != BCAST_QIDX);
  assign q_waddr = q_init_busy ? q_init_index : s3_qidx[LLID_AW-1:0];
  assign q_wdata = q_init_busy ? '0 : s3_entry;
  assign t_we = q_init_busy || thr_cfg_we;
  assign t_waddr = q_init_busy ? q_init_index : cfg_q.index[LLID_AW-1:0];
  assign t_wdata = q_init_busy ? THR_RESET : '{
          xon: cfg_q.wdata[32+:THR_W],
          xoff: cfg_q.wdata[16+:THR_W],
          drop: cfg_q.wdata[0+:THR_W]
      };

  // Keep the broadcast queue in registers, always open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_entry      <= '0;
      bcast_entry.open <= 1'b1;
    end else if (s3_we && s3_qidx == BCAST_QIDX) begin
      bcast_entry      <= s3_entry;
      bcast_entry.open <= 1'b1;
    end
  end

  assign init_busy  = q_init_busy;
  assign flush_llid = s3_llid;

  // Mark unused configuration fields
  logic unused_cfg;

  assign unused_cfg = ^{cfg_q.valid, cfg_q.unit, cfg_q.is_table, cfg_q.write, cfg_q.wdata};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check that every operation that reads the tables finds its own queue there
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (sel_op.kind != OP_NONE) && !sel_op.bad
      && (sel_op.qidx != BCAST_QIDX) |-> q_re && (q_raddr == sel_op.qidx[LLID_AW-1:0]));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rstart_req |-> rstart_candidate);

  // Check message FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(qctl.valid && qctl_count == 3'(QCTL_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(flush_push && flush_count == FLUSH_CW'(FLUSH_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) flush_rotate |-> !flush_pop && !flush_ok);

  // Check frame conservation in every queue
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_REND |-> base.frames != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_REND |-> base.bytes >= QBYTES_W'(s2_op.fbytes));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_REND |-> base.cells >= s2_op.ncells + cells_t'(next_entry.frames == '0));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_REND && next_entry.frames == '0 |-> next_entry.cells == '0 && next_entry.bytes == '0 && !base.writing);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_WEND |-> base.writing && base.frames != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) admit_ok |-> !base.writing && base.frames != '1);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_FLUSH |-> !base.writing);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_FLUSH |-> !base.open);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pipe_alloc_take |-> alloc_valid);

  // Match frames held against those admitted, read and flushed
  logic [31:0] frames_admitted;
  logic [31:0] frames_read;
  logic [31:0] frames_flushed;
  logic [31:0] frames_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_admitted <= '0;
      frames_read     <= '0;
      frames_flushed  <= '0;
      frames_held     <= '0;
    end else begin
      frames_admitted <= frames_admitted + 32'(admit_ok);
      frames_read     <= frames_read + 32'(s2_op.kind == OP_REND);
      frames_flushed  <= frames_flushed + ((s2_op.kind == OP_FLUSH) ? 32'(base.frames) : '0);
      if (next_we || s2_op.kind == OP_FLUSH)
        frames_held <= frames_held + 32'(next_entry.frames) - 32'(base.frames);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) frames_admitted == frames_read + frames_flushed + frames_held);

  // Count every queue's frames from the operations alone
  localparam int unsigned QUEUES = LLIDS + 1;

  logic                s2_live;
  logic [FRAMES_W-1:0] shadow_frames[QUEUES];
  logic [  QUEUES-1:0] writer_in;
  logic [  QUEUES-1:0] reader_in;

  assign s2_live = !s2_op.bad && (s2_op.kind != OP_NONE) && (s2_op.kind != OP_CFG);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < QUEUES; queue++) shadow_frames[queue] <= '0;
      writer_in <= '0;
      reader_in <= '0;
    end else begin
      // Count a read resumed from a kept position as the reader entering a frame
      if (rd_resume) reader_in[to_qidx(rd_resume_llid)] <= 1'b1;
      if (s2_live) begin
        if (admit_ok) begin
          shadow_frames[s2_op.qidx] <= shadow_frames[s2_op.qidx] + 1'b1;
          writer_in[s2_op.qidx]     <= 1'b1;
        end
        if (s2_op.kind == OP_REND) begin
          shadow_frames[s2_op.qidx] <= shadow_frames[s2_op.qidx] - 1'b1;
          reader_in[s2_op.qidx]     <= 1'b0;
        end
        if (s2_op.kind == OP_FLUSH) shadow_frames[s2_op.qidx] <= '0;
        if (s2_op.kind == OP_WEND) writer_in[s2_op.qidx] <= 1'b0;
        if (s2_op.kind == OP_RSTART && frames_left) reader_in[s2_op.qidx] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_live |-> base.frames == shadow_frames[s2_op.qidx]);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_live && s2_op.kind == OP_REND |-> shadow_frames[s2_op.qidx] != '0);

  // Check that no splice meets a position the reader keeps
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_FLUSH |-> !(rd_armed && rd_busy_llid == s2_op.llid));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_FLUSH |-> !(rd_fresh && rd_fresh_llid == s2_op.llid));

  // Check that the head given with nonempty stays the queue's head and keeps a frame
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_live && rd_fresh && s2_op.llid == rd_fresh_llid |-> base.frames != '0 && base.head_cell == rd_fresh_cell && base.head_off == rd_fresh_off);

  // Check that no splice meets the writer or the reader inside a frame of its queue
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_live && s2_op.kind == OP_FLUSH |-> !writer_in[s2_op.qidx] && !reader_in[s2_op.qidx]);

  // Follow one frame at a time from admission to its read or flush
  logic                   tracking;
  qidx_t                  track_qidx;
  logic    [FRAMES_W-1:0] track_pos;
  logic                   track_sized;
  fbytes_t                track_bytes;
  logic                   track_leaves;

  assign track_leaves = tracking && s2_live && (s2_op.kind == OP_REND) && (s2_op.qidx == track_qidx)
      && (track_pos == FRAMES_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking    <= 1'b0;
      track_qidx  <= '0;
      track_pos   <= '0;
      track_sized <= 1'b0;
      track_bytes <= '0;
    end else if (!tracking) begin
      if (admit_ok) begin
        tracking    <= 1'b1;
        track_qidx  <= s2_op.qidx;
        track_pos   <= base.frames + 1'b1;
        track_sized <= 1'b0;
      end
    end else if (s2_live && s2_op.qidx == track_qidx) begin
      if (s2_op.kind == OP_WEND && !track_sized) begin
        track_sized <= 1'b1;
        track_bytes <= s2_op.fbytes;
      end
      if (s2_op.kind == OP_REND) begin
        track_pos <= track_pos - 1'b1;
        if (track_pos == FRAMES_W'(1)) tracking <= 1'b0;
      end
      if (s2_op.kind == OP_FLUSH) tracking <= 1'b0;
    end
  end

  // Check that the followed frame leaves once, whole, with the length it was written with
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) tracking |-> track_pos != '0 && track_pos <= shadow_frames[track_qidx]);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) track_leaves |-> track_sized);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) track_leaves |=> rd_done.valid && rd_done.bytes == gep_len_t'($past(
      track_bytes
  )));

`endif

endmodule
