// ONU grant execution and laser control

module gep_ogate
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

    // Local time and grants
    input  gep_now_t        now,
    output gep_time_set_t   time_set,
    input  gep_ts_evt_t     ts_evt,
    input  gep_onu_grant_t  onu_grant,
    input  logic            onu_registered,
    output gep_grant_exec_t grant_exec,
    output logic            drift_dereg,

    // Transmit delay line and laser
    output logic       [9:0] tx_delay_clocks,
    input  gep_xgmii_t       rs_tx,
    output gep_xgmii_t       xgmii_tx,
    output logic             laser_en
);

  localparam int unsigned GRANTS = CFG.onu_grants;
  localparam int unsigned GW = $clog2(GRANTS + 1);
  localparam int unsigned GIDX = (GRANTS > 1) ? $clog2(GRANTS) : 1;
  localparam int unsigned INQ_DEPTH = 4;
  localparam int unsigned INQ_AW = 2;
  localparam int unsigned MAX_DELAY = 160;
  localparam gep_phase_t LAST_PHASE = gep_phase_t'(CLOCKS_PER_TQ - 1);

  localparam logic [9:0] REG_CTRL = 10'd0;
  localparam logic [9:0] REG_GUARD = 10'd1;
  localparam logic [9:0] REG_LASER_ON = 10'd2;
  localparam logic [9:0] REG_LASER_OFF = 10'd3;
  localparam logic [9:0] REG_SYNC = 10'd4;
  localparam logic [9:0] REG_DELAY = 10'd5;
  localparam logic [9:0] REG_TX_LEAD = 10'd6;
  localparam logic [9:0] REG_IDLE_RUN = 10'd7;
  localparam logic [9:0] REG_STATUS = 10'd8;
  localparam logic [9:0] REG_DRIFT = 10'd9;

  typedef struct packed {
    gep_time_t     start;
    gep_time_t     exec_tq;
    gep_phase_t    exec_phase;
    // Laser on and off from {on_tq, 4} and {off_tq, 4}, one clock early for the register
    gep_time_t     on_tq;
    gep_time_t     off_tq;
    gep_len_t      exec_length;
    gep_win_kind_e kind;
    logic          force_report;
  } entry_t;

  // Modular "time reached" test on {tq, phase}
  function automatic logic reached(gep_now_t at, gep_time_t tq, gep_phase_t phase);
    gep_time_t diff;
    diff = at.tq - tq;
    return !diff[TIME_W-1] && ((diff != '0) || (at.phase >= phase));
  endfunction

  // Modular "a is not before b" on TQ
  function automatic logic not_before(gep_time_t a, gep_time_t b);
    gep_time_t diff;
    diff = a - b;
    return !diff[TIME_W-1];
  endfunction

  logic unused_inputs;

  assign unused_inputs = ^{cfg_req.table_id};

  // Configuration registers

  logic               drift_dereg_en;
  logic               detect_en;
  logic               laser_force;
  gep_len_t           guard;
  gep_len_t           laser_on_tq;
  gep_len_t           laser_off_tq;
  gep_len_t           sync_tq;
  logic      [   7:0] delay_clocks;
  logic      [   7:0] tx_lead;
  logic      [   7:0] idle_run;
  gep_time_t          last_drift;
  logic      [GW-1:0] list_count;
  logic               cfg_hit;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_OGATE) && !cfg_rsp.ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp        <= '0;
      drift_dereg_en <= 1'b1;
      detect_en      <= 1'b1;
      laser_force    <= 1'b0;
      guard          <= gep_len_t'(8);
      laser_on_tq    <= gep_len_t'(16);
      laser_off_tq   <= gep_len_t'(16);
      sync_tq        <= '0;
      delay_clocks   <= 8'd80;
      tx_lead        <= 8'd2;
      idle_run       <= 8'd8;
    end else begin
      cfg_rsp <= '0;
      if (cfg_hit) begin
        cfg_rsp.ack <= 1'b1;
        if (cfg_req.is_table || (|cfg_req.index[15:10])) begin
          cfg_rsp.err <= 1'b1;
        end else begin
          case (cfg_req.index[9:0])
            REG_CTRL: begin
              if (cfg_req.write) begin
                drift_dereg_en <= cfg_req.wdata[0];
                detect_en      <= cfg_req.wdata[1];
                laser_force    <= cfg_req.wdata[2];
              end
              cfg_rsp.rdata[2:0] <= {laser_force, detect_en, drift_dereg_en};
            end
            REG_GUARD: begin
              if (cfg_req.write) guard <= cfg_req.wdata[LEN_W-1:0];
              cfg_rsp.rdata[LEN_W-1:0] <= guard;
            end
            REG_LASER_ON: begin
              if (cfg_req.write) laser_on_tq <= cfg_req.wdata[LEN_W-1:0];
              cfg_rsp.rdata[LEN_W-1:0] <= laser_on_tq;
            end
            REG_LASER_OFF: begin
              if (cfg_req.write) laser_off_tq <= cfg_req.wdata[LEN_W-1:0];
              cfg_rsp.rdata[LEN_W-1:0] <= laser_off_tq;
            end
            REG_SYNC: begin
              if (cfg_req.write) sync_tq <= cfg_req.wdata[LEN_W-1:0];
              cfg_rsp.rdata[LEN_W-1:0] <= sync_tq;
            end
            REG_DELAY: begin
              if (cfg_req.write) begin
                delay_clocks <= (cfg_req.wdata[31:0] > 32'(MAX_DELAY)) ? 8'(MAX_DELAY) :
                                                                        cfg_req.wdata[7:0];
              end
              cfg_rsp.rdata[7:0] <= delay_clocks;
            end
            REG_TX_LEAD: begin
              if (cfg_req.write) tx_lead <= cfg_req.wdata[7:0];
              cfg_rsp.rdata[7:0] <= tx_lead;
            end
            REG_IDLE_RUN: begin
              if (cfg_req.write) idle_run <= cfg_req.wdata[7:0];
              cfg_rsp.rdata[7:0] <= idle_run;
            end
            REG_STATUS: begin
              cfg_rsp.rdata[GW-1:0] <= list_count;
              cfg_rsp.rdata[8]      <= laser_en;
            end
            REG_DRIFT: cfg_rsp.rdata[TIME_W-1:0] <= last_drift;
            default:   cfg_rsp.err <= 1'b1;
          endcase
        end
      end
    end
  end

  // Report ready once the release advance below has settled
  logic [2:0] settle_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= '0;
      init_done    <= 1'b0;
    end else begin
      if (settle_count != '1) settle_count <= settle_count + 1'b1;
      init_done <= settle_count == '1;
    end
  end

  assign tx_delay_clocks = 10'(delay_clocks);

  // Sample the times of the DA and its timestamp. They are subtracted in the next stage,
  // because a subtraction between two ports does not fit the unit port budget.

  logic              sync_valid;
  gep_time_t         sync_now;
  logic signed [3:0] sync_elapsed_phase;
  gep_time_t         sync_timestamp;
  gep_time_t         sync_arrival;
  gep_phase_t        sync_arrival_phase;
  gep_time_t         sync_drift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_valid         <= 1'b0;
      sync_now           <= '0;
      sync_elapsed_phase <= '0;
      sync_timestamp     <= '0;
      sync_arrival       <= '0;
      sync_arrival_phase <= '0;
    end else begin
      sync_valid <= ts_evt.valid && core_ready;
      if (ts_evt.valid) begin
        sync_now           <= now.tq;
        sync_elapsed_phase <= $signed({1'b0, now.phase}) - $signed({1'b0, ts_evt.arrival_phase});
        sync_timestamp     <= ts_evt.timestamp;
        sync_arrival       <= ts_evt.arrival;
        sync_arrival_phase <= ts_evt.arrival_phase;
      end
    end
  end

  assign sync_drift = sync_timestamp - sync_arrival;

  // Add the three clocks until the load takes effect

  logic signed [4:0] load_phase_raw;
  gep_phase_t        load_phase;
  gep_time_t         load_carry;
  logic              drift_high;
  logic              drift_low;
  logic              drift_seen;
  gep_time_t         guard_wide;
  gep_time_t         guard_negative;
  logic              drift_below;

  localparam logic signed [4:0] LOAD_AHEAD = 5'sd3;
  localparam logic signed [4:0] TQ_CLOCKS = 5'sd5;

  always_comb begin
    load_phase_raw = 5'(sync_elapsed_phase) + LOAD_AHEAD;
    if (load_phase_raw < 5'sd0) begin
      load_phase = gep_phase_t'(load_phase_raw + TQ_CLOCKS);
      load_carry = '1;
    end else if (load_phase_raw >= TQ_CLOCKS) begin
      load_phase = gep_phase_t'(load_phase_raw - TQ_CLOCKS);
      load_carry = TIME_W'(1);
    end else begin
      load_phase = gep_phase_t'(load_phase_raw);
      load_carry = '0;
    end
  end

  // Drift is the timestamp less the arrival, with the arrival phase as a fraction
  assign guard_wide = TIME_W'(guard);
  assign drift_high = $signed(sync_drift) > $signed(guard_wide);
  assign guard_negative = -guard_wide;
  assign drift_below = $signed(sync_drift) < $signed(guard_negative);
  assign drift_low = drift_below || ((sync_drift == guard_negative) && (sync_arrival_phase != '0));
  assign drift_seen = sync_valid && onu_registered && (drift_high || drift_low);

  gep_time_t loaded_tq;

  assign loaded_tq = sync_drift + sync_now + load_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_set    <= '0;
      drift_dereg <= 1'b0;
      irq_evt     <= '0;
      last_drift  <= '0;
    end else begin
      time_set.valid <= sync_valid;
      if (sync_valid) begin
        time_set.tq    <= loaded_tq;
        time_set.phase <= load_phase;
        last_drift     <= sync_drift;
      end
      drift_dereg <= drift_seen && drift_dereg_en;
      irq_evt <= '0;
      irq_evt[IRQ_DRIFT] <= drift_seen;
    end
  end

  // Predict the local time of the next cycle
  // gep_mpcp either takes time_set or counts on by one clock, so the time of the next cycle is
  // known one cycle early. The list compares against it, so that every decision is registered.

  gep_now_t now_next;

  function automatic gep_now_t later_by(gep_now_t at, logic [1:0] clocks);
    logic [PHASE_W:0] phase;
    phase = (PHASE_W + 1)'(at.phase) + (PHASE_W + 1)'(clocks);
    if (phase >= (PHASE_W + 1)'(CLOCKS_PER_TQ)) begin
      return '{tq: at.tq + 1'b1, phase: gep_phase_t'(phase - (PHASE_W + 1)'(CLOCKS_PER_TQ))};
    end
    return '{tq: at.tq, phase: gep_phase_t'(phase)};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_next <= '0;
    end else if (sync_valid) begin
      now_next <= '{tq: loaded_tq, phase: load_phase};
    end else if (time_set.valid) begin
      now_next <= later_by('{tq: time_set.tq, phase: time_set.phase}, 2'd1);
    end else begin
      now_next <= later_by(now, 2'd2);
    end
  end

  // Release advance in clocks
  // The advance covers the delay line, the transmit latency and the output register. It is
  // converted to TQ and phase over three stages, as the registers behind it are static.

  logic [9:0] advance_clocks;
  logic [9:0] advance_clocks_q;
  logic [19:0] advance_product;
  logic [9:0] advance_tq;
  gep_phase_t advance_phase;
  logic [LEN_W:0] on_sync_tq;
  gep_time_t exec_offset_tq;
  gep_phase_t exec_offset_phase;
  logic [LEN_W:0] guard_total;
  logic [LEN_W:0] off_adjust;
  logic unused_fraction;

  // A divide by five of a value below 1,024 is exact as (x * 205) >> 10
  localparam logic [9:0] FIFTH_MUL = 10'd205;

  assign unused_fraction = ^advance_product[9:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_clocks   <= '0;
      advance_clocks_q <= '0;
      advance_product  <= '0;
      advance_tq       <= '0;
      advance_phase    <= '0;
    end else begin
      advance_clocks   <= 10'(delay_clocks) + 10'(tx_lead) + 10'd1;
      advance_clocks_q <= advance_clocks;
      advance_product  <= advance_clocks * FIFTH_MUL;
      advance_tq       <= advance_product[19:10];
      advance_phase    <= gep_phase_t'(advance_clocks_q - 10'(advance_product[19:10] * 10'd5));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_sync_tq        <= '0;
      exec_offset_tq    <= '0;
      exec_offset_phase <= '0;
      guard_total       <= '0;
      off_adjust        <= '0;
    end else begin
      on_sync_tq <= (LEN_W + 1)'(laser_on_tq) + (LEN_W + 1)'(sync_tq);
      exec_offset_tq <= TIME_W'(on_sync_tq) - TIME_W'(advance_tq) - TIME_W'(advance_phase != '0);
      exec_offset_phase <= (advance_phase == '0) ? '0 :
                           gep_phase_t'(3'(CLOCKS_PER_TQ) - advance_phase);
      guard_total <= on_sync_tq + (LEN_W + 1)'(laser_off_tq);
      off_adjust <= (LEN_W + 1)'(laser_off_tq) + (LEN_W + 1)'(1);
    end
  end

  // Grant input queue

  gep_onu_grant_t [INQ_DEPTH-1:0] inq_mem;
  logic           [     INQ_AW:0] inq_wp;
  logic           [     INQ_AW:0] inq_rp;
  logic                           inq_full;
  logic                           inq_push;
  logic                           inq_pop;
  logic                           inq_drop;
  gep_onu_grant_t                 inq_head;
  logic                           flush;
  logic                           registered_q;

  assign inq_full = (inq_wp - inq_rp) == (INQ_AW + 1)'(INQ_DEPTH);
  assign inq_push = onu_grant.valid && core_ready && !inq_full && !flush;
  assign inq_drop = onu_grant.valid && core_ready && inq_full && !flush;
  assign inq_head = inq_mem[inq_rp[INQ_AW-1:0]];

  // Empty the list when the link is lost
  assign flush = registered_q && !onu_registered;

  always_ff @(posedge clk) begin
    if (inq_push) inq_mem[inq_wp[INQ_AW-1:0]] <= onu_grant;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inq_wp       <= '0;
      inq_rp       <= '0;
      registered_q <= 1'b0;
    end else begin
      registered_q <= onu_registered;
      if (flush) begin
        inq_wp <= '0;
        inq_rp <= '0;
      end else begin
        if (inq_push) inq_wp <= inq_wp + 1'b1;
        if (inq_pop) inq_rp <= inq_rp + 1'b1;
      end
    end
  end

  // Insert stage A: derive the event times

  logic   stage_a_valid;
  entry_t stage_a;
  logic   stage_b_valid;

  assign inq_pop = (inq_wp != inq_rp) && !stage_a_valid && !stage_b_valid && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_a_valid <= 1'b0;
      stage_a       <= '0;
    end else begin
      stage_a_valid <= inq_pop;
      if (inq_pop) begin
        stage_a.start <= inq_head.start;
        stage_a.exec_tq <= inq_head.start + exec_offset_tq;
        stage_a.exec_phase <= exec_offset_phase;
        stage_a.on_tq <= inq_head.start - TIME_W'(1);
        stage_a.off_tq <= inq_head.start + TIME_W'(inq_head.length) - TIME_W'(off_adjust);
        stage_a.exec_length  <= ((LEN_W + 1)'(inq_head.length) > guard_total) ?
                                inq_head.length - gep_len_t'(guard_total) : '0;
        stage_a.kind <= inq_head.kind;
        stage_a.force_report <= inq_head.force_report;
      end
    end
  end

  // Grant list
  // Entries are ordered by start, released ones first. Each entry carries its marks, the times
  // it has reached, which are compared against the next cycle's time and move with the entry.

  typedef struct packed {
    logic due;
    logic on;
    logic off;
  } marks_t;

  function automatic marks_t marks_at(gep_now_t at, gep_time_t exec_tq, gep_phase_t exec_phase,
                                      gep_time_t on_tq, gep_time_t off_tq);
    marks_t marks;
    marks.due = reached(at, exec_tq, exec_phase);
    marks.on  = reached(at, on_tq, LAST_PHASE);
    marks.off = reached(at, off_tq, LAST_PHASE);
    return marks;
  endfunction

  entry_t [GRANTS-1:0] list;
  marks_t [GRANTS-1:0] marks;
  logic   [    GW-1:0] released_count;
  logic                fire;
  logic                pop_head;

  // Release the first unreleased entry and retire the head on registered marks
  assign fire = core_ready && (released_count < list_count) && marks[GIDX'(released_count)].due;
  assign pop_head = (released_count != '0) && marks[0].off;

  // Insert stage B: compare the start against every entry, after this cycle's retire
  // Listed entries that start no later than the new one form a prefix, so the compares give a
  // thermometer code of the insert position.

  entry_t              stage_b;
  logic   [GRANTS-1:0] stage_b_ahead;
  logic                stage_b_late;
  logic   [GRANTS-1:0] not_later;
  logic                late_release;
  logic                late_laser;

  always_comb begin
    for (int i = 0; i < GRANTS; i++) begin
      not_later[i] = (GW'(i) < list_count) && not_before(stage_a.start, list[i].start);
    end
  end

  assign late_release = reached(now_next, stage_a.exec_tq, stage_a.exec_phase);
  assign late_laser   = reached(now_next, stage_a.on_tq, LAST_PHASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_b_valid <= 1'b0;
      stage_b       <= '0;
      stage_b_ahead <= '0;
      stage_b_late  <= 1'b0;
    end else begin
      stage_b_valid <= stage_a_valid && !flush;
      if (stage_a_valid) begin
        stage_b       <= stage_a;
        stage_b_ahead <= pop_head ? (not_later >> 1) : not_later;
        stage_b_late  <= late_release || late_laser;
      end
    end
  end

  // Insert stage C: drop or shift in, after this cycle's retire and release
  // A grant that sorts before a released entry would start before a window already under
  // way, and one whose laser-on or release time has come can no longer be run on time.

  logic [GRANTS-1:0] ahead;
  logic [    GW-1:0] insert_at;
  logic [    GW-1:0] released_next;
  logic              list_full;
  logic              conflict;
  logic              insert;
  logic              insert_drop;

  assign ahead = pop_head ? (stage_b_ahead >> 1) : stage_b_ahead;

  always_comb begin
    insert_at = '0;
    for (int i = 0; i < GRANTS; i++) insert_at = insert_at + GW'(ahead[i]);
  end

  assign released_next = released_count + GW'(fire) - GW'(pop_head);
  assign list_full     = (list_count - GW'(pop_head)) == GW'(GRANTS);
  assign conflict      = insert_at < released_next;
  assign insert_drop   = stage_b_valid && !flush && (list_full || stage_b_late || conflict);
  assign insert        = stage_b_valid && !flush && !insert_drop;

  // Next arrangement: retire shifts down, insert shifts the entries behind it up
  // The marks of every entry are taken against the next cycle's time on the way.

  entry_t [GRANTS-1:0] kept;
  marks_t [GRANTS-1:0] kept_marks;
  marks_t [GRANTS-1:0] list_marks;
  entry_t [GRANTS-1:0] list_next;
  marks_t [GRANTS-1:0] marks_next;
  marks_t              stage_b_marks;

  for (genvar i = 0; i < GRANTS; i++) begin : g_marks_next
    assign list_marks[i] = marks_at(
        now_next, list[i].exec_tq, list[i].exec_phase, list[i].on_tq, list[i].off_tq
    );
  end

  assign stage_b_marks = marks_at(
      now_next, stage_b.exec_tq, stage_b.exec_phase, stage_b.on_tq, stage_b.off_tq
  );

  always_comb begin
    for (int i = 0; i < GRANTS; i++) begin
      if (!pop_head) begin
        kept[i]       = list[i];
        kept_marks[i] = list_marks[i];
      end else if (i < GRANTS - 1) begin
        kept[i]       = list[i+1];
        kept_marks[i] = list_marks[i+1];
      end else begin
        kept[i]       = '0;
        kept_marks[i] = '0;
      end
    end

    list_next  = kept;
    marks_next = kept_marks;
    if (insert) begin
      for (int i = 0; i < GRANTS; i++) begin
        if (!ahead[i]) begin
          if ((i == 0) || ahead[i-1]) begin
            list_next[i]  = stage_b;
            marks_next[i] = stage_b_marks;
          end else begin
            list_next[i]  = kept[i-1];
            marks_next[i] = kept_marks[i-1];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list           <= '0;
      marks          <= '0;
      list_count     <= '0;
      released_count <= '0;
    end else if (flush) begin
      list_count     <= '0;
      released_count <= '0;
    end else begin
      list           <= list_next;
      marks          <= marks_next;
      list_count     <= list_count + GW'(insert) - GW'(pop_head);
      released_count <= released_next;
    end
  end

  // Release pulse

  entry_t next_release;
  logic   unused_entry_fields;

  assign next_release = list[GIDX'(released_count)];
  assign unused_entry_fields = ^{next_release.start, next_release.exec_tq, next_release.exec_phase,
                                 next_release.on_tq, next_release.off_tq, inq_head.valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_exec <= '0;
    end else begin
      grant_exec.valid <= fire && !flush;
      if (fire) begin
        grant_exec.length       <= next_release.exec_length;
        grant_exec.kind         <= next_release.kind;
        grant_exec.force_report <= next_release.force_report;
      end
    end
  end

  // Laser window of every listed grant

  logic [GRANTS-1:0] window_open;
  logic              window_on;

  for (genvar i = 0; i < GRANTS; i++) begin : g_window
    assign window_open[i] = (GW'(i) < list_count) && marks[i].on && !marks[i].off;
  end

  assign window_on = |window_open;

  // Delay line and detector

  logic detect;

  gep_ogate_delay #(
      .MAX_DELAY(MAX_DELAY)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .delay   (delay_clocks),
      .idle_run(idle_run),
      .rs_tx   (rs_tx),
      .xgmii_tx(xgmii_tx),
      .detect  (detect)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) laser_en <= 1'b0;
    else laser_en <= laser_force || (window_on && !flush) || (detect_en && detect);
  end

  // Dropped grants, merged into one event per cycle

  logic [2:0] drops_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_pending <= '0;
      cnt_evt       <= '0;
    end else begin
      cnt_evt <= '0;
      if (drops_pending != '0) begin
        cnt_evt <= '{valid: 1'b1, id: CNT_OGATE_GRANT_DROP, llid: LLID_BCAST, amount: '0};
      end
      drops_pending <= drops_pending + 3'(inq_drop) + 3'(insert_drop) - 3'(drops_pending != '0);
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

  // Track grants listed under different release registers, which the page lets
  // leave out of start order, until the list empties and the last write has settled
  localparam int unsigned SETTLE_CYCLES = 8;

  logic [2*LEN_W+15:0] release_regs;
  logic [2*LEN_W+15:0] release_regs_q;
  logic [         3:0] regs_settle;
  logic                regs_mixed;

  assign release_regs = {laser_on_tq, sync_tq, delay_clocks, tx_lead};

  always @(posedge clk) begin
    release_regs_q <= release_regs;
    if (!rst_n) begin
      regs_settle <= '0;
      regs_mixed  <= 1'b0;
    end else if (release_regs != release_regs_q) begin
      regs_settle <= 4'(SETTLE_CYCLES);
      regs_mixed  <= 1'b1;
    end else begin
      if (regs_settle != '0) regs_settle <= regs_settle - 4'd1;
      if ((list_count == '0) && (regs_settle == '0)) regs_mixed <= 1'b0;
    end
  end

  // Time of this cycle as predicted in the last one
  gep_now_t now_predicted;
  logic     predicted;
  logic     steady_before;
  logic     release_early;
  logic     release_exact;

  always @(posedge clk) begin
    now_predicted <= now_next;
    steady_before <= !fire && core_ready && !time_set.valid;
  end

  assign predicted = now == now_predicted;
  assign release_early = !reached(now, next_release.exec_tq, next_release.exec_phase);
  assign release_exact = (now.tq == next_release.exec_tq) && (now.phase == next_release.exec_phase);

  a_list_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) list_count <= GW'(GRANTS));

  a_released_prefix :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) released_count <= list_count);

  for (genvar i = 0; i < GRANTS; i++) begin : g_checks
    marks_t marks_now;

    assign marks_now = marks_at(
        now, list[i].exec_tq, list[i].exec_phase, list[i].on_tq, list[i].off_tq
    );

    // Start order is release order while the release advance stays put
    if (i > 0) begin : g_ordered
      logic ordered;
      logic release_ordered;

      assign ordered = not_before(list[i].start, list[i-1].start);
      assign release_ordered = reached(
          '{tq: list[i].exec_tq, phase: list[i].exec_phase},
          list[i-1].exec_tq,
          list[i-1].exec_phase
      );

      a_list_ordered :
      assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        (list_count > GW'(i)) |-> ordered && (release_ordered || regs_mixed));
    end

    // Marks match the time whenever now took the predicted value
    a_marks_exact :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      predicted && (GW'(i) < list_count) |-> (marks[i] == marks_now));
  end

  // One grant in the insert pipeline at a time
  a_one_insert :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !(stage_a_valid && stage_b_valid) && !(inq_pop && (stage_a_valid || stage_b_valid)));

  a_search_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    stage_b_valid |-> ((stage_b_ahead & (stage_b_ahead + 1'b1)) == '0));

  a_insert_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    insert |-> (list_count - GW'(pop_head)) < GW'(GRANTS));

  a_insert_behind_released :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    insert |-> insert_at >= released_next);

  a_retire_released :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    pop_head |-> released_count != '0);

  // A release is never early, and exact unless the time jumped or a release went just before
  a_release_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fire && predicted |-> !release_early);

  a_release_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fire && predicted && steady_before |-> release_exact);

  a_drops_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) drops_pending < 3'd6);
`endif

endmodule
