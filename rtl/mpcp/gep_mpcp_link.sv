// OLT link table pipeline

module gep_mpcp_link
  import gep_pkg::*;
  import gep_mpcp_pkg::*;
#(
    parameter gep_cfg_t    CFG            = GEP_CFG_OLT,
    parameter int unsigned NOTIFY_RESERVE = 4
) (
    input  logic      clk,
    input  logic      rst_n,
    output logic      init_done,
    input  mpcp_cfg_t cfgv,
    input  gep_now_t  now,

    // Event sources
    input  rx_msg_t       msg,
    input  logic          msg_ok,
    input  gep_llid_msg_t usmon_dereg,
    input  gep_llid_msg_t sw_dereg,
    input  gep_llid_msg_t dba_retired,
    input  gep_llid_msg_t dsq_flushed,
    input  table_req_t    tbl_req,
    output table_rsp_t    tbl_rsp,
    output logic          sw_dereg_room,
    output logic          usmon_dereg_ready,

    // RS filter slot
    input  gep_lookup_req_t lookup_req,
    output gep_lookup_rsp_t lookup_rsp,

    // Results
    output gep_report_t         report,
    output notify_t             notify,
    output logic                notify_valid,
    input  logic         [ 4:0] notify_free,
    input  logic                reg_done,
    output gep_cnt_evt_t        cnt_evt,
    output gep_cnt_evt_t        reg_evt,
    output gep_cnt_evt_t        drop_evt,
    output logic                irq_registered,
    output logic                irq_drift,
    output logic                irq_reg_drop,
    output logic         [15:0] free_count,
    output logic         [ 3:0] reg_pending
);

  localparam int unsigned LLIDS = CFG.llids;
  localparam int unsigned AW = CFG.llid_aw;
  localparam int unsigned REG_FIFO = CFG.reg_fifo;
  localparam logic [3:0] TABLE_RING_ID = TABLE_FREE_RING;

  typedef logic [AW-1:0] index_t;

  typedef struct packed {
    logic        valid;
    link_event_t event_q;
    logic        drop;     // REGISTER_REQ without an LLID or a pending place
  } stage_t;

  typedef struct packed {
    logic        valid;
    index_t      llid;
    link_entry_t data;
  } write_t;

  function automatic logic in_range(gep_llid_t llid);
    return llid < LLID_W'(LLIDS);
  endfunction

  // Initialise both tables

  logic   init_busy;
  index_t init_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_idx  <= '0;
      init_done <= 1'b0;
    end else if (init_busy) begin
      init_idx <= init_idx + 1'b1;
      if (init_idx == index_t'(LLIDS - 1)) begin
        init_busy <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // Link table and free-LLID ring

  logic        link_re;
  index_t      link_raddr;
  link_entry_t link_rdata;
  logic        link_we;
  index_t      link_waddr;
  link_entry_t link_wdata;

  gep_ram_1r1w #(
      .DEPTH(LLIDS),
      .WIDTH(LINK_W)
  ) u_link (
      .clk  (clk),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(link_rdata),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata)
  );

  // Software table access

  logic   table_link;
  logic   table_ring;
  logic   table_issued;
  logic   table_pop;
  logic   table_pending;
  logic   ring_sw_read;
  logic   ring_sw_ack;
  index_t ring_sw_rdata;

  assign table_link    = tbl_req.valid && (tbl_req.table_id == TABLE_LINK)
                      && (tbl_req.index < 16'(LLIDS));
  assign table_ring    = tbl_req.valid && (tbl_req.table_id == TABLE_RING_ID)
                      && (tbl_req.index < 16'(LLIDS)) && !tbl_req.write;
  assign table_pending = table_link && init_done && !table_issued;
  assign ring_sw_read = table_ring && init_done && !table_issued;

  // Free-LLID ring

  logic   ring_push;
  index_t ring_push_llid;
  logic   free_pop;
  index_t free_llid;
  logic   free_empty;

  gep_mpcp_ring #(
      .CFG(CFG)
  ) u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_busy (init_busy),
      .init_idx  (init_idx),
      .enable    (init_done),
      .push      (ring_push),
      .push_llid (ring_push_llid),
      .pop       (free_pop),
      .free_llid (free_llid),
      .free_empty(free_empty),
      .free_count(free_count),
      .sw_read   (ring_sw_read),
      .sw_index  (index_t'(tbl_req.index)),
      .sw_ack    (ring_sw_ack),
      .sw_rdata  (ring_sw_rdata)
  );

  // Event sources and arbitration

  logic        issue;
  logic        lookup_slot;
  logic        room;
  link_event_t src_event;
  logic        src_table;
  logic        rate_drop;

  // The RS lookup takes the read port in its request cycle and no event
  // issues, so the lookup answer keeps its fixed latency.
  assign lookup_slot = lookup_req.valid;

  // Issue an event that can push a message only while every event in
  // flight can still push one.
  assign room = (notify_free >= 5'(NOTIFY_RESERVE));

  gep_mpcp_src #(
      .CFG(CFG)
  ) u_src (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (init_done),
      .cfgv         (cfgv),
      .msg          (msg),
      .msg_ok       (msg_ok),
      .usmon_dereg  (usmon_dereg),
      .sw_dereg     (sw_dereg),
      .dba_retired  (dba_retired),
      .dsq_flushed  (dsq_flushed),
      .table_pending(table_pending),
      .table_index  (index_t'(tbl_req.index)),
      .sw_dereg_room(sw_dereg_room),
      .usmon_dereg_ready(usmon_dereg_ready),
      .issue_allowed(init_done && !lookup_slot),
      .notify_room  (room),
      .issue        (issue),
      .event_out    (src_event),
      .from_table   (src_table),
      .drop_evt     (drop_evt),
      .rate_drop    (rate_drop)
  );

  assign table_pop = issue && src_table;

  // Give a REGISTER_REQ its LLID

  stage_t s0;
  logic   reg_request;
  logic   reg_accept;

  assign reg_request = (src_event.kind == EV_REG_REQ);
  assign reg_accept  = !free_empty && (reg_pending < 4'(REG_FIFO));
  assign free_pop    = issue && reg_request && reg_accept;

  always_comb begin
    s0         = '0;
    s0.valid   = issue;
    s0.event_q = src_event;
    if (reg_request) begin
      s0.event_q.llid = gep_llid_t'(free_llid);
      s0.drop         = !reg_accept;
    end
  end

  always_comb begin
    link_re    = lookup_slot || issue;
    link_raddr = lookup_slot ? index_t'(lookup_req.llid) : index_t'(s0.event_q.llid);
  end

  // Pipeline registers

  stage_t            s1;
  stage_t            s2;
  link_entry_t       read_q;
  write_t            w3;
  write_t            history1;
  write_t            history2;
  logic              lookup1;
  logic              lookup2;
  logic              lookup3;
  logic        [1:0] lookup_kind1;
  logic        [1:0] lookup_kind2;
  index_t            lookup_llid1;
  logic              lookup_enabled3;

  localparam logic [1:0] LookupTable = 2'd0;
  localparam logic [1:0] LookupBcast = 2'd1;
  localparam logic [1:0] LookupNone = 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1       <= '0;
      s2       <= '0;
      history1 <= '0;
      history2 <= '0;
      lookup1  <= 1'b0;
      lookup2  <= 1'b0;
      lookup3  <= 1'b0;
    end else begin
      s1       <= s0;
      s2       <= s1;
      history1 <= w3;
      history2 <= history1;
      lookup1  <= lookup_slot;
      lookup2  <= lookup1;
      lookup3  <= lookup2;
    end
  end

  // Register the SRAM word before use
  always_ff @(posedge clk) begin
    read_q <= link_rdata;
    lookup_llid1 <= index_t'(lookup_req.llid);
    lookup_kind1 <= (lookup_req.llid == LLID_BCAST) ? LookupBcast : in_range(
        lookup_req.llid
    ) ? LookupTable : LookupNone;
    lookup_kind2 <= lookup_kind1;
  end

  // S2 uses a word read two cycles earlier, which misses the write in S3
  // and the two writes before it. The newest of them that hits the LLID is
  // chosen in S1 and registered, so that no LLID compare sits in front of
  // the drift and timeout arithmetic of S2.
  typedef struct packed {
    logic write;
    logic history1;
    logic history2;
    logic ram;
  } forward_t;

  logic     s1_busy;
  index_t   s1_llid;
  logic     hit_write;
  logic     hit_history1;
  logic     hit_history2;
  forward_t forward_next;
  forward_t forward_sel;
  logic     write_entry;
  index_t   s2_llid;

  // Match the S1 slot against the coming writes
  assign s1_busy      = s1.valid || lookup1;
  assign s1_llid      = lookup1 ? lookup_llid1 : index_t'(s1.event_q.llid);
  assign hit_write    = s1_busy && write_entry && (s2_llid == s1_llid);
  assign hit_history1 = s1_busy && w3.valid && (w3.llid == s1_llid);
  assign hit_history2 = s1_busy && history1.valid && (history1.llid == s1_llid);

  // Keep only the newest hit
  always_comb begin
    forward_next          = '0;
    forward_next.write    = hit_write;
    forward_next.history1 = !hit_write && hit_history1;
    forward_next.history2 = !hit_write && !hit_history1 && hit_history2;
    forward_next.ram      = !hit_write && !hit_history1 && !hit_history2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_sel     <= '0;
      forward_sel.ram <= 1'b1;
    end else begin
      forward_sel <= forward_next;
    end
  end

  function automatic logic is_enabled(link_state_e state);
    return (state == LINK_PENDING) || (state == LINK_REGISTERED);
  endfunction

  // Time thresholds, one cycle old
  gep_time_t timeout_edge;
  gep_time_t quarantine_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_edge    <= '0;
      quarantine_edge <= '0;
    end else begin
      timeout_edge    <= now.tq - cfgv.timeout;
      quarantine_edge <= now.tq - cfgv.quarantine;
    end
  end

  // S2: compute the new entry and its actions

  link_entry_t             entry;
  link_entry_t             next;
  logic                    push_notify;
  notify_t                 notify_next;
  logic                    send_report;
  logic                    count;
  gep_cnt_e                count_id;
  logic                    count_global;
  logic                    flag_registered;
  logic                    flag_drift;
  logic                    flag_reg_drop;
  logic                    push_ring;
  logic                    table_done;
  logic                    drift;
  logic                    timed_out;
  logic                    quarantine_over;
  logic        [MAC_W-1:0] req_mac;
  logic        [      7:0] req_pending;
  logic        [      7:0] req_laser_on;
  logic        [      7:0] req_laser_off;
  logic        [     15:0] ack_port;
  logic        [      7:0] ack_flags;

  assign s2_llid = index_t'(s2.event_q.llid);
  assign entry = ({LINK_W{forward_sel.write}} & w3.data)
               | ({LINK_W{forward_sel.history1}} & history1.data)
               | ({LINK_W{forward_sel.history2}} & history2.data)
               | ({LINK_W{forward_sel.ram}} & read_q);
  assign {req_mac, req_pending, req_laser_on, req_laser_off} = s2.event_q.payload;
  assign {ack_port, ack_flags} = s2.event_q.payload[23:0];

  assign drift = ({1'b0, s2.event_q.rtt} > {1'b0, entry.rtt} + {1'b0, cfgv.drift_guard})
              || ({1'b0, entry.rtt} > {1'b0, s2.event_q.rtt} + {1'b0, cfgv.drift_guard});
  assign timed_out = $signed(entry.last - timeout_edge) < 0;
  assign quarantine_over = $signed(entry.last - quarantine_edge) < 0;

  always_comb begin
    next             = entry;
    write_entry      = 1'b0;
    push_notify      = 1'b0;
    notify_next      = '0;
    send_report      = 1'b0;
    count            = 1'b0;
    count_id         = CNT_MPCP_STALE;
    count_global     = 1'b0;
    flag_registered  = 1'b0;
    flag_drift       = 1'b0;
    flag_reg_drop    = 1'b0;
    push_ring        = 1'b0;
    table_done       = 1'b0;

    notify_next.llid = gep_llid_t'(s2_llid);
    notify_next.gen  = entry.gen;
    notify_next.mac  = entry.mac;
    notify_next.rtt  = entry.rtt;
    notify_next.rate = entry.rate;

    if (s2.valid) begin
      unique case (s2.event_q.kind)
        EV_REG_REQ: begin
          if (s2.drop) begin
            count         = 1'b1;
            count_id      = CNT_MPCP_REG_DROP;
            count_global  = 1'b1;
            flag_reg_drop = 1'b1;
          end else begin
            next.state = LINK_PENDING;
            next.gen = entry.gen + 1'b1;
            next.mac = req_mac;
            next.rtt = s2.event_q.rtt;
            next.rate = s2.event_q.rate;
            next.last = now.tq;
            next.dba_done = 1'b0;
            next.dsq_done = 1'b0;
            write_entry = 1'b1;
            push_notify = 1'b1;
            notify_next.dereg = 1'b0;
            notify_next.gen = next.gen;
            notify_next.mac = req_mac;
            notify_next.rtt = s2.event_q.rtt;
            notify_next.rate = s2.event_q.rate;
            notify_next.pending = req_pending;
            notify_next.laser_on = (req_laser_on > cfgv.laser_on) ? req_laser_on : cfgv.laser_on;
            notify_next.laser_off = (req_laser_off > cfgv.laser_off) ? req_laser_off
                                  : cfgv.laser_off;
          end
        end

        EV_REPORT, EV_REG_ACK: begin
          if (!is_enabled(entry.state)) begin
            count = 1'b1;
          end else begin
            next.last   = now.tq;
            write_entry = 1'b1;
            if (drift) begin
              count      = 1'b1;
              count_id   = CNT_MPCP_DRIFT;
              flag_drift = 1'b1;
            end
            if (drift && cfgv.drift_dereg_en) begin
              push_notify = 1'b1;
              notify_next.dereg = 1'b1;
              next.state    = LINK_RETIRING;
              next.dba_done = 1'b0;
              next.dsq_done = 1'b0;
            end else if (s2.event_q.kind == EV_REPORT) begin
              send_report = 1'b1;
            end else if (entry.state == LINK_PENDING) begin
              // Complete a pending registration or deregister it
              if (ack_flags == 8'd1 && ack_port == 16'(s2_llid)) begin
                next.state      = LINK_REGISTERED;
                flag_registered = 1'b1;
              end else begin
                push_notify = 1'b1;
                notify_next.dereg = 1'b1;
                next.state    = LINK_RETIRING;
                next.dba_done = 1'b0;
                next.dsq_done = 1'b0;
              end
            end
          end
        end

        EV_SCAN: begin
          if (is_enabled(entry.state) && cfgv.timeout_en && timed_out) begin
            count             = 1'b1;
            count_id          = CNT_MPCP_TIMEOUT;
            push_notify       = 1'b1;
            notify_next.dereg = 1'b1;
            next.state        = LINK_RETIRING;
            next.dba_done     = 1'b0;
            next.dsq_done     = 1'b0;
            write_entry       = 1'b1;
          end else if (entry.state == LINK_QUARANTINE && quarantine_over) begin
            next.state  = LINK_FREE;
            write_entry = 1'b1;
            push_ring   = 1'b1;
          end
        end

        EV_DEREG: begin
          if (is_enabled(entry.state)) begin
            push_notify = 1'b1;
            notify_next.dereg = 1'b1;
            next.state    = LINK_RETIRING;
            next.dba_done = 1'b0;
            next.dsq_done = 1'b0;
            write_entry   = 1'b1;
          end
        end

        EV_DBA_RETIRED, EV_DSQ_FLUSHED: begin
          if (entry.state == LINK_RETIRING) begin
            if (s2.event_q.kind == EV_DBA_RETIRED) next.dba_done = 1'b1;
            else next.dsq_done = 1'b1;
            if (next.dba_done && next.dsq_done) begin
              next.state    = LINK_QUARANTINE;
              next.last     = now.tq;
              next.dba_done = 1'b0;
              next.dsq_done = 1'b0;
            end
            write_entry = 1'b1;
          end
        end

        EV_TABLE: begin
          table_done = 1'b1;
          if (tbl_req.write) begin
            next        = link_entry_t'(tbl_req.wdata[LINK_W-1:0]);
            write_entry = 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  // S3: write and hand on

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w3             <= '0;
      notify_valid   <= 1'b0;
      report         <= '0;
      cnt_evt        <= '0;
      irq_registered <= 1'b0;
      reg_evt        <= '0;
      irq_drift      <= 1'b0;
      irq_reg_drop   <= 1'b0;
      ring_push      <= 1'b0;
      ring_push_llid <= '0;
    end else begin
      w3.valid       <= write_entry;
      w3.llid        <= s2_llid;
      w3.data        <= next;
      notify_valid   <= push_notify;
      report.valid   <= send_report;
      report.llid    <= gep_llid_t'(s2_llid);
      report.gen     <= entry.gen;
      report.sets    <= s2.event_q.sets;
      report.total   <= s2.event_q.payload[4*LEN_W-1:0];
      cnt_evt.valid  <= count;
      cnt_evt.id     <= count_id;
      cnt_evt.llid   <= count_global ? LLID_BCAST : gep_llid_t'(s2_llid);
      cnt_evt.amount <= '0;
      irq_registered <= flag_registered;
      reg_evt.valid  <= flag_registered;
      reg_evt.id     <= CNT_MPCP_REG;
      reg_evt.llid   <= gep_llid_t'(s2_llid);
      reg_evt.amount <= '0;
      irq_drift      <= flag_drift;
      irq_reg_drop   <= flag_reg_drop || rate_drop;
      ring_push      <= push_ring;
      ring_push_llid <= s2_llid;
    end
  end

  // Load the message on every event, not on push_notify. The receiver
  // takes it only with notify_valid, and the enable would otherwise hang
  // the whole register off the end of the S2 decision.
  always_ff @(posedge clk) begin
    if (s2.valid) notify <= notify_next;
  end

  always_comb begin
    link_we    = init_busy || w3.valid;
    link_waddr = init_busy ? init_idx : w3.llid;
    link_wdata = init_busy ? '0 : w3.data;
  end

  // Count pending registrations

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_pending <= '0;
    end else begin
      reg_pending <= reg_pending + 4'(free_pop) - 4'(reg_done);
    end
  end

  // Answer table accesses

  logic        table_ack_link;
  link_entry_t table_rdata;
  logic        table_ack_ring;
  logic        table_ack_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_issued   <= 1'b0;
      table_ack_link <= 1'b0;
      table_ack_ring <= 1'b0;
      table_ack_err  <= 1'b0;
    end else begin
      table_ack_link <= table_done;
      table_ack_ring <= ring_sw_ack;
      table_ack_err  <= tbl_req.valid && init_done && !table_issued && !table_link && !table_ring;
      if (table_pop || ring_sw_read || (tbl_req.valid && init_done && !table_link && !table_ring))
        table_issued <= 1'b1;
      else if (!tbl_req.valid) table_issued <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (table_done) table_rdata <= entry;
  end

  always_comb begin
    tbl_rsp     = '0;
    tbl_rsp.ack = table_ack_link || table_ack_ring || table_ack_err;
    tbl_rsp.err = table_ack_err;
    if (table_ack_link) tbl_rsp.rdata = CFG_DATA_W'(table_rdata);
    if (table_ack_ring) tbl_rsp.rdata = CFG_DATA_W'(ring_sw_rdata);
  end

  // RS filter answer, LOOKUP_LATENCY cycles after the request

  logic lookup_link_enabled;

  assign lookup_link_enabled = (lookup_kind2 == LookupTable) && is_enabled(entry.state);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_enabled3 <= 1'b0;
      lookup_rsp      <= '0;
    end else begin
      lookup_enabled3 <= (lookup_kind2 == LookupBcast) || lookup_link_enabled;
      lookup_rsp.valid <= lookup3;
      lookup_rsp.enabled <= lookup3 && lookup_enabled3;
    end
  end

  // Fields the link pipeline does not use
  logic unused_inputs;
  assign unused_inputs = ^{cfgv.sa, cfgv.sync_time, cfgv.sync_time_1g, cfgv.disc_info,
                           cfgv.req_len, now.phase};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    lookup_req.valid |-> ##(LOOKUP_LATENCY) lookup_rsp.valid);
  a_free_llid_is_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    s2.valid && s2.event_q.kind == EV_REG_REQ && !s2.drop |-> entry.state == LINK_FREE);
  a_notify_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) notify_valid |-> notify_free != '0);
  a_reg_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) reg_pending <= 4'(REG_FIFO));
  a_no_stage_collision :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(lookup2 && s2.valid));
  a_forward_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot(forward_sel));

  // Compare the registered choice with the newest matching write
  index_t      check_lookup_llid;
  index_t      check_llid;
  link_entry_t check_entry;

  always_ff @(posedge clk) begin
    check_lookup_llid <= lookup_llid1;
  end

  assign check_llid = lookup2 ? check_lookup_llid : s2_llid;

  function automatic link_entry_t forward(index_t llid, link_entry_t data, write_t now_write,
                                          write_t older1, write_t older2);
    link_entry_t result;
    result = data;
    if (older2.valid && older2.llid == llid) result = older2.data;
    if (older1.valid && older1.llid == llid) result = older1.data;
    if (now_write.valid && now_write.llid == llid) result = now_write.data;
    return result;
  endfunction

  assign check_entry = forward(check_llid, read_q, w3, history1, history2);

  a_forward_newest :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    s2.valid || lookup2 |-> entry == check_entry);
`endif

endmodule
