// MPCP engine

module gep_mpcp
  import gep_pkg::*;
  import gep_mpcp_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t,
    parameter type tx_beat_t = gep_tx_beat_t,
    parameter type rx_beat_t = gep_rx_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    input  cfg_req_t     cfg_req,
    output cfg_rsp_t     cfg_rsp,
    output gep_cnt_evt_t cnt_evt,
    output gep_irq_t     irq_evt,

    // Local time
    output gep_now_t      now,
    output logic          now_loaded,
    input  gep_time_set_t time_set,

    // MPCPDUs
    input  rx_beat_t       rx_beat,
    input  logic           rx_valid,
    input  gep_rx_delays_t rx_delay,
    output tx_beat_t       tx_beat,
    output logic           tx_valid,
    input  logic           tx_ready,

    // OLT: RS filter lookup
    input  gep_lookup_req_t lookup_req,
    output gep_lookup_rsp_t lookup_rsp,

    // OLT: allocator, queues, timeline and burst monitor
    output gep_report_t   report,
    output gep_reg_msg_t  reg_msg,
    input  gep_llid_msg_t dba_retired,
    output gep_qctl_t     qctl,
    input  gep_llid_msg_t dsq_flushed,
    input  gep_gate_req_t gate_req,
    input  logic          gate_req_valid,
    output logic          gate_req_ready,
    output gep_ltim_t     ltim,
    input  logic          ltim_ack,
    input  gep_llid_msg_t usmon_dereg,
    output logic          usmon_dereg_ready,

    // OLT: encryption state and its retirement step
    input  logic          crypt_any_enabled,
    output gep_llid_msg_t crypt_retire,
    input  gep_llid_msg_t crypt_retire_ack,

    // ONU: link state, grants and REPORT values
    output gep_llid_t       onu_llid,
    output logic            onu_registered,
    output gep_onu_grant_t  onu_grant,
    output gep_ts_evt_t     ts_evt,
    input  gep_grant_exec_t grant_exec,
    input  gep_onu_report_t onu_report,
    input  logic            onu_dereg
);

  localparam bit OLT = (CFG.variant == GEP_OLT);
  localparam int unsigned NOTIFY_DEPTH = 16;
  localparam int unsigned RETIRE_DEPTH = 8;
  localparam int unsigned RETIRE_ACK_BOUND = 28;

  // Programmed values

  logic             drift_dereg_en;
  logic             timeout_en;
  logic      [15:0] sa_hi;
  logic      [31:0] sa_lo;
  gep_time_t        timeout;
  gep_len_t         drift_guard;
  gep_time_t        quarantine;
  gep_len_t         sync_time;
  gep_len_t         sync_time_1g;
  gep_len_t         disc_info;
  logic      [ 7:0] laser_on;
  logic      [ 7:0] laser_off;
  gep_len_t         scan_interval;
  gep_time_t        time_load_tq;
  logic      [15:0] seed;
  gep_len_t         req_len;
  mpcp_cfg_t        cfgv;

  always_comb begin
    cfgv.drift_dereg_en = drift_dereg_en;
    cfgv.timeout_en     = timeout_en;
    cfgv.sa             = {sa_hi, sa_lo};
    cfgv.timeout        = timeout;
    cfgv.drift_guard    = drift_guard;
    cfgv.quarantine     = quarantine;
    cfgv.sync_time      = sync_time;
    cfgv.sync_time_1g   = sync_time_1g;
    cfgv.disc_info      = OLT ? disc_info : ONU_DISC_INFO;
    cfgv.laser_on       = laser_on;
    cfgv.laser_off      = laser_off;
    cfgv.scan_interval  = scan_interval;
    cfgv.req_len        = req_len;
  end

  // Decode the configuration bus

  logic              cfg_hit;
  logic              cfg_done;
  logic              reg_access;
  logic              reg_write;
  logic       [15:0] reg_index;
  logic       [31:0] reg_wdata;
  logic              reg_known;
  logic              reg_writable;
  logic       [31:0] reg_rdata;
  logic              reg_ack;
  logic              reg_err;
  logic       [31:0] reg_ack_data;
  table_req_t        tbl_req;
  table_rsp_t        tbl_rsp;
  logic       [15:0] free_count;
  logic       [ 3:0] reg_pending;
  logic       [ 1:0] onu_state;
  logic              sw_dereg_room;

  assign cfg_hit    = cfg_req.valid && (cfg_req.unit == GEP_U_MPCP) && !cfg_done;
  assign reg_access = cfg_hit && !cfg_req.is_table && !reg_ack;
  assign reg_write  = reg_access && cfg_req.write && reg_writable;
  assign reg_index  = cfg_req.index;
  assign reg_wdata  = cfg_req.wdata[31:0];

  always_comb begin
    tbl_req          = '0;
    tbl_req.valid    = cfg_hit && cfg_req.is_table;
    tbl_req.write    = cfg_req.write;
    tbl_req.table_id = cfg_req.table_id;
    tbl_req.index    = cfg_req.index;
    tbl_req.wdata    = cfg_req.wdata;
  end

  // Read registers
  always_comb begin
    reg_known    = 1'b1;
    reg_writable = 1'b1;
    reg_rdata    = '0;
    case (reg_index)
      REG_CTRL:          reg_rdata = {30'd0, timeout_en, drift_dereg_en};
      REG_TIME_NOW: begin
        reg_rdata    = now.tq;
        reg_writable = 1'b0;
      end
      REG_TIME_SET:      reg_rdata = time_load_tq;
      // Refuse a time load while any queue is encrypted, to avoid repeating IV times
      REG_TIME_LOAD:     reg_writable = OLT && !crypt_any_enabled;
      REG_SA_HI:         reg_rdata = {16'd0, sa_hi};
      REG_SA_LO:         reg_rdata = sa_lo;
      REG_TIMEOUT:       reg_rdata = timeout;
      REG_DRIFT_GUARD:   reg_rdata = {16'd0, drift_guard};
      REG_QUARANTINE:    reg_rdata = quarantine;
      REG_SYNC_TIME:     reg_rdata = {16'd0, sync_time};
      REG_DISC_INFO: begin
        reg_rdata    = {16'd0, cfgv.disc_info};
        reg_writable = OLT;
      end
      REG_LASER:         reg_rdata = {16'd0, laser_off, laser_on};
      REG_SCAN_INTERVAL: reg_rdata = {16'd0, scan_interval};
      // Refuse a DEREG that its source FIFO has no room for, so software retries
      REG_DEREG:         reg_writable = !OLT || sw_dereg_room;
      REG_STATUS: begin
        reg_rdata    = OLT ? {12'd0, reg_pending, free_count}
                     : {1'b0, onu_llid, 13'd0, onu_state, onu_registered};
        reg_writable = 1'b0;
      end
      REG_SEED:          reg_rdata = {16'd0, seed};
      REG_REQ_LEN:       reg_rdata = {16'd0, req_len};
      REG_SYNC_TIME_1G: begin
        reg_rdata    = OLT ? {16'd0, sync_time_1g} : '0;
        reg_known    = OLT;
        reg_writable = OLT;
      end
      default: begin
        reg_known    = 1'b0;
        reg_writable = 1'b0;
      end
    endcase
  end

  // Write registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_dereg_en <= 1'b1;
      timeout_en     <= 1'b1;
      sa_hi          <= '0;
      sa_lo          <= '0;
      timeout        <= 32'd3_125_000;
      drift_guard    <= 16'd16;
      quarantine     <= 32'd6_250_000;
      sync_time      <= 16'd32;
      sync_time_1g   <= 16'd53;
      disc_info      <= 16'h0003;
      laser_on       <= 8'd8;
      laser_off      <= 8'd8;
      scan_interval  <= 16'd16;
      time_load_tq   <= '0;
      seed           <= 16'hace1;
      req_len        <= 16'd8;
    end else if (reg_write) begin
      case (reg_index)
        REG_CTRL: begin
          drift_dereg_en <= reg_wdata[0];
          timeout_en     <= reg_wdata[1];
        end
        REG_TIME_SET:      time_load_tq <= reg_wdata;
        REG_SA_HI:         sa_hi <= reg_wdata[15:0];
        REG_SA_LO:         sa_lo <= reg_wdata;
        REG_TIMEOUT:       timeout <= reg_wdata;
        REG_DRIFT_GUARD:   drift_guard <= reg_wdata[15:0];
        REG_QUARANTINE:    quarantine <= reg_wdata;
        REG_SYNC_TIME:     sync_time <= reg_wdata[15:0];
        REG_SYNC_TIME_1G:  sync_time_1g <= reg_wdata[15:0];
        REG_DISC_INFO:     disc_info <= reg_wdata[15:0];
        REG_LASER: begin
          laser_on  <= reg_wdata[7:0];
          laser_off <= reg_wdata[15:8];
        end
        REG_SCAN_INTERVAL: scan_interval <= reg_wdata[15:0];
        REG_SEED:          seed <= reg_wdata[15:0];
        REG_REQ_LEN:       req_len <= reg_wdata[15:0];
        default:           ;
      endcase
    end
  end

  logic          seed_load;
  gep_llid_msg_t sw_dereg;
  gep_time_set_t sw_time_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_load   <= 1'b0;
      sw_dereg    <= '0;
      sw_time_set <= '0;
    end else begin
      seed_load         <= reg_write && (reg_index == REG_SEED);
      sw_dereg.valid    <= reg_write && (reg_index == REG_DEREG);
      sw_dereg.llid     <= reg_wdata[LLID_W-1:0];
      sw_time_set.valid <= reg_write && (reg_index == REG_TIME_LOAD);
      sw_time_set.tq    <= time_load_tq;
      sw_time_set.phase <= reg_wdata[PHASE_W-1:0];
    end
  end

  // Answer register accesses in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ack      <= 1'b0;
      reg_err      <= 1'b0;
      reg_ack_data <= '0;
      cfg_done     <= 1'b0;
    end else begin
      reg_ack      <= reg_access;
      reg_err      <= !reg_known || (cfg_req.write && !reg_writable);
      reg_ack_data <= reg_rdata;
      if (cfg_rsp.ack) cfg_done <= 1'b1;
      else if (!cfg_req.valid) cfg_done <= 1'b0;
    end
  end

  always_comb begin
    cfg_rsp       = '0;
    cfg_rsp.ack   = reg_ack || tbl_rsp.ack;
    cfg_rsp.err   = reg_ack ? reg_err : tbl_rsp.err;
    cfg_rsp.rdata = reg_ack ? CFG_DATA_W'(reg_ack_data) : tbl_rsp.rdata;
  end

  // Local time

  logic tq_tick;

  gep_mpcp_time u_time (
      .clk     (clk),
      .rst_n   (rst_n),
      .time_set(OLT ? sw_time_set : time_set),
      .now       (now),
      .now_loaded(now_loaded),
      .tq_tick   (tq_tick)
  );

  // Receive

  rx_msg_t      msg;
  logic         msg_ok;
  gep_cnt_evt_t parse_evt;

  gep_mpcp_parse #(
      .OLT      (OLT),
      .rx_beat_t(rx_beat_t)
  ) u_parse (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (core_ready),
      .rx_delay(rx_delay),
      .rx_beat (rx_beat),
      .rx_valid(rx_valid),
      .msg     (msg),
      .msg_ok  (msg_ok),
      .cnt_evt (parse_evt)
  );

  // Encryption retirement step
  logic retire_full;
  logic retire_send;
  logic retire_wait;

  if (OLT) begin : g_olt
    notify_t            notify;
    logic               notify_valid;
    logic         [4:0] notify_free;
    logic               reg_done;
    frame_desc_t        reg_desc;
    logic               reg_desc_valid;
    logic               reg_desc_ready;
    gep_cnt_evt_t       link_evt;
    gep_cnt_evt_t       link_reg_evt;
    gep_cnt_evt_t       link_drop_evt;
    gep_cnt_evt_t       seq_evt;
    gep_cnt_evt_t       build_evt;
    logic               irq_registered;
    logic               irq_drift;
    logic               irq_reg_drop;
    logic               irq_deregistered;

    gep_mpcp_link #(
        .CFG(CFG)
    ) u_link (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_done     (init_done),
        .cfgv          (cfgv),
        .now           (now),
        .msg           (msg),
        .msg_ok        (msg_ok),
        .usmon_dereg   (usmon_dereg),
        .sw_dereg      (sw_dereg),
        .dba_retired   (dba_retired),
        .dsq_flushed   (crypt_retire_ack),
        .tbl_req       (tbl_req),
        .tbl_rsp       (tbl_rsp),
        .sw_dereg_room (sw_dereg_room),
        .usmon_dereg_ready(usmon_dereg_ready),
        .lookup_req    (lookup_req),
        .lookup_rsp    (lookup_rsp),
        .report        (report),
        .notify        (notify),
        .notify_valid  (notify_valid),
        .notify_free   (notify_free),
        .reg_done      (reg_done),
        .cnt_evt       (link_evt),
        .reg_evt       (link_reg_evt),
        .drop_evt      (link_drop_evt),
        .irq_registered(irq_registered),
        .irq_drift     (irq_drift),
        .irq_reg_drop  (irq_reg_drop),
        .free_count    (free_count),
        .reg_pending   (reg_pending)
    );

    // Retire the LLID in gep_crypt once gep_dsq has flushed its queue, so its
    // acknowledgement completes the queue step of the retirement.
    gep_llid_t                              retire_head;
    logic                                   retire_empty;
    logic      [$clog2(RETIRE_DEPTH+1)-1:0] unused_retire_count;

    assign retire_send = !retire_empty && !retire_wait;

    gep_fifo #(
        .WIDTH(LLID_W),
        .DEPTH(RETIRE_DEPTH)
    ) u_retire_fifo (
        .clk  (clk),
        .rst_n(rst_n),
        .push (dsq_flushed.valid),
        .wdata(dsq_flushed.llid),
        .pop  (retire_send),
        .rdata(retire_head),
        .empty(retire_empty),
        .full (retire_full),
        .count(unused_retire_count)
    );

    // Keep one request outstanding
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        crypt_retire <= '0;
        retire_wait  <= 1'b0;
      end else begin
        crypt_retire.valid <= retire_send;
        if (retire_send) begin
          crypt_retire.llid <= retire_head;
          retire_wait       <= 1'b1;
        end else if (crypt_retire_ack.valid) begin
          retire_wait <= 1'b0;
        end
      end
    end

    gep_mpcp_reg #(
        .DEPTH(NOTIFY_DEPTH)
    ) u_reg (
        .clk             (clk),
        .rst_n           (rst_n),
        .notify          (notify),
        .notify_valid    (notify_valid),
        .notify_free     (notify_free),
        .reg_done        (reg_done),
        .reg_desc        (reg_desc),
        .reg_desc_valid  (reg_desc_valid),
        .reg_desc_ready  (reg_desc_ready),
        .ltim            (ltim),
        .ltim_ack        (ltim_ack),
        .reg_msg         (reg_msg),
        .qctl            (qctl),
        .cnt_evt         (seq_evt),
        .irq_deregistered(irq_deregistered)
    );

    gep_mpcp_build #(
        .DEPTH    (CFG.mpcp_fifo),
        .tx_beat_t(tx_beat_t)
    ) u_build (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable        (core_ready),
        .cfgv          (cfgv),
        .gate_req      (gate_req),
        .gate_req_valid(gate_req_valid),
        .gate_req_ready(gate_req_ready),
        .reg_desc      (reg_desc),
        .reg_desc_valid(reg_desc_valid && core_ready),
        .reg_desc_ready(reg_desc_ready),
        .tx_beat       (tx_beat),
        .tx_valid      (tx_valid),
        .tx_ready      (tx_ready),
        .cnt_evt       (build_evt)
    );

    gep_mpcp_cnt #(
        .SOURCES(6)
    ) u_cnt (
        .clk    (clk),
        .rst_n  (rst_n),
        .events ({build_evt, seq_evt, link_drop_evt, link_reg_evt, link_evt, parse_evt}),
        .cnt_evt(cnt_evt)
    );

    always_comb begin
      irq_evt                   = '0;
      irq_evt[IRQ_REGISTERED]   = irq_registered;
      irq_evt[IRQ_DEREGISTERED] = irq_deregistered;
      irq_evt[IRQ_DRIFT]        = irq_drift;
      irq_evt[IRQ_REG_DROP]     = irq_reg_drop;
    end

    assign onu_llid       = LLID_BCAST;
    assign onu_registered = 1'b0;
    assign onu_grant      = '0;
    assign ts_evt         = '0;
    assign onu_state      = '0;

    // ONU inputs, idle in this build
    logic unused_onu;
    assign unused_onu = ^{grant_exec, onu_report, onu_dereg, seed_load, tq_tick};
  end else begin : g_onu
    gep_cnt_evt_t onu_evt;
    gep_cnt_evt_t frame_evt;
    gep_cnt_evt_t timeout_evt;
    logic         irq_registered;
    logic         irq_deregistered;

    gep_mpcp_onu #(
        .CFG      (CFG),
        .tx_beat_t(tx_beat_t)
    ) u_onu (
        .clk             (clk),
        .rst_n           (rst_n),
        .enable          (core_ready),
        .cfgv            (cfgv),
        .tq_tick         (tq_tick),
        .seed_load       (seed_load),
        .seed            (seed),
        .sw_dereg        (sw_dereg.valid),
        .msg             (msg),
        .msg_ok          (msg_ok),
        .grant_exec      (grant_exec),
        .onu_report      (onu_report),
        .onu_dereg       (onu_dereg),
        .tx_beat         (tx_beat),
        .tx_valid        (tx_valid),
        .tx_ready        (tx_ready),
        .onu_llid        (onu_llid),
        .onu_registered  (onu_registered),
        .onu_grant       (onu_grant),
        .ts_evt          (ts_evt),
        .cnt_evt         (onu_evt),
        .frame_evt       (frame_evt),
        .timeout_evt     (timeout_evt),
        .irq_registered  (irq_registered),
        .irq_deregistered(irq_deregistered),
        .state_out       (onu_state)
    );

    gep_mpcp_cnt #(
        .SOURCES(4)
    ) u_cnt (
        .clk    (clk),
        .rst_n  (rst_n),
        .events ({timeout_evt, frame_evt, onu_evt, parse_evt}),
        .cnt_evt(cnt_evt)
    );

    always_comb begin
      irq_evt                   = '0;
      irq_evt[IRQ_REGISTERED]   = irq_registered;
      irq_evt[IRQ_DEREGISTERED] = irq_deregistered;
    end

    // One link in registers, nothing to initialise
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) init_done <= 1'b0;
      else init_done <= 1'b1;
    end

    assign tbl_rsp.ack    = tbl_req.valid && !cfg_done && !reg_ack;
    assign tbl_rsp.err    = 1'b1;
    assign tbl_rsp.rdata  = '0;
    assign lookup_rsp     = '0;
    assign report         = '0;
    assign reg_msg        = '0;
    assign qctl           = '0;
    assign gate_req_ready = 1'b0;
    assign ltim           = '0;
    assign crypt_retire   = '0;
    assign usmon_dereg_ready = 1'b0;
    assign sw_dereg_room  = 1'b0;
    assign retire_full    = 1'b0;
    assign retire_send    = 1'b0;
    assign retire_wait    = 1'b0;
    assign free_count     = '0;
    assign reg_pending    = '0;

    // OLT inputs, idle in this build
    logic unused_olt;
    assign unused_olt = ^{lookup_req, dba_retired, dsq_flushed, gate_req, gate_req_valid,
                          ltim_ack, usmon_dereg, tbl_req, sw_dereg.llid, crypt_retire_ack,
                          retire_full, retire_send, retire_wait, disc_info, sync_time_1g,
                          sw_dereg_room};
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_cfg_one_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_rsp.ack |=> !cfg_rsp.ack);
  a_idle_rsp :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !cfg_req.valid || cfg_req.unit != GEP_U_MPCP |-> !cfg_rsp.ack || cfg_done || $past(
      cfg_hit
  ));
  // gep_crypt answers each retirement within its bound, for the LLID asked
  if (OLT) begin : g_retire_checks
    a_retire_room :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      dsq_flushed.valid |-> !retire_full);
    a_retire_ack_expected :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      crypt_retire_ack.valid |-> retire_wait);
    a_retire_ack_llid :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      crypt_retire_ack.valid |-> crypt_retire_ack.llid == crypt_retire.llid);
    a_retire_ack_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      crypt_retire.valid |-> ##[0:RETIRE_ACK_BOUND] crypt_retire_ack.valid);
  end

  a_gate_ready_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) gate_req_ready |-> core_ready);
`endif

endmodule
