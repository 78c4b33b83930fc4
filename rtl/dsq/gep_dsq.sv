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
  logic                       rstart_candidate;
  gep_llid_t                  rstart_llid;
  logic                       rstart_free;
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
  cell_t                      nonempty_cell;
  off_t                       nonempty_off;
  logic                       rd_fresh;
  gep_llid_t                  rd_fresh_llid;
  cell_t                      rd_fresh_cell;
  off_t                       rd_fresh_off;
  logic                       rd_resume;
  gep_llid_t                  rd_resume_llid;
  logic                       rd_re;
  logic          [ADDR_W-1:0] rd_addr;
  word_t                      rd_rdata;
  logic                       rd_busy;
  gep_llid_t                  rd_busy_llid;
  gep_llid_t                  rd_leave_llid;
  logic                       rd_leaving;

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
      .rstart_candidate (rstart_candidate),
      .rstart_llid      (rstart_llid),
      .rstart_free      (rstart_free),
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
      .nonempty         (nonempty),
      .nonempty_cell    (nonempty_cell),
      .nonempty_off     (nonempty_off),
      .fresh            (rd_fresh),
      .fresh_llid       (rd_fresh_llid),
      .fresh_cell       (rd_fresh_cell),
      .fresh_off        (rd_fresh_off),
      .resumed          (rd_resume),
      .resumed_llid     (rd_resume_llid),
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
      .busy_llid        (rd_busy_llid),
      .leave_llid       (rd_leave_llid),
      .leaving          (rd_leaving)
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

  logic                          q_init_busy;
  logic                          chunk_busy;
  logic                          flush_go;
  gep_llid_t                     flush_llid;
  logic         [  QBYTES_W-1:0] flush_bytes;

  gep_dsq_queue #(
      .CFG             (CFG),
      .ADMIT_FREE_CELLS(ADMIT_FREE_CELLS)
  ) u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_ready       (core_ready),
      .init_busy        (q_init_busy),
      .qctl             (qctl),
      .flushed          (flushed),
      .closed           (closed),
      .admit_req        (admit_req),
      .admit_llid       (admit_llid),
      .admit_grant      (admit_grant),
      .admit_rsp_valid  (admit_rsp_valid),
      .admit_rsp_ok     (admit_rsp_ok),
      .admit_rsp_cell   (admit_rsp_cell),
      .admit_rsp_off    (admit_rsp_off),
      .wend_valid       (wend_valid),
      .wend_llid        (wend_llid),
      .wend_cell        (wend_cell),
      .wend_off         (wend_off),
      .wend_bytes       (wend_bytes),
      .wend_cells       (wend_cells),
      .ing_busy         (ing_busy),
      .ing_busy_llid    (ing_busy_llid),
      .rstart_req       (rstart_req),
      .rstart_candidate (rstart_candidate),
      .rstart_llid      (rstart_llid),
      .rstart_free      (rstart_free),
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
      .rd_busy          (rd_busy),
      .rd_busy_llid     (rd_busy_llid),
      .rd_leave_llid    (rd_leave_llid),
      .rd_leaving       (rd_leaving),
      .rd_armed         (rd_armed),
      .rd_fresh         (rd_fresh),
      .rd_fresh_llid    (rd_fresh_llid),
      .rd_fresh_cell    (rd_fresh_cell),
      .rd_fresh_off     (rd_fresh_off),
      .rd_resume        (rd_resume),
      .rd_resume_llid   (rd_resume_llid),
      .alloc_valid      (alloc_valid),
      .alloc_cell       (alloc_cell),
      .pipe_alloc_take  (pipe_alloc_take),
      .free_cells       (free_cells),
      .chain_valid      (chain_valid),
      .chain_head       (chain_head),
      .chain_tail       (chain_tail),
      .chain_cells      (chain_cells),
      .xoff_evt         (xoff_evt),
      .nonempty         (nonempty),
      .nonempty_cell    (nonempty_cell),
      .nonempty_off     (nonempty_off),
      .rd_done          (rd_done),
      .flush_go         (flush_go),
      .flush_llid       (flush_llid),
      .flush_bytes      (flush_bytes),
      .chunk_busy       (chunk_busy),
      .cfg_table_rd     (cfg_table_rd),
      .cfg_q            (cfg_q),
      .thr_cfg_we       (thr_cfg_we),
      .bcast_thr        (bcast_thr),
      .cfg_op_issued    (cfg_op_issued),
      .cfg_op_rsp       (cfg_op_rsp),
      .cfg_op_rdata     (cfg_op_rdata),
      .bcast_entry      (bcast_entry)
  );

  // Report ready once the free list and the tables are written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done <= 1'b0;
    else if (free_init_done && !q_init_busy) init_done <= 1'b1;
  end

  // Configuration bus

  logic                  cfg_hit;
  logic                  cfg_ack;
  logic                  cfg_err;
  logic [CFG_DATA_W-1:0] cfg_rdata;
  logic                  cfg_index_ok;
  logic                  unused_cfg;

  assign unused_cfg = ^{cfg_q.valid, cfg_q.unit};

  // Mark unused broadcast fields
  logic unused_bcast;

  assign unused_bcast = ^{
    bcast_entry.bytes,
    bcast_entry.tail_off,
    bcast_entry.tail_cell,
    bcast_entry.head_off,
    bcast_entry.head_cell,
    bcast_entry.has_cell,
    bcast_entry.writing,
    bcast_entry.open
  };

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
      .flush_llid (flush_llid),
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

  // Check handshakes
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |-> !rd_req_ready && !s_axis_tready);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_beat
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_rsp.ack |=> !cfg_rsp.ack);

  // Map an LLID to its queue
  localparam qidx_t BCAST_QIDX = qidx_t'(LLIDS);

  function automatic qidx_t to_qidx(gep_llid_t llid);
    return (llid == LLID_BCAST) ? BCAST_QIDX : qidx_t'(llid);
  endfunction

  // Own every cell: free, or held by one queue
  logic        [CELL_COUNT-1:0] cell_owned;
  qidx_t                        cell_owner  [CELL_COUNT];
  logic                         chain_rend;
  logic                         chain_flush;
  cell_t                        chain_cell;
  qidx_t                        chain_qidx;
  qidx_t                        take_qidx;
  int unsigned                  flush_owned;

  assign take_qidx = pipe_alloc_take ? u_pipe.s2_op.qidx : to_qidx(ing_busy_llid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_owned  <= '0;
      chain_rend  <= 1'b0;
      chain_flush <= 1'b0;
      chain_cell  <= '0;
      chain_qidx  <= '0;
    end else begin
      chain_rend  <= u_pipe.ret_chain && (u_pipe.s2_op.kind == OP_REND);
      chain_flush <= u_pipe.ret_chain && (u_pipe.s2_op.kind == OP_FLUSH);
      chain_cell  <= u_pipe.s2_op.cell_ptr;
      chain_qidx  <= u_pipe.s2_op.qidx;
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

  // Count each queue's frames that have a word in the reader's output and beats still to leave
  localparam int unsigned QUEUES = LLIDS + 1;
  localparam int unsigned OUT_WORDS = 8;

  logic  [3:0] out_frames       [QUEUES];
  logic  [3:0] out_frames_total;
  logic        out_starts;
  logic        out_ends;
  qidx_t       out_start_qidx;
  qidx_t       out_end_qidx;
  qidx_t       flush_qidx;
  qidx_t       flushed_qidx;
  qidx_t       leave_qidx;

  assign out_starts = u_reader.out_push && u_reader.out_in.sof;
  assign out_ends = rd_valid && rd_ready && rd_beat.beat.eof;
  assign out_start_qidx = to_qidx(u_reader.out_in.llid);
  assign out_end_qidx = to_qidx(rd_beat.llid);
  assign flush_qidx = to_qidx(u_pipe.s2_op.llid);
  assign flushed_qidx = to_qidx(flushed.llid);
  assign leave_qidx = to_qidx(rd_leave_llid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < QUEUES; queue++) out_frames[queue] <= '0;
      out_frames_total <= '0;
    end else begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        out_frames[queue] <= out_frames[queue] + 4'(out_starts && out_start_qidx == qidx_t'(queue))
            - 4'(out_ends && out_end_qidx == qidx_t'(queue));
      end
      out_frames_total <= out_frames_total + 4'(out_starts) - 4'(out_ends);
    end
  end

  // Check that every frame's last beat leaves once, and that the output never holds more frames
  // than it has words, which is what the leaving flag covers
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_ends |-> out_frames[out_end_qidx] != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_valid && rd_beat.beat.sof |-> out_frames[out_end_qidx] != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) 32'(out_frames_total) <= OUT_WORDS);

  // Check that no queue is flushed while a beat of its frames is still to leave
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) u_pipe.s2_op.kind == OP_FLUSH |-> out_frames[flush_qidx] == '0
      && !(rd_busy && rd_busy_llid == u_pipe.s2_op.llid));
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) flushed.valid |-> out_frames[flushed_qidx] == '0);

  // Check that the wait for a frame still leaving ends once its last beat is taken
  logic leave_clear;

  assign leave_clear = (out_frames[leave_qidx] == '0) && !(rd_busy && rd_busy_llid == rd_leave_llid);

  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $stable(
      rd_leave_llid
  ) && $past(
      leave_clear
  ) |-> !rd_leaving);

  // Check that free, returning and owned cells add up to the whole buffer
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) free_init_done |-> 32'(free_cells) + 32'(u_free.pending_cells) + 32'($countones(
      cell_owned
  )) == CELL_COUNT);
`endif

endmodule
