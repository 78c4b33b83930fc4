// Link pipeline event sources

module gep_mpcp_src
  import gep_pkg::*;
  import gep_mpcp_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT
) (
    input logic      clk,
    input logic      rst_n,
    input logic      enable,
    input mpcp_cfg_t cfgv,

    input rx_msg_t                         msg,
    input logic                            msg_ok,
    input gep_llid_msg_t                   usmon_dereg,
    input gep_llid_msg_t                   sw_dereg,
    input gep_llid_msg_t                   dba_retired,
    input gep_llid_msg_t                   dsq_flushed,
    input logic                            table_pending,
    input logic          [CFG.llid_aw-1:0] table_index,

    // Room for a DEREG write and a usmon_dereg
    output logic sw_dereg_room,
    output logic usmon_dereg_ready,

    // Issue one event a cycle
    input  logic         issue_allowed,
    input  logic         notify_room,
    output logic         issue,
    output link_event_t  event_out,
    output logic         from_table,
    output gep_cnt_evt_t drop_evt,
    output logic         rate_drop
);

  localparam int unsigned LLIDS = CFG.llids;
  localparam int unsigned AW = CFG.llid_aw;
  localparam int unsigned RX_DEPTH = 4;
  localparam int unsigned MSG_DEPTH = 4;
  localparam int unsigned SOURCES = 7;
  localparam int unsigned SLOTS = 8;

  typedef enum int unsigned {
    SRC_RX    = 0,
    SRC_SCAN  = 1,
    SRC_USMON = 2,
    SRC_DBA   = 3,
    SRC_DSQ   = 4,
    SRC_SW    = 5,
    SRC_TABLE = 6
  } source_e;

  typedef logic [AW-1:0] index_t;

  function automatic logic in_range(gep_llid_t llid);
    return llid < LLID_W'(LLIDS);
  endfunction

  logic        [             SLOTS-1:0] request;
  logic        [             SLOTS-1:0] grant;

  // Turn received MPCPDUs into events

  link_event_t                          rx_event;
  logic                                 rx_take;
  logic                                 rx_push;
  logic                                 rx_far;
  logic                                 rx_full;
  logic                                 rx_empty;
  link_event_t                          rx_head;
  logic        [$clog2(RX_DEPTH+1)-1:0] unused_rx_count;

  always_comb begin
    rx_event      = '0;
    rx_event.llid = msg.llid;
    rx_event.rtt  = msg.rtt;
    rx_event.sets = msg.sets;
    rx_event.rate = msg.rate;
    rx_take       = 1'b0;
    case (msg.opcode)
      MPCP_OP_REPORT: begin
        rx_event.kind    = EV_REPORT;
        rx_event.payload = PAYLOAD_W'(msg.total);
        rx_take          = in_range(msg.llid);
      end
      MPCP_OP_REGISTER_REQ: begin
        rx_event.kind    = EV_REG_REQ;
        rx_event.payload = {msg.sa, msg.body[1], msg.body[4], msg.body[5]};
        rx_take          = (msg.llid == LLID_BCAST) && (msg.body[0] == 8'd1);
      end
      MPCP_OP_REGISTER_ACK: begin
        rx_event.kind    = EV_REG_ACK;
        rx_event.payload = PAYLOAD_W'({msg.body[1], msg.body[2], msg.body[0]});
        rx_take          = in_range(msg.llid);
      end
      default: rx_event.kind = EV_REPORT;
    endcase
    rx_take = rx_take && msg_ok && enable;
  end

  // Check a REGISTER_REQ against the rate of its path
  logic [15:0] req_disc_info;
  logic        rate_ok;
  logic        rx_rate_drop;

  assign req_disc_info = be16(msg.body[2], msg.body[3]);

  always_comb begin
    if (msg.rate == RATE_1G) begin
      rate_ok = req_disc_info[DISC_CAP_1G] && req_disc_info[DISC_WINDOW_1G]
             && !req_disc_info[DISC_WINDOW_10G];
    end else begin
      rate_ok = req_disc_info[DISC_CAP_10G] && req_disc_info[DISC_WINDOW_10G]
             && !req_disc_info[DISC_WINDOW_1G];
    end
  end

  assign rx_rate_drop = rx_take && (rx_event.kind == EV_REG_REQ) && !rate_ok;

  // Drop an MPCPDU whose RTT no fiber can give, such as one timestamped
  // before the last time load, so it never places a window far ahead. A rate
  // drop is counted first and only once.
  assign rx_far = rx_take && !rx_rate_drop && !msg.rtt_ok;
  assign rx_push = rx_take && !rx_rate_drop && msg.rtt_ok;

  gep_fifo #(
      .WIDTH($bits(link_event_t)),
      .DEPTH(RX_DEPTH)
  ) u_rx_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (rx_push && !rx_full),
      .wdata(rx_event),
      .pop  (issue && grant[SRC_RX]),
      .rdata(rx_head),
      .empty(rx_empty),
      .full (rx_full),
      .count(unused_rx_count)
  );

  // Count rate drops, MPCPDUs out of range and those lost to a full FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_evt  <= '0;
      rate_drop <= 1'b0;
    end else begin
      drop_evt.valid  <= rx_rate_drop || rx_far || (rx_push && rx_full);
      drop_evt.id     <= rx_rate_drop ? CNT_MPCP_RATE_DROP : CNT_MPCP_STALE;
      drop_evt.llid   <= rx_rate_drop ? LLID_BCAST : rx_event.llid;
      drop_evt.amount <= '0;
      rate_drop       <= rx_rate_drop;
    end
  end

  // Queue LLID messages

  gep_llid_msg_t [3:0] llid_in;
  logic          [3:0] llid_empty;
  logic          [3:0] llid_pop;
  index_t        [3:0] llid_head;

  assign llid_in[0] = usmon_dereg;
  assign llid_in[1] = dba_retired;
  assign llid_in[2] = dsq_flushed;
  assign llid_in[3] = sw_dereg;
  assign llid_pop = {
    issue && grant[SRC_SW],
    issue && grant[SRC_DSQ],
    issue && grant[SRC_DBA],
    issue && grant[SRC_USMON]
  };

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );
`endif

  logic [3:0][$clog2(MSG_DEPTH+1)-1:0] llid_count;

  for (genvar source = 0; source < 4; source++) begin : g_llid_fifo
    logic accept;
    logic full;

    assign accept = llid_in[source].valid && enable && in_range(llid_in[source].llid);

    gep_fifo #(
        .WIDTH(AW),
        .DEPTH(MSG_DEPTH)
    ) u_fifo (
        .clk  (clk),
        .rst_n(rst_n),
        .push (accept && !full),
        .wdata(index_t'(llid_in[source].llid)),
        .pop  (llid_pop[source]),
        .rdata(llid_head[source]),
        .empty(llid_empty[source]),
        .full (full),
        .count(llid_count[source])
    );

`ifndef SYNTHESIS
    a_no_lost_message :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) accept |-> !full);
