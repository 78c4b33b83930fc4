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
    gep_time_t     on_tq;         // laser on from {on_tq, 4}, one clock early for the register
    gep_time_t     off_tq;        // laser off and retire from {off_tq, 4}
    gep_len_t      exec_length;
    gep_win_kind_e kind;
    logic          force_report;
    logic          released;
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

  // Sample the time since the DA arrived

  logic              sync_valid;
  gep_time_t         sync_elapsed_tq;
  logic signed [3:0] sync_elapsed_phase;
  gep_time_t         sync_timestamp;
  gep_time_t         sync_drift;
  gep_phase_t        sync_arrival_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_valid         <= 1'b0;
      sync_elapsed_tq    <= '0;
      sync_elapsed_phase <= '0;
      sync_timestamp     <= '0;
      sync_drift         <= '0;
      sync_arrival_phase <= '0;
    end else begin
      sync_valid <= ts_evt.valid && core_ready;
      if (ts_evt.valid) begin
        sync_elapsed_tq    <= now.tq - ts_evt.arrival;
        sync_elapsed_phase <= $signed({1'b0, now.phase}) - $signed({1'b0, ts_evt.arrival_phase});
        sync_timestamp     <= ts_evt.timestamp;
        sync_drift         <= ts_evt.timestamp - ts_evt.arrival;
        sync_arrival_phase <= ts_evt.arrival_phase;
      end
    end
  end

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_set    <= '0;
      drift_dereg <= 1'b0;
      irq_evt     <= '0;
      last_drift  <= '0;
    end else begin
      time_set.valid <= sync_valid;
      if (sync_valid) begin
        time_set.tq    <= sync_timestamp + sync_elapsed_tq + load_carry;
        time_set.phase <= load_phase;
        last_drift     <= sync_drift;
      end
      drift_dereg <= drift_seen && drift_dereg_en;
      irq_evt <= '0;
      irq_evt[IRQ_DRIFT] <= drift_seen;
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

  // Insertion stage A: derive the event times

  logic stage_a_valid;
  entry_t stage_a;
  logic stage_b_valid;
  entry_t stage_b;
  logic [GW-1:0] stage_b_pos;
  logic stage_b_passed;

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
        stage_a.released <= 1'b0;
      end
    end
  end

  // Insertion stage B: place by start time, test the release time

  entry_t [GRANTS-1:0] list;
  logic   [    GW-1:0] released_count;
  logic   [    GW-1:0] place;
  logic                pop_head;
  logic                fire;

  always_comb begin
    place = '0;
    for (int i = 0; i < GRANTS; i++) begin
      if ((GW'(i) < list_count) && not_before(stage_a.start, list[i].start)) begin
        place = place + 1'b1;
      end
    end
  end

  logic exec_passed;
  logic start_passed;

  assign exec_passed  = reached(now, stage_a.exec_tq, stage_a.exec_phase);
  assign start_passed = reached(now, stage_a.on_tq, LAST_PHASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_b_valid  <= 1'b0;
      stage_b        <= '0;
      stage_b_pos    <= '0;
      stage_b_passed <= 1'b0;
    end else begin
      stage_b_valid <= stage_a_valid && !flush;
      if (stage_a_valid) begin
        stage_b <= stage_a;
        stage_b_pos <= (place == '0) ? '0 : place - GW'(pop_head);
        stage_b_passed <= exec_passed || start_passed;
      end
    end
  end

  // Insertion stage C: insert or drop

  logic          insert;
  logic          insert_drop;
  logic          list_full;
  logic          conflict;
  logic [GW-1:0] insert_at;

  assign list_full   = (list_count - GW'(pop_head)) == GW'(GRANTS);
  assign conflict    = stage_b_pos < (released_count + GW'(fire));
  assign insert_drop = stage_b_valid && !flush && (list_full || stage_b_passed || conflict);
  assign insert      = stage_b_valid && !flush && !insert_drop;
  assign insert_at   = stage_b_pos - GW'(pop_head);

  // Release and retire

  entry_t next_release;
  logic   unused_entry_fields;

  assign next_release = list[GIDX'(released_count)];
  assign unused_entry_fields = ^{next_release.start, next_release.on_tq, next_release.off_tq,
                                 next_release.released, inq_head.valid};
  assign fire = core_ready && (released_count < list_count) && reached(
      now, next_release.exec_tq, next_release.exec_phase
  );
  assign pop_head = (released_count != '0) && reached(now, list[0].off_tq, LAST_PHASE);

  // List update: release flag, then retire, then insert

  entry_t [GRANTS-1:0] list_next;

  always_comb begin
    list_next = list;
    if (fire) list_next[GIDX'(released_count)].released = 1'b1;
    if (pop_head) begin
      for (int i = 0; i < GRANTS - 1; i++) list_next[i] = list_next[i+1];
      list_next[GRANTS-1] = '0;
    end
    if (insert) begin
      for (int i = GRANTS - 1; i > 0; i--) begin
        if (GW'(i) > insert_at) list_next[i] = list_next[i-1];
      end
      list_next[GIDX'(insert_at)] = stage_b;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list           <= '0;
      list_count     <= '0;
      released_count <= '0;
    end else if (flush) begin
      list_count     <= '0;
      released_count <= '0;
    end else begin
      list           <= list_next;
      list_count     <= list_count + GW'(insert) - GW'(pop_head);
      released_count <= released_count + GW'(fire) - GW'(pop_head);
    end
  end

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
  logic [GRANTS-1:0] window_closed;
  logic              window_on;

  for (genvar i = 0; i < GRANTS; i++) begin : g_window
    assign window_open[i]   = (GW'(i) < list_count) && reached(now, list[i].on_tq, LAST_PHASE);
    assign window_closed[i] = reached(now, list[i].off_tq, LAST_PHASE);
  end

  assign window_on = |(window_open & ~window_closed);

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
  // Check from the first reset on, because flops start random
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) checks_on <= 1'b1;
  end

  a_list_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) list_count <= GW'(GRANTS));

  a_released_prefix :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) released_count <= list_count);

  a_list_ordered :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (list_count >= GW'(2)) |-> not_before(
      list[1].start, list[0].start
  ));

  a_insert_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    insert |-> (list_count - GW'(pop_head)) < GW'(GRANTS));

  a_drops_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) drops_pending < 3'd6);
`endif

endmodule
