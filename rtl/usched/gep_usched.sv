// Upstream timeline

module gep_usched
  import gep_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type grant_t = gep_grant_t,
    parameter type gate_req_t = gep_gate_req_t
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

    // Allocator
    input  grant_t    grant,
    input  logic      grant_valid,
    output logic      grant_ready,
    output gep_time_t timeline_end,

    // MPCP
    output gate_req_t gate_req,
    output logic      gate_req_valid,
    input  logic      gate_req_ready,
    input  gep_ltim_t ltim,
    output logic      ltim_ack,

    // Window ring read port for the burst monitor
    input  logic              ring_rd_en,
    input  logic        [7:0] ring_rd_slot,
    output gep_window_t       ring_rd_data,
    output logic        [7:0] ring_tail,
    input  logic        [7:0] ring_head,

    // Receive path
    output gep_rx_delays_t rx_delay,
    output gep_rx_sel_t    rx_sel,

    output logic      burst_start,
    output gep_rate_e burst_rate
);

  localparam int unsigned AW = CFG.llid_aw;
  localparam int unsigned RING = 256;
  localparam int unsigned RING_AW = 8;
  localparam int unsigned LTIM_W = 3 * LEN_W + 1;
  localparam int unsigned WIN_W = $bits(gep_window_t);

  // Name the registers
  typedef enum logic [15:0] {
    REG_LEAD          = 16'd0,
    REG_SYNC          = 16'd1,
    REG_MAX_RTT       = 16'd2,
    REG_ONU_PROC      = 16'd3,
    REG_GATE          = 16'd4,
    REG_BURST_LEAD    = 16'd5,
    REG_DISC_LASER    = 16'd6,
    REG_NEXT_FREE     = 16'd7,
    REG_RING          = 16'd8,
    REG_SYNC_1G       = 16'd9,
    REG_BURST_LEAD_1G = 16'd10,
    REG_RX_DELAY_10G  = 16'd11,
    REG_RX_DELAY_1G   = 16'd12
  } reg_e;

  localparam gep_len_t LEAD_RESET = 16'd216;
  localparam gep_len_t SYNC_RESET = 16'd32;
  localparam gep_len_t MAX_RTT_RESET = 16'd12500;
  localparam gep_len_t ONU_PROC_RESET = 16'd64;
  localparam gep_len_t GATE_RESET = 16'd5;
  localparam gep_len_t BURST_LEAD_RESET = 16'd36;
  localparam gep_len_t LASER_RESET = 16'd32;
  localparam gep_len_t SYNC_1G_RESET = 16'd53;
  localparam gep_len_t BURST_LEAD_1G_RESET = 16'd36;
  localparam logic [RX_DELAY_W-1:0] RX_DELAY_10G_RESET = 14'd0;
  localparam logic [RX_DELAY_W-1:0] RX_DELAY_1G_RESET = 14'd653;

  typedef struct packed {
    gep_rate_e rate;
    gep_len_t  laser_off;
    gep_len_t  laser_on;
    gep_len_t  rtt;
  } ltim_entry_t;

  localparam ltim_entry_t LTIM_RESET = '{
      rate: RATE_10G,
      laser_off: LASER_RESET,
      laser_on: LASER_RESET,
      rtt: '0
  };

  assign cnt_evt = '0;

  // Hold the registers
  gep_len_t                             lead;
  gep_len_t                             sync_time;
  gep_len_t                             max_rtt;
  gep_len_t                             onu_proc;
  gep_len_t                             gate_time;
  gep_len_t                             burst_lead;
  gep_len_t                             disc_on;
  gep_len_t                             disc_off;
  logic     [  LEN_W:0]                 proc_gate;
  gep_len_t                             sync_1g;
  gep_len_t                             burst_lead_1g;
  logic     [RATES-1:0][RX_DELAY_W-1:0] delay;

  // Initialise the link-timing table
  logic     [   AW-1:0]                 init_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      init_index <= init_index + 1'b1;
      if (32'(init_index) == CFG.llids - 1) init_done <= 1'b1;
    end
  end

  // Decode configuration access
  logic cfg_hit;
  logic cfg_done;
  logic cfg_reg_hit;
  logic cfg_tbl_hit;
  logic cfg_tbl_bad;
  logic cfg_tbl_rd;
  logic cfg_tbl_wr;
  logic cfg_rd_wait;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_USCHED) && !cfg_done && init_done;
  assign cfg_reg_hit = cfg_hit && !cfg_req.is_table;
  assign cfg_tbl_hit = cfg_hit && cfg_req.is_table;
  assign cfg_tbl_bad = (cfg_req.table_id != 4'd0) || (32'(cfg_req.index) >= CFG.llids);
  assign cfg_tbl_rd = cfg_tbl_hit && !cfg_tbl_bad && !cfg_req.write && !cfg_rd_wait;
  assign cfg_tbl_wr = cfg_tbl_hit && !cfg_tbl_bad && cfg_req.write && !ltim.valid;

  // Write the link-timing table
  logic                 lt_re;
  logic        [AW-1:0] lt_raddr;
  ltim_entry_t          lt_rdata;
  logic                 lt_we;
  logic        [AW-1:0] lt_waddr;
  ltim_entry_t          lt_wdata;
  logic                 ltim_write;
  logic                 place_read;

  assign ltim_write = ltim.valid && init_done && (32'(ltim.llid) < CFG.llids);

  always_comb begin
    lt_we    = 1'b0;
    lt_waddr = cfg_req.index[AW-1:0];
    lt_wdata = ltim_entry_t'(cfg_req.wdata[LTIM_W-1:0]);
    if (!init_done) begin
      lt_we    = 1'b1;
      lt_waddr = init_index;
      lt_wdata = LTIM_RESET;
    end else if (ltim_write) begin
      lt_we = 1'b1;
      lt_waddr = ltim.llid[AW-1:0];
      lt_wdata = '{
          rate: ltim.rate,
          laser_off: ltim.laser_off,
          laser_on: ltim.laser_on,
          rtt: ltim.rtt
      };
    end else if (cfg_tbl_wr) begin
      lt_we = 1'b1;
    end
  end

  assign lt_re = place_read || cfg_tbl_rd;
  assign lt_raddr = place_read ? grant.llid[AW-1:0] : cfg_req.index[AW-1:0];

  gep_ram_1r1w #(
      .DEPTH(CFG.llids),
      .WIDTH(LTIM_W),
      .MACRO(1'b1)
  ) u_ltim_ram (
      .clk  (clk),
      .re   (lt_re),
      .raddr(lt_raddr),
      .rdata(lt_rdata),
      .we   (lt_we),
      .waddr(lt_waddr),
      .wdata(lt_wdata)
  );

  // Acknowledge link timing writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ltim_ack <= 1'b0;
    else ltim_ack <= ltim.valid && init_done;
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
      REG_LEAD:          reg_rdata = 32'(lead);
      REG_SYNC:          reg_rdata = 32'(sync_time);
      REG_MAX_RTT:       reg_rdata = 32'(max_rtt);
      REG_ONU_PROC:      reg_rdata = 32'(onu_proc);
      REG_GATE:          reg_rdata = 32'(gate_time);
      REG_BURST_LEAD:    reg_rdata = 32'(burst_lead);
      REG_DISC_LASER:    reg_rdata = {disc_off, disc_on};
      REG_NEXT_FREE: begin
        reg_rdata    = timeline_end;
        reg_writable = 1'b0;
      end
      REG_RING: begin
        reg_rdata    = {16'd0, ring_head, ring_tail};
        reg_writable = 1'b0;
      end
      REG_SYNC_1G:       reg_rdata = 32'(sync_1g);
      REG_BURST_LEAD_1G: reg_rdata = 32'(burst_lead_1g);
      REG_RX_DELAY_10G:  reg_rdata = 32'(delay[RATE_10G]);
      REG_RX_DELAY_1G:   reg_rdata = 32'(delay[RATE_1G]);
      default:           reg_known = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead            <= LEAD_RESET;
      sync_time       <= SYNC_RESET;
      max_rtt         <= MAX_RTT_RESET;
      onu_proc        <= ONU_PROC_RESET;
      gate_time       <= GATE_RESET;
      burst_lead      <= BURST_LEAD_RESET;
      disc_on         <= LASER_RESET;
      disc_off        <= LASER_RESET;
      sync_1g         <= SYNC_1G_RESET;
      burst_lead_1g   <= BURST_LEAD_1G_RESET;
      delay[RATE_10G] <= RX_DELAY_10G_RESET;
      delay[RATE_1G]  <= RX_DELAY_1G_RESET;
    end else if (cfg_reg_hit && cfg_req.write) begin
      case (cfg_req.index)
        REG_LEAD:          lead <= cfg_req.wdata[LEN_W-1:0];
        REG_SYNC:          sync_time <= cfg_req.wdata[LEN_W-1:0];
        REG_MAX_RTT:       max_rtt <= cfg_req.wdata[LEN_W-1:0];
        REG_ONU_PROC:      onu_proc <= cfg_req.wdata[LEN_W-1:0];
        REG_GATE:          gate_time <= cfg_req.wdata[LEN_W-1:0];
        REG_BURST_LEAD:    burst_lead <= cfg_req.wdata[LEN_W-1:0];
        REG_DISC_LASER: begin
          disc_on  <= cfg_req.wdata[15:0];
          disc_off <= cfg_req.wdata[31:16];
        end
        REG_SYNC_1G:       sync_1g <= cfg_req.wdata[LEN_W-1:0];
        REG_BURST_LEAD_1G: burst_lead_1g <= cfg_req.wdata[LEN_W-1:0];
        REG_RX_DELAY_10G:  delay[RATE_10G] <= cfg_req.wdata[RX_DELAY_W-1:0];
        REG_RX_DELAY_1G:   delay[RATE_1G] <= cfg_req.wdata[RX_DELAY_W-1:0];
        default:           ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) proc_gate <= '0;
    else proc_gate <= (LEN_W + 1)'(onu_proc) + (LEN_W + 1)'(gate_time);
  end

  gep_cfg_answer #(
      .cfg_req_t(cfg_req_t),
      .cfg_rsp_t(cfg_rsp_t),
      .TABLE_W  (LTIM_W)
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
      .tbl_go      (cfg_tbl_rd || cfg_tbl_wr),
      .tbl_rdata   (lt_rdata),
      .cfg_rsp     (cfg_rsp),
      .cfg_done    (cfg_done),
      .read_wait   (cfg_rd_wait)
  );

  // Count windows in the ring
  logic [RING_AW-1:0] ring_used;
  logic               ring_full;

  assign ring_used = ring_tail - ring_head;
  assign ring_full = (ring_used == RING_AW'(RING - 1));

  // Accept one grant at a time
  logic   busy;
  grant_t grant_q;
  logic   st_read;
  logic   st_capture;

  assign grant_ready = core_ready && init_done && !busy && !gate_req_valid && !ring_full &&
                       !cfg_tbl_hit;
  assign place_read = grant_valid && grant_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_read    <= 1'b0;
      st_capture <= 1'b0;
    end else begin
      st_read    <= place_read;
      st_capture <= st_read;
    end
  end

  always_ff @(posedge clk) begin
    if (place_read) grant_q <= grant;
  end

  // Forward link timing writes that meet the placement read
  logic        fwd_valid;
  ltim_entry_t fwd_entry;
  ltim_entry_t lt_entry;
  logic        lt_same_now;

  assign lt_same_now = lt_we && init_done && (lt_waddr == grant_q.llid[AW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fwd_valid <= 1'b0;
    else if (place_read) fwd_valid <= lt_we && init_done && (lt_waddr == grant.llid[AW-1:0]);
  end

  always_ff @(posedge clk) begin
    if (place_read) fwd_entry <= lt_wdata;
  end

  always_ff @(posedge clk) begin
    if (st_read) begin
      if (lt_same_now) lt_entry <= lt_wdata;
      else if (fwd_valid) lt_entry <= fwd_entry;
      else lt_entry <= lt_rdata;
    end
  end

  // Choose the window shape
  logic                             place_valid;
  gep_len_t                         place_rtt;
  logic      [  LEN_W:0]            place_guard;
  logic      [  LEN_W:0]            place_body;
  gep_len_t                         place_off;
  gep_len_t                         place_gap;
  gep_rate_e                        place_rate;
  logic                             disc_q;
  gep_rate_e                        win_rate;
  gep_len_t                         win_sync;
  gep_rate_e                        last_rate;
  logic      [RATES-1:0][LEN_W-1:0] gap_before;

  assign disc_q   = (grant_q.kind == WIN_DISCOVERY);
  assign win_rate = disc_q ? grant_q.rate : lt_entry.rate;
  assign win_sync = (win_rate == RATE_1G) ? sync_1g : sync_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) place_valid <= 1'b0;
    else place_valid <= st_capture;
  end

  always_ff @(posedge clk) begin
    if (st_capture) begin
      place_rtt   <= disc_q ? '0 : lt_entry.rtt;
      place_guard <= (LEN_W + 1)'(disc_q ? disc_on : lt_entry.laser_on) + (LEN_W + 1)'(win_sync);
      place_body  <= (LEN_W + 1)'(grant_q.length) + (LEN_W + 1)'(disc_q ? max_rtt : '0);
      place_off   <= disc_q ? disc_off : lt_entry.laser_off;
      place_gap   <= (win_rate != last_rate) ? gap_before[win_rate] : '0;
      place_rate  <= win_rate;
    end
  end

  // Remember the rate of the last placed window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_rate <= RATE_10G;
    else if (place_valid) last_rate <= place_rate;
  end

  // Split the receive delays and derive the gaps
  gep_usched_delay u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .delay     (delay),
      .rx_delay  (rx_delay),
      .gap_before(gap_before)
  );

  // Place the window
  logic                  out_valid;
  gep_time_t             out_win_start;
  gep_time_t             out_win_end;
  gep_time_t             out_arrival;
  gep_time_t             out_start;
  gep_time_t             out_deadline;
  logic      [LEN_W+1:0] out_gate_len;
  gep_time_t             next_free;

  gep_usched_place u_place (
      .clk          (clk),
      .rst_n        (rst_n),
      .now_tq       (now.tq),
      .now_loaded   (now_loaded),
      .lead         (lead),
      .proc_gate    (proc_gate),
      .in_valid     (place_valid),
      .in_rtt       (place_rtt),
      .in_guard     (place_guard),
      .in_body      (place_body),
      .in_length    (grant_q.length),
      .in_off       (place_off),
      .in_gap       (place_gap),
      .out_valid    (out_valid),
      .out_win_start(out_win_start),
      .out_win_end  (out_win_end),
      .out_arrival  (out_arrival),
      .out_start    (out_start),
      .out_deadline (out_deadline),
      .out_gate_len (out_gate_len),
      .next_free    (next_free)
  );

  assign timeline_end = next_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy <= 1'b0;
    else if (place_read) busy <= 1'b1;
    else if (out_valid) busy <= 1'b0;
  end

  // Write the window ring and the strobe ring
  gep_window_t ring_wdata;
  logic [LEN_W:0] ring_length;

  assign ring_length = place_body;
  assign ring_wdata = '{
          arrival: out_arrival,
          length: ring_length[LEN_W-1:0],
          llid: grant_q.llid,
          gen: grant_q.gen,
          kind: grant_q.kind,
          rate: place_rate
      };

  gep_window_t ring_rdata_raw;

  gep_ram_1r1w #(
      .DEPTH(RING),
      .WIDTH(WIN_W),
      .MACRO(1'b1)
  ) u_ring_ram (
      .clk  (clk),
      .re   (ring_rd_en),
      .raddr(ring_rd_slot),
      .rdata(ring_rdata_raw),
      .we   (out_valid),
      .waddr(ring_tail),
      .wdata(ring_wdata)
  );

  // Register ring reads for the burst monitor
  logic ring_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_rd_q <= 1'b0;
    else ring_rd_q <= ring_rd_en;
  end

  always_ff @(posedge clk) begin
    if (ring_rd_q) ring_rd_data <= ring_rdata_raw;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_tail <= '0;
    else if (out_valid) ring_tail <= ring_tail + 1'b1;
  end

  // Present the GATE request
  logic gate_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_req_valid <= 1'b0;
      gate_new       <= 1'b0;
    end else begin
      gate_new <= out_valid;
      if (out_valid) gate_req_valid <= 1'b1;
      else if (gate_req_ready) gate_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      gate_req.llid     <= grant_q.llid;
      gate_req.gen      <= grant_q.gen;
      gate_req.start    <= out_start;
      gate_req.length   <= out_gate_len[LEN_W-1:0];
      gate_req.deadline <= out_deadline;
      gate_req.kind     <= grant_q.kind;
      gate_req.slot     <= ring_tail;
      gate_req.rate     <= place_rate;
    end
  end

  // Keep window starts by ring slot for the strobe and the receive select
  //
  // The table keeps A modulo 2^31 beside the rate so that a word of 32 bits
  // still packs two entries into each macro word.
  localparam int unsigned TARGET_W = RX_DELAY_W + 4;

  logic        start_re;
  logic [ 7:0] start_raddr;
  logic [31:0] start_rdata;
  logic        strobe_req;
  logic [ 7:0] strobe_slot;
  logic        strobe_grant;
  logic        select_req;
  logic [ 7:0] select_slot;
  logic        select_grant;
  logic        select_first;

  gep_ram_1r1w #(
      .DEPTH(RING),
      .WIDTH(32),
      .MACRO(1'b1)
  ) u_start_ram (
      .clk  (clk),
      .re   (start_re),
      .raddr(start_raddr),
      .rdata(start_rdata),
      .we   (out_valid),
      .waddr(ring_tail),
      .wdata({place_rate, out_win_start[TIME_W-2:0]})
  );

  // Share the read port, alternating between the two readers
  assign select_grant = select_req && (select_first || !strobe_req);
  assign strobe_grant = strobe_req && !select_grant;
  assign start_re = strobe_grant || select_grant;
  assign start_raddr = select_grant ? select_slot : strobe_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) select_first <= 1'b0;
    else if (strobe_grant) select_first <= 1'b1;
    else if (select_grant) select_first <= 1'b0;
  end

  // Strobe the burst-mode receiver ahead of A
  logic [RATES-1:0][TARGET_W-1:0] strobe_target;
  logic [RATES-1:0][TARGET_W-1:0] select_target;

  assign strobe_target[RATE_10G] = TARGET_W'(burst_lead);
  assign strobe_target[RATE_1G]  = TARGET_W'(burst_lead_1g);

  gep_usched_strobe #(
      .TARGET_W(TARGET_W)
  ) u_strobe (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .target    (strobe_target),
      .rd_req    (strobe_req),
      .rd_slot   (strobe_slot),
      .rd_grant  (strobe_grant),
      .rd_data   (start_rdata),
      .ring_tail (ring_tail),
      .pulse     (burst_start),
      .pulse_rate(burst_rate)
  );

  // Select the receive path at A plus D
  for (genvar rate = 0; rate < RATES; rate++) begin : g_select_target
    assign select_target[rate] = TARGET_W'(0) - TARGET_W'(delay[rate]);
  end

  gep_usched_strobe #(
      .TARGET_W(TARGET_W)
  ) u_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .target    (select_target),
      .rd_req    (select_req),
      .rd_slot   (select_slot),
      .rd_grant  (select_grant),
      .rd_data   (start_rdata),
      .ring_tail (ring_tail),
      .pulse     (rx_sel.valid),
      .pulse_rate(rx_sel.rate)
  );

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Track the previous window end for the overlap check
  gep_time_t prev_end;
  gep_rate_e prev_rate;
  logic      prev_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_end   <= '0;
      prev_rate  <= RATE_10G;
    end else if (out_valid) begin
      prev_valid <= 1'b1;
      prev_end   <= out_win_end;
      prev_rate  <= place_rate;
    end else if (now_loaded) begin
      prev_valid <= 1'b0;
    end
  end

  // Compare the start plus its D with the previous end plus its D, in clocks
  logic signed [TIME_W+3:0] drain_room;

  assign drain_room = 5 * $signed(
      (TIME_W + 4)'($signed(gep_time_t'(out_win_start - prev_end)))
  ) + $signed(
      (TIME_W + 4)'(delay[place_rate])
  ) - $signed(
      (TIME_W + 4)'(delay[prev_rate])
  );

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    out_valid && prev_valid && (gep_time_t'(prev_end - now.tq) < gep_time_t'(1 << 24))
    |-> $signed(
      gep_time_t'(out_win_start - prev_end)
  ) >= 0);

  a_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    out_valid && prev_valid && (gep_time_t'(prev_end - now.tq) < gep_time_t'(1 << 24))
    |-> drain_room >= 0);

  // Follow each strobe from its placement, while local time runs one clock a cycle
  localparam int unsigned FORCED_AFTER_STROBE = 3;
  localparam int unsigned FORCED_AFTER_PLACE = 8;
  localparam longint TIME_CLOCKS = 64'(CLOCKS_PER_TQ) << TIME_W;

  longint          check_cycle;
  longint          steady_since;
  longint          strobe_due    [RING];
  longint          strobe_placed [RING];
  logic    [  7:0] strobe_slot_q;
  longint          strobe_last;
  longint          strobe_latest;
  longint          now_clocks;
  longint          now_clocks_q;
  longint          place_ahead;
  logic            strobe_tracked;

  assign now_clocks = longint'(CLOCKS_PER_TQ) * longint'(now.tq) + longint'(now.phase);
  assign place_ahead = longint'(CLOCKS_PER_TQ) * longint'($signed(out_win_start - now.tq)) -
                       longint'(now.phase) -
                       longint'((place_rate == RATE_1G) ? 64'(burst_lead_1g) : 64'(burst_lead));
  assign strobe_tracked = (strobe_placed[strobe_slot_q] > steady_since);

  always_comb begin
    strobe_latest = strobe_due[strobe_slot_q];
    if (strobe_last + longint'(FORCED_AFTER_STROBE) > strobe_latest) begin
      strobe_latest = strobe_last + longint'(FORCED_AFTER_STROBE);
    end
    if (strobe_placed[strobe_slot_q] + longint'(FORCED_AFTER_PLACE) > strobe_latest) begin
      strobe_latest = strobe_placed[strobe_slot_q] + longint'(FORCED_AFTER_PLACE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_cycle   <= 0;
      steady_since  <= 0;
      strobe_slot_q <= '0;
      strobe_last   <= 0;
      now_clocks_q  <= 0;
    end else begin
      check_cycle  <= check_cycle + 1;
      now_clocks_q <= now_clocks;
      if ((now_clocks - now_clocks_q + TIME_CLOCKS) % TIME_CLOCKS != 1) steady_since <= check_cycle;
      if (burst_start) begin
        strobe_slot_q <= strobe_slot_q + 1'b1;
        strobe_last   <= check_cycle;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      strobe_due[ring_tail]    <= check_cycle + place_ahead;
      strobe_placed[ring_tail] <= check_cycle;
    end
  end

  // A strobe is never early, and a forced one keeps its bound
  a_strobe_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    burst_start && strobe_tracked |-> check_cycle >= strobe_due[strobe_slot_q]);

  a_strobe_forced_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    burst_start && strobe_tracked |-> check_cycle <= strobe_latest);

  a_gate_deadline_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) gate_new |-> $signed(
      gep_time_t'(gate_req.deadline - now.tq)
  ) >= $signed(
      TIME_W'(lead)
  ) - $signed(
      TIME_W'(proc_gate)
  ));

  a_gate_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    gate_req_valid && !gate_req_ready |=> gate_req_valid && $stable(
      gate_req
  ));

  a_grant_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) grant_ready |-> !busy && !gate_req_valid);

  a_ring_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_valid |-> !ring_full);

  a_gate_len_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    out_valid |-> out_gate_len[LEN_W+1:LEN_W] == 2'b00);

  a_ring_len_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_valid |-> !ring_length[LEN_W]);

  a_ltim_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ltim_ack |=> !ltim_ack || $past(
      ltim.valid
  ));

  a_no_grant_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !core_ready |-> !grant_ready);
`endif

endmodule