`endif
  end

  // Leave room for the message already on its way
  assign usmon_dereg_ready = (32'(llid_count[0]) + 32'(usmon_dereg.valid)) < MSG_DEPTH;
  assign sw_dereg_room     = (32'(llid_count[3]) + 32'(sw_dereg.valid)) < MSG_DEPTH;

  // Retirement FIFOs need no room test
  logic unused_counts;
  assign unused_counts = ^{llid_count[1], llid_count[2]};

  // Visit one LLID every SCAN_INTERVAL clocks

  logic     scan_valid;
  index_t   scan_llid;
  gep_len_t scan_timer;
  logic     scan_pop;

  assign scan_pop = issue && grant[SRC_SCAN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      scan_llid  <= '0;
      scan_timer <= '0;
    end else if (enable) begin
      if (scan_pop) scan_valid <= 1'b0;
      if (scan_timer != '0) begin
        scan_timer <= scan_timer - 1'b1;
      end else if (!scan_valid || scan_pop) begin
        scan_valid <= 1'b1;
        scan_timer <= (cfgv.scan_interval < 16'd4) ? 16'd3 : cfgv.scan_interval - 1'b1;
      end
      if (scan_pop) scan_llid <= (scan_llid == index_t'(LLIDS - 1)) ? '0 : scan_llid + 1'b1;
    end
  end

  // Arbitrate, retirements first, the rest round robin

  logic [2:0] rr_ptr;
  logic       retiring;

  // Take retirement messages ahead of the others and without room in the
  // message queue, because they never push a message. gep_dba and gep_crypt
  // send one at most every three cycles each, so their FIFOs stay short.
  assign retiring = !llid_empty[1] || !llid_empty[2];

  always_comb begin
    request          = '0;
    request[SRC_DBA] = !llid_empty[1];
    request[SRC_DSQ] = !llid_empty[2];
    if (!retiring && notify_room) begin
      request[SRC_RX]    = !rx_empty;
      request[SRC_SCAN]  = scan_valid;
      request[SRC_USMON] = !llid_empty[0];
      request[SRC_SW]    = !llid_empty[3];
      request[SRC_TABLE] = table_pending;
    end
  end

  always_comb begin
    logic [3:0] source;
    grant = '0;
    for (int offset = SOURCES - 1; offset >= 0; offset--) begin
      source = {1'b0, rr_ptr} + 4'(offset);
      if (source >= 4'(SOURCES)) source = source - 4'(SOURCES);
      if (request[3'(source)]) begin
        grant = '0;
        grant[3'(source)] = 1'b1;
      end
    end
  end

  assign issue      = issue_allowed && (grant != '0);
  assign from_table = grant[SRC_TABLE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr <= '0;
    end else if (issue) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (grant[source]) rr_ptr <= (source == SOURCES - 1) ? '0 : 3'(source + 1);
      end
    end
  end

  // Hand out the granted event
  always_comb begin
    event_out = '0;
    unique case (1'b1)
      grant[SRC_RX]: event_out = rx_head;
      grant[SRC_SCAN]: begin
        event_out.kind = EV_SCAN;
        event_out.llid = gep_llid_t'(scan_llid);
      end
      grant[SRC_USMON]: begin
        event_out.kind = EV_DEREG;
        event_out.llid = gep_llid_t'(llid_head[0]);
      end
      grant[SRC_DBA]: begin
        event_out.kind = EV_DBA_RETIRED;
        event_out.llid = gep_llid_t'(llid_head[1]);
      end
      grant[SRC_DSQ]: begin
        event_out.kind = EV_DSQ_FLUSHED;
        event_out.llid = gep_llid_t'(llid_head[2]);
      end
      grant[SRC_SW]: begin
        event_out.kind = EV_DEREG;
        event_out.llid = gep_llid_t'(llid_head[3]);
      end
      grant[SRC_TABLE]: begin
        event_out.kind = EV_TABLE;
        event_out.llid = gep_llid_t'(table_index);
      end
      default: ;
    endcase
  end

  // Fields the sources do not use
  logic unused_inputs;
  assign unused_inputs = ^{cfgv, msg.valid, msg.da, msg.timestamp, msg.arrival, msg.phase,
                           msg.body[27:6]};

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(grant));
`endif

endmodule
