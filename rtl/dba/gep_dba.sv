// Dynamic bandwidth allocator

module gep_dba
  import gep_pkg::*;
  import gep_dba_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type grant_t = gep_grant_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,

    input gep_now_t now,
    input logic     now_loaded,

    // Messages
    input  gep_report_t   report,
    input  gep_reg_msg_t  reg_msg,
    output gep_llid_msg_t retired,
    input  gep_wclose_t   wclose,

    // Timeline
    output grant_t    grant,
    output logic      grant_valid,
    input  logic      grant_ready,
    input  gep_time_t timeline_end
);

  localparam int unsigned AW = CFG.llid_aw;
  localparam logic [TIME_W:0] HALF_RANGE = 33'h0_8000_0000;

  // Tell whether a time lies in [low, high) modulo 2^32 by comparisons, without a subtraction
  function automatic logic time_in(gep_time_t at, logic [TIME_W:0] low, logic [TIME_W:0] high);
    return (at >= low[TIME_W-1:0]) ^ (at >= high[TIME_W-1:0]) ^ (low[TIME_W] != high[TIME_W]);
  endfunction

  assign cnt_evt = '0;

  // Registers
  logic                  poll_en;
  logic                  disc_en;
  logic      [RATES-1:0] disc_rates;
  gep_time_t             disc_period;
  gep_len_t  [RATES-1:0] disc_lens;
  gep_len_t  [RATES-1:0] report_lens;
  gep_len_t  [RATES-1:0] max_frames;
  gep_time_t             ahead_limit;
  gep_time_t             cycle_len;
  gep_time_t             excess_len;

  // Initialise the tables
  logic      [   AW-1:0] init_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      init_index <= init_index + 1'b1;
      if (32'(init_index) == CFG.llids - 1) init_done <= 1'b1;
    end
  end

  // Name the engine states
  typedef enum logic [4:0] {
    E_IDLE,
    E_MSG_RD,
    E_MSG_WAIT,
    E_MSG_APPLY,
    E_LINK_RD,
    E_LINK_WAIT,
    E_LINK_WR,
    E_VIS_RD,
    E_VIS_WAIT,
    E_VIS_DECIDE,
    E_VIS_MUL,
    E_VIS_ADD,
    E_VIS_SIZE,
    E_VIS_PIPE,
    E_VIS_WRITE,
    E_GRANT_OUT
  } state_e;

  typedef enum logic [1:0] {
    OP_WCLOSE,
    OP_REG,
    OP_DEREG
  } op_e;

  state_e             state;
  op_e                op_kind;
  logic      [AW-1:0] op_llid;
  gep_gen_t           op_gen;
  gep_rate_e          op_rate;

  // Track the polling list
  logic      [AW-1:0] cur;
  logic      [AW-1:0] prev;
  logic      [  AW:0] count;
  logic      [AW-1:0] link_next;

  // Queue the messages
  localparam int unsigned WCLOSE_W = LLID_W + GEN_W;
  localparam int unsigned REGMSG_W = LLID_W + GEN_W + 2;

  logic                wc_empty;
  logic                wc_full;
  logic                wc_pop;
  logic [WCLOSE_W-1:0] wc_data;
  logic                rm_empty;
  logic                rm_full;
  logic                rm_pop;
  logic [REGMSG_W-1:0] rm_data;
  logic [         2:0] unused_wc_count;
  logic [         2:0] unused_rm_count;

  gep_fifo #(
      .WIDTH(WCLOSE_W),
      .DEPTH(4)
  ) u_wclose_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (wclose.valid && init_done),
      .wdata({wclose.llid, wclose.gen}),
      .pop  (wc_pop),
      .rdata(wc_data),
      .empty(wc_empty),
      .full (wc_full),
      .count(unused_wc_count)
  );

  gep_fifo #(
      .WIDTH(REGMSG_W),
      .DEPTH(4)
  ) u_reg_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (reg_msg.valid && init_done),
      .wdata({reg_msg.llid, reg_msg.gen, reg_msg.rate, reg_msg.registered}),
      .pop  (rm_pop),
      .rdata(rm_data),
      .empty(rm_empty),
      .full (rm_full),
      .count(unused_rm_count)
  );

  // Run the pacing and discovery timers
  gep_time_t lead_sum;
  gep_time_t lead_carry;
  logic      ahead_stop;
  gep_time_t disc_last;
  logic      disc_started;
  logic      disc_due;
  gep_time_t cycle_start;
  logic      cycle_reload;
  gep_time_t excess_left;
  logic      disc_on;
  logic      disc_issue;
  logic      disc_second;
  logic      budget_reload;

  // A discovery needs at least one rate, so an empty mask holds the timer as DISC_EN clear does
  assign disc_on = disc_en && (disc_rates != '0);

  // Add timeline_end, ~now, ~ahead_limit and one in carry-save form, as both times are ports.
  // With a limit under 2^31, a lead with bit 31 clear exceeds it exactly when the sum carries out.
  assign lead_sum = timeline_end ^ ~now.tq ^ ~ahead_limit;
  assign lead_carry = (timeline_end & ~now.tq) | ((timeline_end ^ ~now.tq) & ~ahead_limit);

  // A load of local time restarts both periods at the loaded time. The compares skip the first
  // loaded cycle, because their stamps still hold the old time base in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_stop   <= 1'b0;
      disc_due     <= 1'b0;
      cycle_reload <= 1'b0;
      disc_last    <= '0;
      disc_started <= 1'b0;
    end else begin
      ahead_stop <= !ahead_limit[TIME_W-1] && (lead_sum >= ~(lead_carry << 1)) &&
          (timeline_end[TIME_W-1] ^ now.tq[TIME_W-1] ^
           (timeline_end[TIME_W-2:0] >= now.tq[TIME_W-2:0]));
      disc_due <= disc_on && !disc_issue && (!disc_started ||
                                             !now_loaded && !disc_period[TIME_W-1] && time_in(
          now.tq, (TIME_W + 1)'(disc_last) + disc_period, (TIME_W + 1)'(disc_last) + HALF_RANGE
      ));
      cycle_reload <= !cycle_reload && !now_loaded && !cycle_len[TIME_W-1] && time_in(
          now.tq, (TIME_W + 1)'(cycle_start) + cycle_len, (TIME_W + 1)'(cycle_start) + HALF_RANGE
      );
      if (!disc_on || disc_issue) begin
        disc_last    <= now.tq;
        disc_started <= disc_on;
      end else if (now_loaded) begin
        disc_last <= now.tq;
      end
    end
  end

  assign budget_reload = cycle_reload || now_loaded;

  // Instantiate the tables
  logic          svc_en;
  logic          svc_we;
  logic [AW-1:0] svc_addr;
  svc_t          svc_wdata;
  svc_t          svc_rdata;
  logic          alw_en;
  logic          alw_we;
  logic [AW-1:0] alw_addr;
  alw_t          alw_wdata;
  alw_t          alw_rdata;
  logic          rpt_re;
  logic [AW-1:0] rpt_raddr;
  rpt_t          rpt_rdata;
  logic          rpt_we;
  logic [AW-1:0] rpt_waddr;
  rpt_t          rpt_wdata;

  gep_ram_sp #(
      .DEPTH(CFG.llids),
      .WIDTH(SVC_W),
      .MACRO(1'b1)
  ) u_svc_ram (
      .clk  (clk),
      .en   (svc_en),
      .we   (svc_we),
      .addr (svc_addr),
      .wdata(svc_wdata),
      .rdata(svc_rdata)
  );

  gep_ram_sp #(
      .DEPTH(CFG.llids),
      .WIDTH(ALW_W),
      .MACRO(1'b1)
  ) u_alw_ram (
      .clk  (clk),
      .en   (alw_en),
      .we   (alw_we),
      .addr (alw_addr),
      .wdata(alw_wdata),
      .rdata(alw_rdata)
  );

  gep_ram_1r1w #(
      .DEPTH(CFG.llids),
      .WIDTH(RPT_W),
      .MACRO(1'b1)
  ) u_rpt_ram (
      .clk  (clk),
      .re   (rpt_re),
      .raddr(rpt_raddr),
      .rdata(rpt_rdata),
      .we   (rpt_we),
      .waddr(rpt_waddr),
      .wdata(rpt_wdata)
  );

  // Write reports as they arrive
  always_comb begin
    rpt_we    = 1'b0;
    rpt_waddr = report.llid[AW-1:0];
    rpt_wdata = '{gen: report.gen, sets: report.sets, total: report.total};
    if (!init_done) begin
      rpt_we    = 1'b1;
      rpt_waddr = init_index;
      rpt_wdata = '0;
    end else if (report.valid && (32'(report.llid) < CFG.llids)) begin
      rpt_we = 1'b1;
    end
  end

  // Hold the entry being worked on
  svc_t svc_q;
  rpt_t rpt_q;
  alw_t alw_q;
  svc_t svc_next;
  logic vis_unlink;

  // Answer registers and tables
  logic cfg_port_free;
  logic cfg_tbl_go;
  logic engine_svc;
  logic engine_vis_rd;

  // The engine owns the ports in its read and write states, so software waits
  // at most one cycle for a free port.
  assign engine_vis_rd = (state == E_VIS_RD);
  assign engine_svc = (state == E_MSG_RD) || (state == E_MSG_APPLY) || (state == E_LINK_RD) ||
                      (state == E_LINK_WR) || (state == E_VIS_RD) || (state == E_VIS_WRITE) ||
                      ((state == E_VIS_DECIDE) && vis_unlink);
  assign cfg_port_free = !engine_svc && !engine_vis_rd;

  gep_dba_regs #(
      .CFG      (CFG),
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .count        (count),
      .cfg_req      (cfg_req),
      .cfg_rsp      (cfg_rsp),
      .cfg_port_free(cfg_port_free),
      .cfg_tbl_go   (cfg_tbl_go),
      .svc_rdata    (svc_rdata),
      .alw_rdata    (alw_rdata),
      .rpt_rdata    (rpt_rdata),
      .poll_en      (poll_en),
      .disc_en      (disc_en),
      .disc_rates   (disc_rates),
      .disc_period  (disc_period),
      .disc_lens    (disc_lens),
      .report_lens  (report_lens),
      .max_frames   (max_frames),
      .ahead_limit  (ahead_limit),
      .cycle_len    (cycle_len),
      .excess_len   (excess_len)
  );

  // Refill the tokens and size the grant
  gep_time_t            visit_now;
  logic     [TOK_W-1:0] gtok_new;
  logic     [TOK_W-1:0] ptok_new;
  logic                 size_done;
  gep_len_t             size_length;
  gep_len_t             size_data;
  gep_len_t             size_gused;
  gep_len_t             size_pused;
  gep_len_t             size_allow;
  gep_len_t             size_report;
  gep_len_t             size_report_len;

  assign vis_unlink = svc_q.leaving && !svc_q.outstanding;

  gep_dba_refill u_refill (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .step_decide    (state == E_VIS_DECIDE),
      .step_mul       (state == E_VIS_MUL),
      .step_add       (state == E_VIS_ADD),
      .step_size      (state == E_VIS_SIZE),
      .svc_q          (svc_q),
      .rpt_q          (rpt_q),
      .alw_q          (alw_q),
      .excess_left    (excess_left),
      .max_frames     (max_frames),
      .report_lens    (report_lens),
      .gtok_new       (gtok_new),
      .ptok_new       (ptok_new),
      .size_done      (size_done),
      .size_length    (size_length),
      .size_data      (size_data),
      .size_gused     (size_gused),
      .size_pused     (size_pused),
      .size_allow     (size_allow),
      .size_report    (size_report),
      .size_report_len(size_report_len)
  );

  // Share the table ports
  always_comb begin
    svc_en    = 1'b0;
    svc_we    = 1'b0;
    svc_addr  = cur;
    svc_wdata = svc_next;
    alw_en    = 1'b0;
    alw_we    = 1'b0;
    alw_addr  = cur;
    alw_wdata = alw_t'(cfg_req.wdata[ALW_W-1:0]);
    rpt_re    = 1'b0;
    rpt_raddr = cur;

    if (!init_done) begin
      svc_en    = 1'b1;
      svc_we    = 1'b1;
      svc_addr  = init_index;
      svc_wdata = '0;
      alw_en    = 1'b1;
      alw_we    = 1'b1;
      alw_addr  = init_index;
      alw_wdata = ALW_RESET;
    end else begin
      case (state)
        E_MSG_RD: begin
          svc_en   = 1'b1;
          svc_addr = op_llid;
        end
        E_MSG_APPLY: begin
          svc_en   = 1'b1;
          svc_we   = 1'b1;
          svc_addr = op_llid;
        end
        E_LINK_RD: begin
          svc_en   = 1'b1;
          svc_addr = prev;
        end
        E_LINK_WR: begin
          svc_en   = 1'b1;
          svc_we   = 1'b1;
          svc_addr = prev;
        end
        E_VIS_RD: begin
          svc_en = 1'b1;
          alw_en = 1'b1;
          rpt_re = 1'b1;
        end
        E_VIS_DECIDE: begin
          svc_en = vis_unlink;
          svc_we = vis_unlink;
        end
        E_VIS_WRITE: begin
          svc_en = 1'b1;
          svc_we = 1'b1;
        end
        default: ;
      endcase

      if (cfg_tbl_go) begin
        case (tbl_e'(cfg_req.table_id))
          TBL_ALLOWANCE: begin
            alw_en   = 1'b1;
            alw_we   = cfg_req.write;
            alw_addr = cfg_req.index[AW-1:0];
          end
          TBL_SERVICE: begin
            svc_en   = 1'b1;
            svc_addr = cfg_req.index[AW-1:0];
          end
          default: begin
            rpt_re    = 1'b1;
            rpt_raddr = cfg_req.index[AW-1:0];
          end
        endcase
      end
    end
  end

  // Build the service word to write
  always_comb begin
    svc_next = svc_q;
    case (state)
      E_MSG_APPLY: begin
        case (op_kind)
          OP_WCLOSE: begin
            if (svc_q.linked && (svc_q.gen == op_gen)) svc_next.outstanding = 1'b0;
          end
          OP_REG: begin
            svc_next.rate        = op_rate;
            svc_next.gen         = op_gen;
            svc_next.outstanding = 1'b0;
            svc_next.leaving     = 1'b0;
            svc_next.gtok        = '0;
            svc_next.ptok        = '0;
            svc_next.last        = now.tq;
            if (!svc_q.linked) begin
              svc_next.linked = 1'b1;
              svc_next.next   = NEXT_W'((count == '0) ? op_llid : cur);
            end
          end
          default: begin
            if (svc_q.linked) svc_next.leaving = 1'b1;
          end
        endcase
      end
      E_LINK_WR: svc_next.next = NEXT_W'(link_next);
      E_VIS_DECIDE: begin
        svc_next.linked  = 1'b0;
        svc_next.leaving = 1'b0;
      end
      E_VIS_WRITE: begin
        svc_next.gtok        = gtok_new - {size_gused, {FRAC_W{1'b0}}};
        svc_next.ptok        = ptok_new - {size_pused, {FRAC_W{1'b0}}};
        svc_next.last        = visit_now;
        svc_next.outstanding = 1'b1;
      end
      default:   ;
    endcase
  end

  // Run the visit engine
  logic retire_now;
  logic [AW-1:0] retire_llid;

  assign wc_pop = (state == E_IDLE) && init_done && !wc_empty;
  assign rm_pop = (state == E_IDLE) && init_done && wc_empty && !rm_empty;

  // Issue no discovery in the first loaded cycle, whose due flag comes from the old time base
  assign disc_issue = (state == E_IDLE) && init_done && core_ready && !now_loaded && wc_empty &&
                      rm_empty && disc_due && (disc_rates != '0) && !ahead_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= E_IDLE;
      op_kind     <= OP_WCLOSE;
      op_llid     <= '0;
      op_gen      <= '0;
      op_rate     <= RATE_10G;
      disc_second <= 1'b0;
      cur         <= '0;
      prev        <= '0;
      count       <= '0;
      link_next   <= '0;
      grant_valid <= 1'b0;
      grant       <= '0;
      excess_left <= 32'd15625;
      cycle_start <= '0;
      retire_now  <= 1'b0;
      retire_llid <= '0;
    end else begin
      retire_now <= 1'b0;

      // Reload the excess budget once per cycle and at a load
      if (budget_reload) begin
        excess_left <= excess_len;
        cycle_start <= now.tq;
      end

      case (state)
        E_IDLE: begin
          if (wc_pop) begin
            op_kind <= OP_WCLOSE;
            op_llid <= wc_data[GEN_W+:AW];
            op_gen  <= wc_data[GEN_W-1:0];
            state   <= E_MSG_RD;
          end else if (rm_pop) begin
            op_kind <= rm_data[0] ? OP_REG : OP_DEREG;
            op_rate <= gep_rate_e'(rm_data[1]);
            op_llid <= rm_data[GEN_W+2+:AW];
            op_gen  <= rm_data[GEN_W+1:2];
            state   <= E_MSG_RD;
          end else if (disc_issue) begin
            grant.llid  <= LLID_BCAST;
            grant.gen   <= '0;
            grant.kind  <= WIN_DISCOVERY;
            grant_valid <= 1'b1;
            state       <= E_GRANT_OUT;
            if (disc_rates[RATE_10G]) begin
              grant.length <= disc_lens[RATE_10G];
              grant.rate   <= RATE_10G;
              disc_second  <= disc_rates[RATE_1G];
            end else begin
              grant.length <= disc_lens[RATE_1G];
              grant.rate   <= RATE_1G;
              disc_second  <= 1'b0;
            end
          end else if (init_done && core_ready && poll_en && (count != '0) && !ahead_stop) begin
            state <= E_VIS_RD;
          end
        end

        // Apply a message to one service entry
        E_MSG_RD:   state <= E_MSG_WAIT;
        E_MSG_WAIT: state <= E_MSG_APPLY;
        E_MSG_APPLY: begin
          state <= E_IDLE;
          case (op_kind)
            OP_REG: begin
              if (!svc_q.linked) begin
                if (count == '0) begin
                  cur   <= op_llid;
                  prev  <= op_llid;
                  count <= 1;
                end else begin
                  link_next <= op_llid;
                  count     <= count + 1'b1;
                  state     <= E_LINK_RD;
                end
              end
            end
            OP_DEREG: begin
              if (!svc_q.linked) begin
                retire_now  <= 1'b1;
                retire_llid <= op_llid;
              end
            end
            default: ;
          endcase
        end

        // Point the previous entry at a new successor
        E_LINK_RD:   state <= E_LINK_WAIT;
        E_LINK_WAIT: state <= E_LINK_WR;
        E_LINK_WR: begin
          state <= E_IDLE;
          if (op_kind == OP_REG) prev <= op_llid;
        end

        // Visit the link at the head of the walk
        E_VIS_RD:   state <= E_VIS_WAIT;
        E_VIS_WAIT: state <= E_VIS_DECIDE;
        E_VIS_DECIDE: begin
          if (vis_unlink) begin
            retire_now  <= 1'b1;
            retire_llid <= cur;
            count       <= count - 1'b1;
            if (count == 1) begin
              state <= E_IDLE;
            end else begin
              op_kind   <= OP_DEREG;
              link_next <= svc_q.next[AW-1:0];
              cur       <= svc_q.next[AW-1:0];
              state     <= E_LINK_RD;
            end
          end else if (svc_q.outstanding) begin
            prev  <= cur;
            cur   <= svc_q.next[AW-1:0];
            state <= E_IDLE;
          end else begin
            state <= E_VIS_MUL;
          end
        end
        E_VIS_MUL:  state <= E_VIS_ADD;
        E_VIS_ADD:  state <= E_VIS_SIZE;
        E_VIS_SIZE: state <= E_VIS_PIPE;
        E_VIS_PIPE: begin
          if (size_done) state <= E_VIS_WRITE;
        end
        E_VIS_WRITE: begin
          grant.llid   <= LLID_W'(cur);
          grant.gen    <= svc_q.gen;
          grant.length <= size_length;
          grant.kind   <= WIN_NORMAL;
          grant.rate   <= svc_q.rate;
          grant_valid  <= 1'b1;
          excess_left  <= budget_reload ? excess_len : excess_left - TIME_W'(size_pused);
          prev         <= cur;
          cur          <= svc_q.next[AW-1:0];
          state        <= E_GRANT_OUT;
        end

        // Follow a 10 Gb/s discovery grant with the 1 Gb/s one, before any visit or message
        E_GRANT_OUT: begin
          if (grant_ready && disc_second) begin
            grant.length <= disc_lens[RATE_1G];
            grant.rate   <= RATE_1G;
            disc_second  <= 1'b0;
          end else if (grant_ready) begin
            grant_valid <= 1'b0;
            state       <= E_IDLE;
          end
        end

        /* verilator coverage_off */  // every encoding of state_e has its own arm
        default: state <= E_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // Mark unused input fields
  logic unused_inputs;

  assign unused_inputs = ^{now.phase, wc_full, rm_full, wc_data, rm_data};

  assign retired.valid = retire_now;
  assign retired.llid  = LLID_W'(retire_llid);

  // Stamp the visit with the time its refill was measured from
  always_ff @(posedge clk) begin
    if (state == E_VIS_DECIDE) visit_now <= now.tq;
  end

  // Capture table words
  always_ff @(posedge clk) begin
    if ((state == E_MSG_WAIT) || (state == E_LINK_WAIT) || (state == E_VIS_WAIT)) begin
      svc_q <= svc_rdata;
    end
    if (state == E_VIS_WAIT) begin
      rpt_q <= rpt_rdata;
      alw_q <= alw_rdata;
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

  // Carry the bounds with the grant
  gep_len_t grant_allow_q;
  gep_len_t grant_report_q;
  gep_len_t grant_report_len_q;

  always_ff @(posedge clk) begin
    if (state == E_VIS_WRITE) begin
      grant_allow_q      <= size_allow;
      grant_report_q     <= size_report;
      grant_report_len_q <= size_report_len;
    end
  end

  a_grant_within_report :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    grant_valid && (grant.kind == WIN_NORMAL) |->
      (LEN_W + 1)'(grant.length) <= (LEN_W + 1)'(grant_report_q) +
                                    (LEN_W + 1)'(grant_report_len_q));

  a_grant_within_allowance :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    grant_valid && (grant.kind == WIN_NORMAL) |->
      (LEN_W + 1)'(grant.length) <= (LEN_W + 1)'(grant_allow_q) +
                                    (LEN_W + 1)'(grant_report_len_q));

  // Take the per-rate registers as the sizing stage saw them
  gep_len_t [RATES-1:0] visit_report_lens;
  gep_len_t [RATES-1:0] visit_max_frames;
  logic     [      2:0] visit_sets;
  logic                 visit_reported;

  always_ff @(posedge clk) begin
    if (state == E_VIS_SIZE) begin
      visit_report_lens <= report_lens;
      visit_max_frames  <= max_frames;
    end
  end

  always_comb begin
    visit_sets = (rpt_q.gen == svc_q.gen) ? rpt_q.sets : 3'd0;
    visit_reported = 1'b0;
    for (int set = 0; set < 4; set++) begin
      if ((3'(set) < visit_sets) && (rpt_q.total[set] == size_data)) visit_reported = 1'b1;
    end
  end

  a_report_len_of_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (state == E_VIS_WRITE) |->
      size_report_len == visit_report_lens[svc_q.rate] &&
      size_length == size_data + visit_report_lens[svc_q.rate]);

  // A data part that is no reported total comes from the backlog rule of the link's rate
  a_backlog_of_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (state == E_VIS_WRITE) && (size_data != '0) && !visit_reported |->
      size_data == size_allow && size_allow >= visit_max_frames[svc_q.rate]);

  // Only a registration message writes the rate of a link
  a_rate_from_registration :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    init_done && svc_we && !((state == E_MSG_APPLY) && (op_kind == OP_REG)) |->
      svc_wdata.rate == svc_q.rate);

  a_registration_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    init_done && svc_we && (state == E_MSG_APPLY) && (op_kind == OP_REG) |->
      svc_wdata.rate == op_rate);

  // Check the order and lengths of the discovery grants
  logic grant_held;
  logic grant_fresh;
  logic disc_10g_taken;
  logic disc_1g_alone;
  logic disc_issued;
  gep_len_t [RATES-1:0] disc_lens_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_held     <= 1'b0;
      disc_10g_taken <= 1'b0;
      disc_1g_alone  <= 1'b0;
      disc_issued    <= 1'b0;
    end else begin
      grant_held <= grant_valid && !grant_ready;
      disc_10g_taken <= grant_valid && grant_ready && (grant.kind == WIN_DISCOVERY) &&
          (grant.rate == RATE_10G);
      disc_1g_alone <= disc_issue && !disc_rates[RATE_10G];
      disc_issued <= disc_issue;
    end
  end

  always_ff @(posedge clk) disc_lens_q <= disc_lens;

  assign grant_fresh = grant_valid && !grant_held;

  a_disc_pair_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    grant_valid && grant_ready && (grant.kind == WIN_DISCOVERY) && (grant.rate == RATE_10G) &&
      disc_second |=>
      grant_valid && (grant.kind == WIN_DISCOVERY) && (grant.rate == RATE_1G) &&
      (grant.llid == LLID_BCAST) && (grant.gen == '0));

  a_disc_10g_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    grant_fresh && (grant.kind == WIN_DISCOVERY) && (grant.rate == RATE_10G) |->
      disc_issued);

  a_disc_1g_after_10g :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    grant_fresh && (grant.kind == WIN_DISCOVERY) && (grant.rate == RATE_1G) |->
      disc_10g_taken || disc_1g_alone);

  a_disc_len_of_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    grant_fresh && (grant.kind == WIN_DISCOVERY) |-> grant.length == disc_lens_q[grant.rate]);

  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));

  a_disc_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) disc_issue |-> !ahead_stop);

  a_visit_linked :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (state == E_VIS_DECIDE) |-> svc_q.linked);

  a_no_grant_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) grant_valid |-> core_ready);

  // The writers never look at full, so a push must find room without the
  // help of a pop in the same cycle.
  a_wclose_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) wclose.valid && init_done |-> !wc_full);

  a_reg_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) reg_msg.valid && init_done |-> !rm_full);

  a_peak_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (state == E_VIS_WRITE) |-> TIME_W'(size_pused) <= excess_left);

  // Check the restart of both periods at a load
  a_load_restarts_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    now_loaded |=> cycle_start == $past(now.tq) && excess_left == $past(excess_len) &&
                   !cycle_reload);

  a_load_restarts_discovery :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    now_loaded |=> disc_last == $past(now.tq) && !(disc_due && $past(disc_started)));

  // Check the time tests against plain differences
  gep_time_t lead_plain;
  gep_time_t disc_plain;
  gep_time_t cycle_plain;
  logic      stop_plain;
  logic      due_plain;
  logic      reload_plain;

  assign lead_plain  = timeline_end - now.tq;
  assign disc_plain  = now.tq - disc_last;
  assign cycle_plain = now.tq - cycle_start;

  always_ff @(posedge clk) begin
    stop_plain <= !lead_plain[TIME_W-1] && (lead_plain > ahead_limit);
    due_plain <= disc_on && !disc_issue && (!disc_started || !now_loaded &&
                                            !disc_plain[TIME_W-1] && (disc_plain >= disc_period));
    reload_plain <= !cycle_reload && !now_loaded && !cycle_plain[TIME_W-1] &&
        (cycle_plain >= cycle_len);
  end

  // Start these checks on a sampled rst_n, because the flops load first at the clock after release
  a_ahead_stop_plain :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rst_n |=> ahead_stop == stop_plain);

  a_disc_due_plain :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rst_n |=> disc_due == due_plain);

  a_cycle_reload_plain :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rst_n |=> cycle_reload == reload_plain);
`endif

endmodule
