// Downstream shared buffer

module gep_dsq
  import gep_pkg::*;
  import gep_dsq_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type tx_beat_t = gep_tx_beat_t,
    parameter int unsigned CELL_COUNT = CFG.dsq_cells,
    parameter int unsigned WORDS_PER_CELL = CELL_WORDS,
    parameter int unsigned ADMIT_FREE_CELLS = ADMIT_CELLS
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,

    // Host ingress
    input  logic          [31:0] s_axis_tdata,
    input  logic          [ 3:0] s_axis_tkeep,
    input  logic                 s_axis_tlast,
    input  logic          [14:0] s_axis_tuser,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    output gep_xoff_evt_t        xoff_evt,

    // Queue open and close
    input  gep_qctl_t     qctl,
    output gep_llid_msg_t flushed,

    // Scheduler side
    output gep_llid_msg_t    nonempty,
    input  gep_dsq_rd_req_t  rd_req,
    input  logic             rd_req_valid,
    output logic             rd_req_ready,
    output tx_beat_t         rd_beat,
    output logic             rd_valid,
    input  logic             rd_ready,
    output gep_dsq_rd_done_t rd_done
);

  localparam int unsigned LLIDS = CFG.llids;
  localparam int unsigned LLID_AW = CFG.llid_aw;
  localparam qidx_t BCAST_QIDX = qidx_t'(LLIDS);
  localparam int unsigned ADDR_W = CELL_W + $clog2(WORDS_PER_CELL) - 1;
  localparam int unsigned BANK_WORDS = CELL_COUNT * WORDS_PER_CELL / 2;
  localparam int unsigned RAM_AW = $clog2(BANK_WORDS);

  localparam int unsigned REG_STATUS = 0;
  localparam int unsigned REG_BCAST_DROP = 1;
  localparam int unsigned REG_BCAST_XOFF = 2;
  localparam int unsigned REG_BCAST_XON = 3;
  localparam int unsigned REG_BCAST_STATE = 4;
  localparam logic [3:0] TBL_QUEUE = 4'd0;
  localparam logic [3:0] TBL_THRESH = 4'd1;

  function automatic qidx_t to_qidx(gep_llid_t llid);
    return (llid == LLID_BCAST) ? BCAST_QIDX : qidx_t'(llid);
  endfunction

  function automatic logic bad_llid(gep_llid_t llid);
    return (llid != LLID_BCAST) && (32'(llid) >= LLIDS);
  endfunction

  // Alternate bank ownership every cycle
  logic phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= 1'b0;
    else phase <= !phase;
  end

  // Free list

  logic   free_init_done;
  logic   alloc_valid;
  cell_t  alloc_cell;
  logic   ing_alloc_take;
  logic   pipe_alloc_take;
  logic   link_valid;
  cell_t  link_cell;
  cell_t  link_next;
  logic   hold_valid;
  cell_t  hold_from;
  cell_t  hold_to;
  logic   xr_req;
  cell_t  xr_cell;
  logic   xr_valid;
  cell_t  xr_next;
  logic   rd_free_valid;
  cell_t  rd_free_cell;
  logic   chain_valid;
  cell_t  chain_head;
  cell_t  chain_tail;
  cells_t chain_cells;
  cells_t free_cells;

  gep_dsq_free #(
      .CELL_COUNT(CELL_COUNT)
  ) u_free (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (free_init_done),
      .alloc_valid    (alloc_valid),
      .alloc_cell     (alloc_cell),
      .alloc_take     (ing_alloc_take || pipe_alloc_take),
      .link_valid     (link_valid),
      .link_cell      (link_cell),
      .link_next      (link_next),
      .xr_req         (xr_req),
      .xr_cell        (xr_cell),
      .xr_valid       (xr_valid),
      .xr_next        (xr_next),
      .ret_cell_valid (rd_free_valid),
      .ret_cell       (rd_free_cell),
      .ret_chain_valid(chain_valid),
      .ret_chain_head (chain_head),
      .ret_chain_tail (chain_tail),
      .ret_chain_cells(chain_cells),
      .free_cells     (free_cells)
  );

  // Ingress

  logic                   admit_req;
  gep_llid_t              admit_llid;
  logic                   admit_grant;
  logic                   admit_rsp_valid;
  logic                   admit_rsp_ok;
  cell_t                  admit_rsp_cell;
  off_t                   admit_rsp_off;
  logic                   wend_valid;
  gep_llid_t              wend_llid;
  cell_t                  wend_cell;
  off_t                   wend_off;
  fbytes_t                wend_bytes;
  cells_t                 wend_cells;
  logic                   ing_we;
  logic      [ADDR_W-1:0] ing_addr;
  word_t                  ing_wdata;
  logic                   pub_active;
  cell_t                  pub_cell;
  off_t                   pub_off;
  logic                   ing_busy;
  gep_llid_t              ing_busy_llid;
  logic                   drop_evt;
  gep_llid_t              drop_llid;
  logic      [      15:0] drop_bytes;
  logic                   discard_evt;

  gep_dsq_ingress #(
      .WORDS_PER_CELL(WORDS_PER_CELL),
      .ADDR_W        (ADDR_W)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .core_ready     (core_ready),
      .phase          (phase),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .admit_req      (admit_req),
      .admit_llid     (admit_llid),
      .admit_grant    (admit_grant),
      .admit_rsp_valid(admit_rsp_valid),
      .admit_rsp_ok   (admit_rsp_ok),
      .admit_rsp_cell (admit_rsp_cell),
      .admit_rsp_off  (admit_rsp_off),
      .wend_valid     (wend_valid),
      .wend_llid      (wend_llid),
      .wend_cell      (wend_cell),
      .wend_off       (wend_off),
      .wend_bytes     (wend_bytes),
      .wend_cells     (wend_cells),
      .alloc_valid    (alloc_valid),
      .alloc_cell     (alloc_cell),
      .alloc_take     (ing_alloc_take),
      .link_valid     (link_valid),
      .link_cell      (link_cell),
      .link_next      (link_next),
      .hold_valid     (hold_valid),
      .hold_from      (hold_from),
      .hold_to        (hold_to),
      .bank_we        (ing_we),
      .bank_addr      (ing_addr),
      .bank_wdata     (ing_wdata),
      .pub_active     (pub_active),
      .pub_cell       (pub_cell),
      .pub_off        (pub_off),
      .busy           (ing_busy),
      .busy_llid      (ing_busy_llid),
      .drop_evt       (drop_evt),
      .drop_llid      (drop_llid),
      .drop_bytes     (drop_bytes),
      .discard_evt    (discard_evt)
  );

  // Reader

  logic                       rstart_req;
  gep_llid_t                  rstart_llid;
  logic                       rstart_grant;
  logic                       rstart_rsp_valid;
  logic                       rstart_rsp_frames;
  logic                       rstart_rsp_follow;
  cell_t                      rstart_rsp_cell;
  off_t                       rstart_rsp_off;
  logic                       rend_req;
  gep_llid_t                  rend_llid;
  cell_t                      rend_cell;
  off_t                       rend_off;
  fbytes_t                    rend_bytes;
  cells_t                     rend_cells;
  logic                       rend_grant;
  logic                       rend_rsp_valid;
  logic                       rend_rsp_frames;
  logic                       rend_rsp_follow;
  gep_llid_msg_t              closed;
  logic                       rd_armed;
  logic                       rd_re;
  logic          [ADDR_W-1:0] rd_addr;
  word_t                      rd_rdata;
  logic                       rd_busy;
  gep_llid_t                  rd_busy_llid;

  gep_dsq_reader #(
      .tx_beat_t     (tx_beat_t),
      .WORDS_PER_CELL(WORDS_PER_CELL),
      .ADDR_W        (ADDR_W)
  ) u_reader (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_ready       (core_ready),
      .phase            (phase),
      .rd_req           (rd_req),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rstart_req       (rstart_req),
      .rstart_llid      (rstart_llid),
      .rstart_grant     (rstart_grant),
      .rstart_rsp_valid (rstart_rsp_valid),
      .rstart_rsp_frames(rstart_rsp_frames),
      .rstart_rsp_follow(rstart_rsp_follow),
      .rstart_rsp_cell  (rstart_rsp_cell),
      .rstart_rsp_off   (rstart_rsp_off),
      .rend_req         (rend_req),
      .rend_llid        (rend_llid),
      .rend_cell        (rend_cell),
      .rend_off         (rend_off),
      .rend_bytes       (rend_bytes),
      .rend_cells       (rend_cells),
      .rend_grant       (rend_grant),
      .rend_rsp_valid   (rend_rsp_valid),
      .rend_rsp_frames  (rend_rsp_frames),
      .rend_rsp_follow  (rend_rsp_follow),
      .closed           (closed),
      .armed            (rd_armed),
      .xr_req           (xr_req),
      .xr_cell          (xr_cell),
      .xr_valid         (xr_valid),
      .xr_next          (xr_next),
      .free_valid       (rd_free_valid),
      .free_cell        (rd_free_cell),
      .bank_re          (rd_re),
      .bank_addr        (rd_addr),
      .bank_rdata       (rd_rdata),
      .hold_valid       (hold_valid),
      .hold_from        (hold_from),
      .hold_to          (hold_to),
      .pub_active       (pub_active),
      .pub_cell         (pub_cell),
      .pub_off          (pub_off),
      .rd_beat          (rd_beat),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .busy             (rd_busy),
      .busy_llid        (rd_busy_llid)
  );

  // Alternate the words of a cell between two banks

  word_t bank_rdata[2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic              own_write;
    logic              en;
    logic [ADDR_W-1:0] addr;

    assign own_write = (phase == 1'(bank));
    assign en = own_write ? ing_we : rd_re;
    assign addr = own_write ? ing_addr : rd_addr;

    gep_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_data (
        .clk  (clk),
        .en   (en),
        .we   (own_write && ing_we),
        .addr (addr[RAM_AW-1:0]),
        .wdata(ing_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  // Take read data from the bank the writer owns now, which was the reader's last cycle
  assign rd_rdata = phase ? bank_rdata[1] : bank_rdata[0];

  // Queue open, close and flush requests

  localparam int unsigned QCTL_DEPTH = 4;

  typedef struct packed {
    gep_llid_t llid;
    logic      open;
  } qctl_entry_t;

  qctl_entry_t       qctl_head;
  logic              qctl_pop;
  logic        [2:0] qctl_count;
  logic              unused_qctl_full;
  gep_llid_t         flush_head;
  logic              flush_push;
  logic              flush_pop;
  gep_llid_t         flush_push_llid;
  logic        [2:0] flush_count;
  logic              unused_flush_full;
  logic              unused_qctl_empty;
  logic              unused_flush_empty;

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
      .DEPTH(QCTL_DEPTH)
  ) u_flush_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (flush_push),
      .wdata(flush_push_llid),
      .pop  (flush_pop),
      .rdata(flush_head),
      .empty(unused_flush_empty),
      .full (unused_flush_full),
      .count(flush_count)
  );

  // Configuration access

  logic                          cfg_done;
  logic                          cfg_table_rd;
  logic                          cfg_op_issued;
  gep_cfg_req_t                  cfg_q;
  thr_t                          bcast_thr;
  entry_t                        bcast_entry;
  logic                          thr_cfg_we;
  logic                          cfg_op_rsp;
  logic         [CFG_DATA_W-1:0] cfg_op_rdata;

  // Queue pipeline

  op_t                           sel_op;
  op_t                           s1_op;
  op_t                           s2_op;
  op_e                           s3_kind;
  qidx_t                         s3_qidx;
  gep_llid_t                     s3_llid;
  logic                          flush_ok;
  logic                          chunk_busy;

  logic                          q_init_busy;
  logic         [   LLID_AW-1:0] q_init_index;

  // Flush only when no frame of the queue is being written or read
  assign flush_ok = (flush_count != '0) && !chunk_busy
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

  // Pick one operation a cycle
  always_comb begin
    sel_op        = '0;
    admit_grant   = 1'b0;
    rstart_grant  = 1'b0;
    rend_grant    = 1'b0;
    qctl_pop      = 1'b0;
    flush_pop     = 1'b0;
    cfg_op_issued = 1'b0;
    if (!core_ready) begin
      sel_op = '0;
    end else if (wend_valid) begin
      sel_op.kind   = OP_WEND;
      sel_op.llid   = wend_llid;
      sel_op.cell_ptr   = wend_cell;
      sel_op.off    = wend_off;
      sel_op.fbytes = wend_bytes;
      sel_op.ncells = wend_cells;
    end else if (rend_req) begin
      rend_grant    = 1'b1;
      sel_op.kind   = OP_REND;
      sel_op.llid   = rend_llid;
      sel_op.cell_ptr   = rend_cell;
      sel_op.off    = rend_off;
      sel_op.fbytes = rend_bytes;
      sel_op.ncells = rend_cells;
    end else if (cfg_table_rd) begin
      cfg_op_issued = 1'b1;
      sel_op.kind   = OP_CFG;
      sel_op.llid   = gep_llid_t'(cfg_q.index);
    end else if (rstart_req && !rstart_waits) begin
      rstart_grant = 1'b1;
      sel_op.kind  = OP_RSTART;
      sel_op.llid  = rstart_llid;
    end else if (qctl_count != '0) begin
      qctl_pop    = 1'b1;
      sel_op.kind = qctl_head.open ? OP_OPEN : OP_CLOSE;
      sel_op.llid = qctl_head.llid;
    end else if (flush_ok) begin
      flush_pop   = 1'b1;
      sel_op.kind = OP_FLUSH;
      sel_op.llid = flush_head;
    end else if (admit_req && (alloc_valid || !cells_enough)) begin
      // With cells free the prefetch refills within a few cycles, so wait for it
      admit_grant = 1'b1;
      sel_op.kind = OP_ADMIT;
      sel_op.llid = admit_llid;
    end
    sel_op.qidx = to_qidx(sel_op.llid);
    sel_op.bad  = bad_llid(sel_op.llid);
  end

  // Queue and threshold tables

  logic                 q_re;
  logic                 q_we;
  logic   [LLID_AW-1:0] q_waddr;
  entry_t               q_wdata;
  entry_t               q_rdata;
  logic                 t_we;
  logic   [LLID_AW-1:0] t_waddr;
  thr_t                 t_wdata;
  thr_t                 t_rdata;

  assign q_re = (sel_op.kind != OP_NONE) && !sel_op.bad && (sel_op.qidx != BCAST_QIDX);

  gep_ram_1r1w #(
      .DEPTH(LLIDS),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk  (clk),
      .re   (q_re),
      .raddr(sel_op.qidx[LLID_AW-1:0]),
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
      .raddr(sel_op.qidx[LLID_AW-1:0]),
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

      OP_RSTART: begin
        frames_left = (base.frames != '0);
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
  logic [QBYTES_W-1:0] flush_bytes;
  logic                flush_go;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done <= 1'b0;
    else if (free_init_done && !q_init_busy) init_done <= 1'b1;
  end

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

  // Configuration bus

  logic                  cfg_hit;
  logic                  cfg_ack;
  logic                  cfg_err;
  logic [CFG_DATA_W-1:0] cfg_rdata;
  logic                  cfg_index_ok;
  logic                  unused_cfg;

  assign unused_cfg = ^{cfg_q.valid, cfg_q.unit};

  typedef enum logic [1:0] {
    CFG_IDLE,
    CFG_EXEC,
    CFG_TABLE,
    CFG_WAIT
  } cfg_state_e;

  cfg_state_e cfg_state;
  logic       cfg_is_read;

  assign cfg_hit      = cfg_req.valid && (cfg_req.unit == GEP_U_DSQ) && (cfg_state == CFG_IDLE) && !cfg_done;
  assign cfg_index_ok = (32'(cfg_q.index) < LLIDS);
  assign cfg_is_read  = cfg_q.is_table && !cfg_q.write && cfg_index_ok
      && (cfg_q.table_id == TBL_QUEUE || cfg_q.table_id == TBL_THRESH);
  assign cfg_table_rd = (cfg_state == CFG_TABLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state  <= CFG_IDLE;
      cfg_done   <= 1'b0;
      cfg_q      <= '0;
      thr_cfg_we <= 1'b0;
      cfg_ack    <= 1'b0;
      cfg_err    <= 1'b0;
      cfg_rdata  <= '0;
      bcast_thr  <= THR_RESET;
    end else begin
      cfg_ack    <= 1'b0;
      cfg_err    <= 1'b0;
      cfg_rdata  <= '0;
      thr_cfg_we <= 1'b0;
      if (!cfg_req.valid) cfg_done <= 1'b0;

      case (cfg_state)
        CFG_IDLE: begin
          if (cfg_hit) begin
            cfg_q     <= cfg_req;
            cfg_state <= CFG_EXEC;
          end
        end

        CFG_EXEC: begin
          if (init_done && cfg_is_read) begin
            cfg_state <= CFG_TABLE;
          end else begin
            // Answer registers and table writes at once
            cfg_state <= CFG_IDLE;
            cfg_done  <= 1'b1;
            cfg_ack   <= 1'b1;
            if (!init_done) begin
              cfg_err <= 1'b1;
            end else if (cfg_q.is_table) begin
              if (cfg_q.table_id == TBL_THRESH && cfg_index_ok && cfg_q.write) thr_cfg_we <= 1'b1;
              else cfg_err <= 1'b1;
            end else begin
              case (32'(cfg_q.index))
                REG_STATUS: begin
                  cfg_rdata <= CFG_DATA_W'({5'b0, free_cells, 15'b0, init_done});
                  if (cfg_q.write) cfg_err <= 1'b1;
                end
                REG_BCAST_DROP: begin
                  cfg_rdata <= CFG_DATA_W'(bcast_thr.drop);
                  if (cfg_q.write) bcast_thr.drop <= cfg_q.wdata[THR_W-1:0];
                end
                REG_BCAST_XOFF: begin
                  cfg_rdata <= CFG_DATA_W'(bcast_thr.xoff);
                  if (cfg_q.write) bcast_thr.xoff <= cfg_q.wdata[THR_W-1:0];
                end
                REG_BCAST_XON: begin
                  cfg_rdata <= CFG_DATA_W'(bcast_thr.xon);
                  if (cfg_q.write) bcast_thr.xon <= cfg_q.wdata[THR_W-1:0];
                end
                REG_BCAST_STATE: begin
                  cfg_rdata <= CFG_DATA_W'({
                    bcast_entry.xoff, 4'b0, bcast_entry.cells, bcast_entry.frames
                  });
                  if (cfg_q.write) cfg_err <= 1'b1;
                end
                default: cfg_err <= 1'b1;
              endcase
            end
          end
        end

        // Read tables through the queue pipeline
        CFG_TABLE: begin
          if (cfg_op_issued) cfg_state <= CFG_WAIT;
        end

        CFG_WAIT: begin
          if (cfg_op_rsp) begin
            cfg_state <= CFG_IDLE;
            cfg_done  <= 1'b1;
            cfg_ack   <= 1'b1;
            cfg_rdata <= cfg_op_rdata;
          end
        end

        default: cfg_state <= CFG_IDLE;
      endcase
    end
  end

  always_comb begin
    cfg_rsp       = '0;
    cfg_rsp.ack   = cfg_ack;
    cfg_rsp.err   = cfg_err;
    cfg_rsp.rdata = cfg_rdata;
  end

  // Merge counter events

  gep_dsq_count u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .drop_evt   (drop_evt),
      .drop_llid  (drop_llid),
      .drop_bytes (drop_bytes),
      .discard_evt(discard_evt),
      .flush_go   (flush_go),
      .flush_llid (s3_llid),
      .flush_bytes(flush_bytes),
      .flush_busy (chunk_busy),
      .cnt_evt    (cnt_evt)
  );

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check message FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(qctl.valid && qctl_count == 3'(QCTL_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(flush_push && flush_count == 3'(QCTL_DEPTH)));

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

  // Check handshakes
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |-> !rd_req_ready && !s_axis_tready);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_beat
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_rsp.ack |=> !cfg_rsp.ack);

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
      if (rd_armed && rd_req_valid && rd_req_ready && rd_req.llid == rd_busy_llid)
        reader_in[to_qidx(rd_busy_llid)] <= 1'b1;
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
        if (s2_op.kind == OP_RSTART && base.frames != '0) reader_in[s2_op.qidx] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_live |-> base.frames == shadow_frames[s2_op.qidx]);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_live && s2_op.kind == OP_REND |-> shadow_frames[s2_op.qidx] != '0);

  // Check that no splice meets a position the reader keeps
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s2_op.kind == OP_FLUSH |-> !(rd_armed && rd_busy_llid == s2_op.llid));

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

  // Own every cell: free, or held by one queue
  logic        [CELL_COUNT-1:0] cell_owned;
  qidx_t                        cell_owner  [CELL_COUNT];
  logic                         chain_rend;
  logic                         chain_flush;
  cell_t                        chain_cell;
  qidx_t                        chain_qidx;
  qidx_t                        take_qidx;
  int unsigned                  flush_owned;

  assign take_qidx = pipe_alloc_take ? s2_op.qidx : to_qidx(ing_busy_llid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_owned  <= '0;
      chain_rend  <= 1'b0;
      chain_flush <= 1'b0;
      chain_cell  <= '0;
      chain_qidx  <= '0;
    end else begin
      chain_rend  <= ret_chain && (s2_op.kind == OP_REND);
      chain_flush <= ret_chain && (s2_op.kind == OP_FLUSH);
      chain_cell  <= s2_op.cell_ptr;
      chain_qidx  <= s2_op.qidx;
      for (int number = 0; number < CELL_COUNT; number++) begin
        if (chain_flush && cell_owned[number] && cell_owner[number] == chain_qidx)
          cell_owned[number] <= 1'b0;
      end
      if (chain_rend) cell_owned[chain_cell] <= 1'b0;
      if (rd_free_valid) cell_owned[rd_free_cell] <= 1'b0;
      if (ing_alloc_take || pipe_alloc_take) begin
        cell_owned[alloc_cell] <= 1'b1;
        cell_owner[alloc_cell] <= take_qidx;
      end
    end
  end

  always_comb begin
    flush_owned = 0;
    for (int number = 0; number < CELL_COUNT; number++) begin
      if (cell_owned[number] && cell_owner[number] == chain_qidx) flush_owned++;
    end
  end

  // Check that a cell is handed out only while free and handed back only while owned
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(ing_alloc_take && pipe_alloc_take));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ing_alloc_take || pipe_alloc_take |-> 32'(alloc_cell) < CELL_COUNT && !cell_owned[alloc_cell]);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_free_valid |-> cell_owned[rd_free_cell]);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) chain_rend |-> cell_owned[chain_cell]);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) chain_flush |-> 32'(chain_cells) == flush_owned);

  // Check that free, returning and owned cells add up to the whole buffer
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) free_init_done |-> 32'(free_cells) + 32'(u_free.pending_cells) + 32'($countones(
      cell_owned
  )) == CELL_COUNT);
`endif

endmodule
