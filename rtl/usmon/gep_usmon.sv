// Burst monitor

module gep_usmon
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,
    output gep_irq_t     irq_evt,

    input gep_now_t       now,
    input gep_burst_evt_t burst_evt,
    input gep_reg_msg_t   reg_msg,
    input gep_gate_late_t gate_late,
    input gep_rx_delays_t rx_delay,

    // Window ring
    output logic              ring_rd_en,
    output logic        [7:0] ring_rd_slot,
    input  gep_window_t       ring_rd_data,
    input  logic        [7:0] ring_tail,
    output logic        [7:0] ring_head,

    output gep_wclose_t   wclose,
    output gep_llid_msg_t dereg,
    input  logic          dereg_ready
);

  localparam int unsigned AW = CFG.llid_aw;
  localparam int unsigned MISS_W = 8;

  // Name the registers
  typedef enum logic [15:0] {
    REG_TOL        = 16'd0,
    REG_MARGIN     = 16'd1,
    REG_MISS_LIMIT = 16'd2,
    REG_STATUS     = 16'd3
  } reg_e;

  // Describe a watched window, its times moved forward by the whole TQ of
  // its rate's receive delay
  typedef struct packed {
    logic [7:0]    slot;
    gep_llid_t     llid;
    gep_gen_t      gen;
    gep_win_kind_e kind;
    gep_phase_t    delay_phase;
    gep_time_t     arrival;
    gep_time_t     hold_until;   // end plus tolerance
    gep_time_t     close_at;     // end plus close margin
    logic          withdrawn;
    logic          served;
  } watch_t;

  // Describe a miss table entry
  typedef struct packed {
    logic              registered;
    gep_gen_t          gen;
    logic [MISS_W-1:0] misses;
  } miss_t;

  localparam int unsigned MISS_ENTRY_W = $bits(miss_t);

  typedef enum logic [2:0] {
    OUT_GOOD,
    OUT_EARLY,
    OUT_LATE,
    OUT_FOREIGN,
    OUT_MISS
  } outcome_e;

  // Hold the registers
  gep_len_t              tol;
  gep_len_t              margin;
  logic     [MISS_W-1:0] miss_limit;

  // Initialise the miss table and the slot flags
  localparam int unsigned INIT_COUNT = (CFG.llids > 256) ? CFG.llids : 256;
  localparam int unsigned INIT_W = $clog2(INIT_COUNT);

  logic [INIT_W-1:0] init_count;
  logic [    AW-1:0] init_index;

  assign init_index = AW'(init_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      init_count <= init_count + 1'b1;
      if (32'(init_count) == INIT_COUNT - 1) init_done <= 1'b1;
    end
  end

  // Watch the current, next and closing windows
  watch_t       cur;
  watch_t       nxt;
  watch_t       clo;
  logic         cur_valid;
  logic         nxt_valid;
  logic         clo_valid;

  // Fetch windows from the ring
  logic   [7:0] fetch_slot;
  logic         fetch_issue;
  logic         fl1_valid;
  logic   [7:0] fl1_slot;
  logic         fl1_withdrawn;
  logic         fl2_valid;
  logic   [7:0] fl2_slot;
  logic         fl2_withdrawn;
  logic         wd_rdata;
  logic         wd_q;
  logic         wd_we;
  logic   [7:0] wd_waddr;
  logic         wd_wdata;
  logic         late_to_ram;

  assign fetch_issue = init_done && !fl1_valid && !fl2_valid && (fetch_slot != ring_tail) &&
                       (!cur_valid || !nxt_valid) && !late_to_ram;
  assign ring_rd_en = fetch_issue;
  assign ring_rd_slot = fetch_slot;

  // Withdrawn flags by ring slot, cleared as each slot is fetched
  always_comb begin
    wd_we    = 1'b0;
    wd_waddr = fetch_slot;
    wd_wdata = 1'b0;
    if (!init_done) begin
      wd_we    = 1'b1;
      wd_waddr = init_count[7:0];
    end else if (late_to_ram) begin
      wd_we    = 1'b1;
      wd_waddr = gate_late.slot;
      wd_wdata = 1'b1;
    end else if (fetch_issue) begin
      wd_we = 1'b1;
    end
  end

  gep_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(1),
      .MACRO(1'b0)
  ) u_withdrawn_ram (
      .clk  (clk),
      .re   (fetch_issue),
      .raddr(fetch_slot),
      .rdata(wd_rdata),
      .we   (wd_we),
      .waddr(wd_waddr),
      .wdata(wd_wdata)
  );

  // Withdraw a window wherever it is
  logic late_hit_fl1;
  logic late_hit_fl2;
  logic late_hit_cur;
  logic late_hit_nxt;
  logic late_hit_clo;
  logic late_in_ring;

  assign late_hit_fl1 = gate_late.valid && fl1_valid && (gate_late.slot == fl1_slot);
  assign late_hit_fl2 = gate_late.valid && fl2_valid && (gate_late.slot == fl2_slot);
  assign late_hit_cur = gate_late.valid && cur_valid && (gate_late.slot == cur.slot);
  assign late_hit_nxt = gate_late.valid && nxt_valid && (gate_late.slot == nxt.slot);
  assign late_hit_clo = gate_late.valid && clo_valid && (gate_late.slot == clo.slot);
  assign late_in_ring = (8'(gate_late.slot - fetch_slot) < 8'(ring_tail - fetch_slot));
  assign late_to_ram  = gate_late.valid && init_done && late_in_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_slot    <= '0;
      fl1_valid     <= 1'b0;
      fl2_valid     <= 1'b0;
      fl1_withdrawn <= 1'b0;
      fl2_withdrawn <= 1'b0;
    end else begin
      fl1_valid     <= fetch_issue;
      fl2_valid     <= fl1_valid;
      fl1_withdrawn <= 1'b0;
      fl2_withdrawn <= fl1_withdrawn || late_hit_fl1;
      if (fetch_issue) fetch_slot <= fetch_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_issue) fl1_slot <= fetch_slot;
    if (fl1_valid) begin
      fl2_slot <= fl1_slot;
      wd_q     <= wd_rdata;
    end
  end

  // Add the whole TQ of each rate's delay to the tolerance and the margin
  // ahead of time, so the landing window needs no more adds in series
  localparam int unsigned OFFSET_W = LEN_W + 1;

  logic [RATES-1:0][OFFSET_W-1:0] hold_offset;
  logic [RATES-1:0][OFFSET_W-1:0] close_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_offset  <= '0;
      close_offset <= '0;
    end else begin
      for (int rate = 0; rate < RATES; rate++) begin
        hold_offset[rate]  <= OFFSET_W'(tol) + OFFSET_W'(rx_delay[rate].tq);
        close_offset[rate] <= OFFSET_W'(margin) + OFFSET_W'(rx_delay[rate].tq);
      end
    end
  end

  // Build the landing window
  watch_t land;
  gep_time_t land_end;
  gep_rx_delay_t land_delay;

  assign land_end   = ring_rd_data.arrival + TIME_W'(ring_rd_data.length);
  assign land_delay = rx_delay[ring_rd_data.rate];

  always_comb begin
    land.slot        = fl2_slot;
    land.llid        = ring_rd_data.llid;
    land.gen         = ring_rd_data.gen;
    land.kind        = ring_rd_data.kind;
    land.delay_phase = land_delay.phase;
    land.arrival     = ring_rd_data.arrival + TIME_W'(land_delay.tq);
    land.hold_until  = land_end + TIME_W'(hold_offset[ring_rd_data.rate]);
    land.close_at    = land_end + TIME_W'(close_offset[ring_rd_data.rate]);
    land.withdrawn   = wd_q || fl2_withdrawn || late_hit_fl2;
    land.served      = 1'b0;
  end

  // Match the first frame of a burst
  logic      first_frame;
  logic      cur_disc;
  logic      nxt_disc;
  logic      hit_cur;
  logic      hit_nxt;
  logic      accept_disc;
  logic      foreign;
  gep_gen_t  target_gen;
  logic      target_served;
  gep_time_t arrival_cur;
  gep_time_t arrival_nxt;
  logic      borrow_cur;
  logic      borrow_nxt;

  assign first_frame = burst_evt.valid && burst_evt.burst_first && core_ready;
  assign cur_disc = cur_valid && !cur.withdrawn && (cur.kind == WIN_DISCOVERY);
  assign nxt_disc = nxt_valid && !nxt.withdrawn && (nxt.kind == WIN_DISCOVERY);
  assign hit_cur = cur_valid && !cur.withdrawn && (cur.kind == WIN_NORMAL) &&
                   (burst_evt.llid == cur.llid);
  assign hit_nxt = !hit_cur && nxt_valid && !nxt.withdrawn &&
                   (nxt.kind == WIN_NORMAL) && (burst_evt.llid == nxt.llid);
  assign accept_disc = (burst_evt.llid == LLID_BCAST) && (cur_disc || (!cur_valid && nxt_disc) ||
                       (cur_valid && !hit_cur && nxt_disc));
  assign foreign = !hit_cur && !hit_nxt && !accept_disc;
  assign target_gen = hit_cur ? cur.gen : nxt.gen;
  assign target_served = hit_cur ? cur.served : nxt.served;

  // Move the arrival back by the window's delay. The whole TQ are already in
  // the window's arrival, and the borrow that the remaining clocks take from
  // the arrival's phase is applied at the tolerance test.
  assign borrow_cur = burst_evt.phase < cur.delay_phase;
  assign borrow_nxt = burst_evt.phase < nxt.delay_phase;
  assign arrival_cur = burst_evt.arrival - cur.arrival;
  assign arrival_nxt = burst_evt.arrival - nxt.arrival;

  logic      judge_valid;
  logic      judge_foreign;
  gep_llid_t judge_llid;
  gep_gen_t  judge_gen;
  logic      judge_hit_cur;
  gep_time_t judge_diff_cur;
  gep_time_t judge_diff_nxt;
  gep_time_t judge_diff;
  logic      judge_borrow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_valid   <= 1'b0;
      judge_foreign <= 1'b0;
    end else begin
      judge_valid   <= first_frame && (foreign || ((hit_cur || hit_nxt) && !target_served));
      judge_foreign <= foreign;
    end
  end

  always_ff @(posedge clk) begin
    judge_llid <= burst_evt.llid;
    judge_gen <= target_gen;
    judge_hit_cur <= hit_cur;
    judge_diff_cur <= arrival_cur;
    judge_diff_nxt <= arrival_nxt;
    judge_borrow <= hit_cur ? borrow_cur : borrow_nxt;
  end

  // Pick the matched window a stage after both subtractions, because the
  // window match and a subtraction in series miss the cycle.
  assign judge_diff = judge_hit_cur ? judge_diff_cur : judge_diff_nxt;

  // Classify against the tolerance. With a borrow the moved difference is one
  // less, so early also takes a sum of zero and late leaves out a test of -1.
  outcome_e  judge_outcome;
  gep_time_t early_test;
  gep_time_t late_test;
  logic      is_early;
  logic      is_late;

  assign early_test = judge_diff + TIME_W'(tol);
  assign late_test  = TIME_W'(tol) - judge_diff;
  assign is_early   = early_test[TIME_W-1] || (judge_borrow && (early_test == '0));
  assign is_late    = late_test[TIME_W-1] && !(judge_borrow && (&late_test));

  always_comb begin
    if (judge_foreign) judge_outcome = OUT_FOREIGN;
    else if (is_early) judge_outcome = OUT_EARLY;
    else if (is_late) judge_outcome = OUT_LATE;
    else judge_outcome = OUT_GOOD;
  end

  // Advance the watched windows
  logic      cur_done;
  logic      clo_due;
  logic      clo_close;
  watch_t    cur_upd;
  watch_t    nxt_upd;
  watch_t    clo_upd;
  gep_time_t cur_left;
  gep_time_t clo_left;
  logic      cur_borrow;
  logic      clo_borrow;

  // Move local time back by each window's delay in the same way
  assign cur_borrow = now.phase < cur.delay_phase;
  assign clo_borrow = now.phase < clo.delay_phase;
  assign cur_left = now.tq - cur.hold_until - TIME_W'(cur_borrow);
  assign clo_left = now.tq - clo.close_at - TIME_W'(clo_borrow);
  assign cur_done = cur_valid && !cur_left[TIME_W-1];
  assign clo_due = clo_valid && !clo_left[TIME_W-1];

  // A closing window gives way at once when the next one must take its place
  assign clo_close = clo_due || (clo_valid && cur_done);

  always_comb begin
    cur_upd = cur;
    nxt_upd = nxt;
    clo_upd = clo;
    if (first_frame && hit_cur) cur_upd.served = 1'b1;
    if (first_frame && hit_nxt) nxt_upd.served = 1'b1;
    if (late_hit_cur) cur_upd.withdrawn = 1'b1;
    if (late_hit_nxt) nxt_upd.withdrawn = 1'b1;
    if (late_hit_clo) clo_upd.withdrawn = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      nxt_valid <= 1'b0;
      clo_valid <= 1'b0;
    end else begin
      if (cur_done) begin
        clo_valid <= 1'b1;
        cur_valid <= nxt_valid || fl2_valid;
        nxt_valid <= nxt_valid && fl2_valid;
      end else begin
        if (clo_close) clo_valid <= 1'b0;
        if (fl2_valid) begin
          if (!cur_valid) cur_valid <= 1'b1;
          else nxt_valid <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cur_done) begin
      clo <= cur_upd;
      cur <= nxt_valid ? nxt_upd : land;
      if (nxt_valid) nxt <= land;
    end else begin
      clo <= clo_upd;
      cur <= cur_valid ? cur_upd : land;
      nxt <= (cur_valid && !nxt_valid) ? land : nxt_upd;
    end
  end

  // Close the window and free its slot
  logic close_miss;

  assign close_miss = clo_close && (clo.kind == WIN_NORMAL) && !clo_upd.withdrawn && !clo.served;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head <= '0;
      wclose    <= '0;
    end else begin
      wclose.valid <= clo_close && (clo.kind == WIN_NORMAL);
      wclose.llid  <= clo.llid;
      wclose.gen   <= clo.gen;
      if (clo_close) ring_head <= clo.slot + 1'b1;
    end
  end

  // Queue outcomes for the miss table
  localparam int unsigned REGQ_W = LLID_W + GEN_W + 1;
  localparam int unsigned OUTQ_W = 3 + LLID_W + GEN_W;

  logic              regq_empty;
  logic              regq_full;
  logic              regq_pop;
  logic [REGQ_W-1:0] regq_data;
  logic              missq_empty;
  logic              missq_full;
  logic              missq_pop;
  logic [OUTQ_W-1:0] missq_data;
  logic              burstq_empty;
  logic              burstq_full;
  logic              burstq_pop;
  logic [OUTQ_W-1:0] burstq_data;
  logic [       2:0] unused_regq_count;
  logic [       2:0] unused_missq_count;
  logic [       2:0] unused_burstq_count;

  gep_fifo #(
      .WIDTH(REGQ_W),
      .DEPTH(4)
  ) u_reg_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (reg_msg.valid && init_done),
      .wdata({reg_msg.llid, reg_msg.gen, reg_msg.registered}),
      .pop  (regq_pop),
      .rdata(regq_data),
      .empty(regq_empty),
      .full (regq_full),
      .count(unused_regq_count)
  );

  gep_fifo #(
      .WIDTH(OUTQ_W),
      .DEPTH(4)
  ) u_miss_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (close_miss),
      .wdata({OUT_MISS, clo.llid, clo.gen}),
      .pop  (missq_pop),
      .rdata(missq_data),
      .empty(missq_empty),
      .full (missq_full),
      .count(unused_missq_count)
  );

  gep_fifo #(
      .WIDTH(OUTQ_W),
      .DEPTH(4)
  ) u_burst_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (judge_valid),
      .wdata({judge_outcome, judge_llid, judge_gen}),
      .pop  (burstq_pop),
      .rdata(burstq_data),
      .empty(burstq_empty),
      .full (burstq_full),
      .count(unused_burstq_count)
  );

  // Decode configuration access
  logic cfg_hit;
  logic cfg_done;
  logic cfg_reg_hit;
  logic cfg_tbl_hit;
  logic cfg_tbl_bad;
  logic cfg_rd_wait;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_USMON) && !cfg_done && init_done;
  assign cfg_reg_hit = cfg_hit && !cfg_req.is_table;
  assign cfg_tbl_hit = cfg_hit && cfg_req.is_table;
  assign cfg_tbl_bad = (cfg_req.table_id != 4'd0) || cfg_req.write ||
                       (32'(cfg_req.index) >= CFG.llids);

  // Run the miss table engine
  typedef enum logic [1:0] {
    M_IDLE,
    M_WAIT,
    M_APPLY,
    M_CFG
  } mstate_e;

  mstate_e                mstate;
  outcome_e               op_outcome;
  logic      [    AW-1:0] op_llid;
  gep_gen_t               op_gen;
  miss_t                  entry_q;
  logic                   miss_en;
  logic                   miss_we;
  logic      [    AW-1:0] miss_addr;
  miss_t                  miss_wdata;
  miss_t                  miss_rdata;
  logic                   op_current;
  logic      [MISS_W-1:0] misses_inc;
  logic                   limit_hit;
  outcome_e               pick_outcome;
  gep_llid_t              pick_llid;
  gep_gen_t               pick_gen;
  logic                   pick_valid;
  logic                   cfg_tbl_go;

  assign cfg_tbl_go = cfg_tbl_hit && !cfg_tbl_bad && (mstate == M_IDLE);
  assign regq_pop = (mstate == M_IDLE) && !cfg_tbl_go && !regq_empty;
  assign missq_pop = (mstate == M_IDLE) && !cfg_tbl_go && regq_empty && !missq_empty;
  assign burstq_pop = (mstate == M_IDLE) && !cfg_tbl_go && regq_empty && missq_empty &&
                      !burstq_empty;
  assign pick_valid = missq_pop || burstq_pop;
  assign {pick_outcome, pick_llid, pick_gen} = missq_pop ? missq_data : burstq_data;

  assign op_current = entry_q.registered && (entry_q.gen == op_gen);
  assign misses_inc = entry_q.misses + 1'b1;
  assign limit_hit = (miss_limit != '0) && (misses_inc >= miss_limit);

  always_comb begin
    miss_en    = 1'b0;
    miss_we    = 1'b0;
    miss_addr  = op_llid;
    miss_wdata = entry_q;
    if (!init_done) begin
      miss_en    = 32'(init_count) < CFG.llids;
      miss_we    = miss_en;
      miss_addr  = init_index;
      miss_wdata = '0;
    end else if (cfg_tbl_go) begin
      miss_en   = 1'b1;
      miss_addr = cfg_req.index[AW-1:0];
    end else if (regq_pop) begin
      miss_en    = 1'b1;
      miss_we    = 1'b1;
      miss_addr  = regq_data[GEN_W+1+:AW];
      miss_wdata = '{registered: regq_data[0], gen: regq_data[GEN_W:1], misses: '0};
    end else if (pick_valid && (pick_outcome != OUT_FOREIGN)) begin
      miss_en   = 1'b1;
      miss_addr = pick_llid[AW-1:0];
    end else if (mstate == M_APPLY) begin
      miss_en = op_current && ((op_outcome == OUT_GOOD) || (op_outcome == OUT_MISS));
      miss_we = miss_en;
      // Keep the count when gep_mpcp cannot take the deregistration, so the next miss retries
      if (op_outcome != OUT_MISS) miss_wdata.misses = '0;
      else if (!limit_hit) miss_wdata.misses = misses_inc;
      else if (dereg_ready) miss_wdata.misses = '0;
    end
  end

  gep_ram_sp #(
      .DEPTH(CFG.llids),
      .WIDTH(MISS_ENTRY_W),
      .MACRO(1'b1)
  ) u_miss_ram (
      .clk  (clk),
      .en   (miss_en),
      .we   (miss_we),
      .addr (miss_addr),
      .wdata(miss_wdata),
      .rdata(miss_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mstate     <= M_IDLE;
      op_outcome <= OUT_GOOD;
      op_llid    <= '0;
      op_gen     <= '0;
      cnt_evt    <= '0;
      irq_evt    <= '0;
      dereg      <= '0;
    end else begin
      cnt_evt <= '0;
      irq_evt <= '0;
      dereg   <= '0;
      case (mstate)
        M_IDLE: begin
          if (cfg_tbl_go) begin
            mstate <= M_CFG;
          end else if (pick_valid) begin
            op_outcome <= pick_outcome;
            op_llid    <= pick_llid[AW-1:0];
            op_gen     <= pick_gen;
            if (pick_outcome == OUT_FOREIGN) begin
              cnt_evt.valid <= 1'b1;
              cnt_evt.id    <= CNT_USMON_FOREIGN;
              cnt_evt.llid  <= pick_llid;
            end else begin
              mstate <= M_WAIT;
            end
          end
        end
        M_WAIT:  mstate <= M_APPLY;
        M_APPLY: begin
          mstate <= M_IDLE;
          if (op_current) begin
            cnt_evt.llid <= LLID_W'(op_llid);
            case (op_outcome)
              OUT_EARLY: begin
                cnt_evt.valid <= 1'b1;
                cnt_evt.id    <= CNT_USMON_EARLY;
              end
              OUT_LATE: begin
                cnt_evt.valid <= 1'b1;
                cnt_evt.id    <= CNT_USMON_LATE;
              end
              OUT_MISS: begin
                cnt_evt.valid <= 1'b1;
                cnt_evt.id    <= CNT_USMON_MISSING;
                if (limit_hit && dereg_ready) begin
                  dereg.valid             <= 1'b1;
                  dereg.llid              <= LLID_W'(op_llid);
                  irq_evt[IRQ_BURST_MISS] <= 1'b1;
                end
              end
              default: ;
            endcase
          end
        end
        default: mstate <= M_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (mstate == M_WAIT) entry_q <= miss_rdata;
  end

  // Answer registers and tables
  logic [31:0] reg_rdata;
  logic        reg_known;
  logic        reg_writable;

  always_comb begin
    reg_rdata    = '0;
    reg_known    = 1'b1;
    reg_writable = 1'b1;
    case (cfg_req.index)
      REG_TOL:        reg_rdata = 32'(tol);
      REG_MARGIN:     reg_rdata = 32'(margin);
      REG_MISS_LIMIT: reg_rdata = 32'(miss_limit);
      REG_STATUS: begin
        reg_rdata    = {init_done, 23'd0, ring_head};
        reg_writable = 1'b0;
      end
      default:        reg_known = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tol        <= 16'd8;
      margin     <= 16'd16;
      miss_limit <= 8'd8;
    end else if (cfg_reg_hit && cfg_req.write) begin
      case (cfg_req.index)
        REG_TOL:        tol <= cfg_req.wdata[15:0];
        REG_MARGIN:     margin <= cfg_req.wdata[15:0];
        REG_MISS_LIMIT: miss_limit <= cfg_req.wdata[MISS_W-1:0];
        default:        ;
      endcase
    end
  end

  gep_cfg_answer #(
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t),
      .TABLE_W  (MISS_ENTRY_W)
  ) u_cfg_answer (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_req     (cfg_req),
      .reg_hit     (cfg_reg_hit),
      .reg_rdata   (reg_rdata),
      .reg_known   (reg_known),
      .reg_writable(reg_writable),
      .tbl_hit     (cfg_tbl_hit),
      .tbl_bad     (cfg_tbl_bad),
      .tbl_go      (cfg_tbl_go),
      .tbl_rdata   (miss_rdata),
      .cfg_rsp     (cfg_rsp),
      .cfg_done    (cfg_done),
      .read_wait   (cfg_rd_wait)
  );

  // Mark unused input fields
  logic unused_inputs;

  assign unused_inputs = ^{burst_evt.accepted, gate_late.llid, reg_msg.rate, land_delay.clocks,
                           regq_full, missq_full, burstq_full, regq_data};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_ring_read_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    ring_rd_en |-> (8'(ring_rd_slot - ring_head) < 8'(ring_tail - ring_head)));

  a_close_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) clo_close |-> clo.slot == ring_head);

  a_land_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) fl2_valid |-> !(cur_valid && nxt_valid));

  a_wclose_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) wclose.valid |=> !wclose.valid || $past(
      clo_close
  ));

  a_dereg_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) dereg.valid |-> $past(dereg_ready));

  a_dereg_with_irq :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) dereg.valid |-> irq_evt[IRQ_BURST_MISS]);

  // The writers never look at full, so a push must find room without the
  // help of a pop in the same cycle.
  a_reg_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) reg_msg.valid && init_done |-> !regq_full);

  a_miss_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) close_miss |-> !missq_full);

  a_burst_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) judge_valid |-> !burstq_full);

  a_cfg_read_return :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_rd_wait == (mstate == M_CFG));

  a_delay_phase_in_tq :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(rx_delay[RATE_10G].phase) < CLOCKS_PER_TQ && 32'(rx_delay[RATE_1G].phase) < CLOCKS_PER_TQ);

  a_no_event_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !init_done |-> !cnt_evt.valid && !wclose.valid);
`endif

endmodule
