// ONU MPCP link

module gep_mpcp_onu
  import gep_pkg::*;
  import gep_mpcp_pkg::*;
#(
    parameter gep_cfg_t CFG       = GEP_CFG_ONU,
    parameter type      tx_beat_t = gep_tx_beat_t
) (
    input logic             clk,
    input logic             rst_n,
    input logic             enable,
    input mpcp_cfg_t        cfgv,
    input logic             tq_tick,
    input logic             seed_load,
    input logic      [15:0] seed,
    input logic             sw_dereg,

    input rx_msg_t         msg,
    input logic            msg_ok,
    input gep_grant_exec_t grant_exec,
    input gep_onu_report_t onu_report,
    input logic            onu_dereg,

    output tx_beat_t tx_beat,
    output logic     tx_valid,
    input  logic     tx_ready,

    output gep_llid_t            onu_llid,
    output logic                 onu_registered,
    output gep_onu_grant_t       onu_grant,
    output gep_ts_evt_t          ts_evt,
    output gep_cnt_evt_t         cnt_evt,
    output gep_cnt_evt_t         frame_evt,
    output gep_cnt_evt_t         timeout_evt,
    output logic                 irq_registered,
    output logic                 irq_deregistered,
    output logic           [1:0] state_out
);

  typedef enum logic [1:0] {
    ONU_UNREG       = 2'd0,
    ONU_WAIT        = 2'd1,
    ONU_ACK_PENDING = 2'd2,
    ONU_REGISTERED  = 2'd3
  } onu_state_e;

  typedef enum logic [1:0] {
    TX_REQ    = 2'd0,
    TX_ACK    = 2'd1,
    TX_REPORT = 2'd2
  } tx_kind_e;

  localparam int unsigned MAX_GRANTS = 4;

  onu_state_e        state;
  gep_llid_t         llid;
  gep_len_t          echo_sync;
  gep_time_t         silence;
  logic       [15:0] lfsr;
  logic              req_sent;
  logic              ack_sent;
  logic              sending;
  tx_kind_e          kind;
  logic       [ 4:0] beat_idx;

  assign onu_llid       = llid;
  assign onu_registered = (state == ONU_ACK_PENDING) || (state == ONU_REGISTERED);
  assign state_out      = state;

  // Decode the received MPCPDU
  logic [ 7:0] gate_flags;
  logic        own_llid;
  logic        discovery_gate;
  logic        unicast_gate;
  logic        to_me;
  logic [ 7:0] register_flags;
  logic [15:0] register_port;
  logic        register_ack;
  logic        register_nack;
  logic        register_dereg;

  assign gate_flags = msg.body[0];
  assign own_llid = onu_registered && (msg.llid == llid);

  // Answer only a discovery GATE that opens a 10 Gb/s window
  assign discovery_gate = msg_ok && (msg.opcode == MPCP_OP_GATE) && gate_flags[3]
                       && (msg.llid == LLID_BCAST) && msg.body[10][DISC_WINDOW_10G]
                       && ((state == ONU_UNREG) || (state == ONU_WAIT));
  assign unicast_gate = msg_ok && (msg.opcode == MPCP_OP_GATE) && !gate_flags[3] && own_llid;
  assign to_me = msg_ok && (msg.opcode == MPCP_OP_REGISTER) && (msg.da == cfgv.sa);
  assign register_flags = msg.body[2];
  assign register_port = be16(msg.body[0], msg.body[1]);
  assign register_ack = to_me && (state == ONU_WAIT) && (register_flags == REG_FLAG_ACK);
  assign register_nack = to_me && (state == ONU_WAIT) && (register_flags == REG_FLAG_NACK);
  assign register_dereg = to_me && onu_registered && (register_port == 16'(llid))
                       && ((register_flags == REG_FLAG_DEREGISTER)
                           || (register_flags == REG_FLAG_REREGISTER));

  logic timed_out;
  logic deregister;

  assign timed_out = onu_registered && cfgv.timeout_en && (silence >= cfgv.timeout);
  assign deregister = enable && onu_registered
                   && (register_dereg || onu_dereg || sw_dereg || timed_out);

  // Link state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ONU_UNREG;
      llid      <= LLID_BCAST;
      echo_sync <= '0;
      silence   <= '0;
    end else begin
      if (msg.valid && own_llid) silence <= '0;
      else if (tq_tick && onu_registered && silence != '1) silence <= silence + 1'b1;

      if (deregister) begin
        state <= ONU_UNREG;
        llid  <= LLID_BCAST;
      end else if (register_ack) begin
        state     <= ONU_ACK_PENDING;
        llid      <= register_port[LLID_W-1:0];
        echo_sync <= be16(msg.body[3], msg.body[4]);
        silence   <= '0;
      end else if (register_nack) begin
        state <= ONU_UNREG;
      end else if (req_sent) begin
        state <= ONU_WAIT;
      end else if (ack_sent) begin
        state <= ONU_REGISTERED;
      end
    end
  end

  // Backoff LFSR, x^16 + x^14 + x^13 + x^11 + 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lfsr <= 16'hace1;
    else if (seed_load) lfsr <= (seed == '0) ? 16'h0001 : seed;
    else lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  end

  // Grants from GATEs, one per cycle
  logic [MAX_GRANTS-1:0][TIME_W+LEN_W-1:0] grants;
  logic [MAX_GRANTS-1:0]                   grant_force;
  logic [           2:0]                   grants_left;
  logic [           1:0]                   grant_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_left <= '0;
      grant_idx   <= '0;
      onu_grant   <= '0;
    end else begin
      onu_grant <= '0;
      if (discovery_gate && enable) begin
        onu_grant.valid        <= 1'b1;
        onu_grant.start        <= {msg.body[1], msg.body[2], msg.body[3], msg.body[4]};
        onu_grant.length       <= be16(msg.body[5], msg.body[6]);
        onu_grant.kind         <= WIN_DISCOVERY;
        onu_grant.force_report <= 1'b0;
      end else if (grants_left != '0) begin
        onu_grant.valid        <= 1'b1;
        onu_grant.start        <= grants[grant_idx][TIME_W+LEN_W-1:LEN_W];
        onu_grant.length       <= grants[grant_idx][LEN_W-1:0];
        onu_grant.kind         <= WIN_NORMAL;
        onu_grant.force_report <= grant_force[grant_idx];
        grants_left            <= grants_left - 1'b1;
        grant_idx              <= grant_idx + 1'b1;
      end
      if (unicast_gate && enable) begin
        grants_left <= gate_flags[2:0];
        grant_idx   <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unicast_gate) begin
      for (int index = 0; index < MAX_GRANTS; index++) begin
        grants[index] <= {
          msg.body[1+6*index],
          msg.body[2+6*index],
          msg.body[3+6*index],
          msg.body[4+6*index],
          msg.body[5+6*index],
          msg.body[6+6*index]
        };
      end
      grant_force <= gate_flags[7:4];
    end
  end

  // Timestamps for gep_ogate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_evt <= '0;
    end else begin
      ts_evt.valid         <= msg.valid && enable;
      ts_evt.timestamp     <= msg.timestamp;
      ts_evt.arrival       <= msg.arrival;
      ts_evt.arrival_phase <= msg.phase;
    end
  end

  // Random start inside a discovery window
  logic            discovery_exec;
  logic            normal_exec;
  logic            draw;
  logic     [16:0] span;
  logic     [15:0] draw_value;
  logic            product_valid;
  logic     [32:0] product;
  logic            req_waiting;
  gep_len_t        req_countdown;
  logic            pend_req;
  logic            pend_ack;
  logic            pend_report;

  assign discovery_exec = enable && grant_exec.valid && (grant_exec.kind == WIN_DISCOVERY)
                       && ((state == ONU_UNREG) || (state == ONU_WAIT));
  assign normal_exec    = enable && grant_exec.valid && (grant_exec.kind == WIN_NORMAL)
                       && onu_registered && !deregister;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draw          <= 1'b0;
      span          <= '0;
      draw_value    <= '0;
      product_valid <= 1'b0;
      product       <= '0;
      req_waiting   <= 1'b0;
      req_countdown <= '0;
    end else begin
      draw          <= discovery_exec && (grant_exec.length >= cfgv.req_len);
      span          <= {1'b0, grant_exec.length} - {1'b0, cfgv.req_len} + 17'd1;
      draw_value    <= lfsr;
      product_valid <= draw;
      product       <= draw_value * span;
      if (product_valid) begin
        req_waiting   <= 1'b1;
        req_countdown <= product[31:16];
      end else if (req_waiting && req_countdown == '0) begin
        req_waiting <= 1'b0;
      end else if (req_waiting && tq_tick) begin
        req_countdown <= req_countdown - 1'b1;
      end
    end
  end

  // Lay out the REPORT
  // Every set lists all eight queues, so the REPORT is always 89 bytes and a zero tells the
  // OLT that the queue is empty rather than unreported.
  localparam logic [7:0] REPORT_BITMAP = 8'((1 << ONU_QUEUES) - 1);
  localparam logic [6:0] SET_BYTES = 7'(1 + 2 * ONU_QUEUES);
  localparam logic [6:0] SET_START0 = 7'd21;
  localparam logic [6:0] SET_START1 = SET_START0 + SET_BYTES;
  localparam logic [6:0] SET_START2 = SET_START1 + SET_BYTES;
  localparam logic [6:0] SET_START3 = SET_START2 + SET_BYTES;
  localparam logic [6:0] REPORT_LEN = SET_START3 + SET_BYTES;

  // Snapshot the REPORT values
  // A REPORT that gep_orpt has not taken yet is refreshed by every later grant, so a grant with
  // no room for it leaves no stale REPORT behind. Beat 0 carries no value, so this is safe while
  // it is presented. A grant released while a REPORT is under way samples after its last beat.
  logic [ONU_SETS-1:0][ONU_QUEUES-1:0][LEN_W-1:0] qlen;
  logic                                           snapshot;
  logic                                           snapshot_due;
  logic                                           report_presented;
  logic                                           report_frozen;

  assign report_presented = sending && (kind == TX_REPORT);
  assign report_frozen = report_presented && (beat_idx > 5'd1);
  assign snapshot = (normal_exec || (snapshot_due && onu_registered && !deregister && enable))
                 && !report_frozen;

  always_ff @(posedge clk) begin
    if (snapshot) qlen <= onu_report.qlen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snapshot_due <= 1'b0;
    else if (snapshot || deregister) snapshot_due <= 1'b0;
    else if (normal_exec) snapshot_due <= 1'b1;
  end

  // Pending frames
  logic     start_frame;
  tx_kind_e start_kind;

  always_comb begin
    start_frame = 1'b0;
    start_kind  = TX_REQ;
    if (!sending && enable) begin
      if (pend_ack) begin
        start_frame = 1'b1;
        start_kind  = TX_ACK;
      end else if (pend_report && !snapshot) begin
        start_frame = 1'b1;
        start_kind  = TX_REPORT;
      end else if (pend_req) begin
        start_frame = 1'b1;
        start_kind  = TX_REQ;
      end
    end
  end

  assign req_sent = start_frame && (start_kind == TX_REQ);
  assign ack_sent = start_frame && (start_kind == TX_ACK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_req    <= 1'b0;
      pend_ack    <= 1'b0;
      pend_report <= 1'b0;
    end else begin
      if (req_waiting && req_countdown == '0 && !onu_registered) pend_req <= 1'b1;
      else if (req_sent || onu_registered) pend_req <= 1'b0;

      if (normal_exec && state == ONU_ACK_PENDING) pend_ack <= 1'b1;
      else if (ack_sent || deregister) pend_ack <= 1'b0;

      if (snapshot && !report_presented) pend_report <= 1'b1;
      else if ((start_frame && start_kind == TX_REPORT) || deregister) pend_report <= 1'b0;
    end
  end

  // Lay out one byte of the current frame
  function automatic logic [7:0] frame_byte(logic [6:0] position, tx_kind_e frame_kind);
    logic [7:0] value;
    logic [6:0] offset;
    logic [1:0] set;
    logic [2:0] queue;
    logic [LEN_W-1:0] queue_len;
    value = 8'h00;
    if (position < 7'd6) begin
      value = mac_byte(MAC_CONTROL_DA, position[2:0]);
    end else if (position < 7'd12) begin
      value = mac_byte(cfgv.sa, 3'(position - 7'd6));
    end else begin
      case (position)
        7'd12:   value = ETYPE_MPCP[15:8];
        7'd13:   value = ETYPE_MPCP[7:0];
        7'd15: begin
          case (frame_kind)
            TX_REQ:  value = MPCP_OP_REGISTER_REQ[7:0];
            TX_ACK:  value = MPCP_OP_REGISTER_ACK[7:0];
            default: value = MPCP_OP_REPORT[7:0];
          endcase
        end
        default: ;
      endcase
      if (position >= 7'd20) begin
        case (frame_kind)
          TX_REQ: begin
            case (position)
              7'd20:   value = 8'd1;
              7'd21:   value = 8'(CFG.onu_grants);
              7'd22:   value = cfgv.disc_info[15:8];
              7'd23:   value = cfgv.disc_info[7:0];
              7'd24:   value = cfgv.laser_on;
              7'd25:   value = cfgv.laser_off;
              default: ;
            endcase
          end
          TX_ACK: begin
            case (position)
              7'd20:   value = 8'd1;
              7'd21:   value = 8'(16'(llid) >> 8);
              7'd22:   value = llid[7:0];
              7'd23:   value = echo_sync[15:8];
              7'd24:   value = echo_sync[7:0];
              default: ;
            endcase
          end
          default: begin
            if (position == 7'd20) begin
              value = 8'(ONU_SETS);
            end else begin
              if (position >= SET_START3) begin
                set    = 2'd3;
                offset = position - SET_START3;
              end else if (position >= SET_START2) begin
                set    = 2'd2;
                offset = position - SET_START2;
              end else if (position >= SET_START1) begin
                set    = 2'd1;
                offset = position - SET_START1;
              end else begin
                set    = 2'd0;
                offset = position - SET_START0;
              end
              queue     = 3'((offset - 7'd1) >> 1);
              queue_len = qlen[set][queue];
              if (offset == '0) value = REPORT_BITMAP;
              else if (offset[0]) value = queue_len[15:8];
              else value = queue_len[7:0];
            end
          end
        endcase
      end
    end
    return value;
  endfunction

  // Send beats back to back
  logic [6:0] frame_len;
  logic [4:0] last_beat;
  logic [3:0] last_keep;
  logic       load;
  logic       last;

  always_comb begin
    case (kind)
      TX_REQ:  frame_len = 7'd26;
      TX_ACK:  frame_len = 7'd25;
      default: frame_len = REPORT_LEN;
    endcase
    last_beat = 5'((frame_len - 7'd1) >> 2);
    case (frame_len[1:0])
      2'd1: last_keep = 4'b0001;
      2'd2: last_keep = 4'b0011;
      2'd3: last_keep = 4'b0111;
      default: last_keep = 4'b1111;
    endcase
  end

  assign load = sending && (!tx_valid || tx_ready);
  assign last = (beat_idx == last_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending  <= 1'b0;
      kind     <= TX_REQ;
      beat_idx <= '0;
      tx_valid <= 1'b0;
    end else begin
      if (start_frame) begin
        sending  <= 1'b1;
        kind     <= start_kind;
        beat_idx <= '0;
      end else if (load) begin
        beat_idx <= beat_idx + 1'b1;
        if (last) sending <= 1'b0;
      end
      if (load) tx_valid <= 1'b1;
      else if (tx_ready) tx_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int lane = 0; lane < 4; lane++) begin
        tx_beat.beat.data[8*lane+:8] <= frame_byte({beat_idx, 2'(lane)}, kind);
      end
      tx_beat.beat.keep    <= last ? last_keep : 4'b1111;
      tx_beat.beat.sof     <= (beat_idx == '0);
      tx_beat.beat.eof     <= last;
      tx_beat.beat.err     <= 1'b0;
      tx_beat.llid         <= (kind == TX_REQ) ? LLID_BCAST : llid;
      tx_beat.mpcpdu       <= 1'b1;
      tx_beat.has_deadline <= 1'b0;
      tx_beat.deadline     <= '0;
      tx_beat.slot         <= '0;
      tx_beat.data         <= 1'b0;
    end
  end

  // Count and signal
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt          <= '0;
      frame_evt        <= '0;
      timeout_evt      <= '0;
      irq_registered   <= 1'b0;
      irq_deregistered <= 1'b0;
    end else begin
      cnt_evt.valid      <= register_ack || deregister;
      cnt_evt.id         <= deregister ? CNT_MPCP_DEREG : CNT_MPCP_REG;
      cnt_evt.llid       <= LLID_BCAST;
      cnt_evt.amount     <= '0;
      frame_evt.valid    <= tx_valid && tx_ready && tx_beat.beat.sof;
      frame_evt.id       <= CNT_MPCP_TX;
      frame_evt.llid     <= LLID_BCAST;
      frame_evt.amount   <= '0;
      timeout_evt.valid  <= deregister && timed_out;
      timeout_evt.id     <= CNT_MPCP_TIMEOUT;
      timeout_evt.llid   <= LLID_BCAST;
      timeout_evt.amount <= '0;
      irq_registered     <= register_ack && !deregister;
      irq_deregistered   <= deregister;
    end
  end

  // Fields the ONU does not use
  logic unused_inputs;
  assign unused_inputs = ^{cfgv.drift_dereg_en, cfgv.drift_guard, cfgv.quarantine,
                           cfgv.sync_time, cfgv.sync_time_1g, cfgv.scan_interval, msg.rate,
                           msg.sa, msg.rtt, msg.rtt_ok, msg.sets, msg.total, msg.body[27:25],
                           grant_exec.force_report, product[32], product[15:0], onu_report.busy};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) tx_valid && !tx_ready |=> tx_valid
    && $stable(
      tx_beat
  ));
  a_registered_llid :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) onu_registered |-> llid != LLID_BCAST);
  a_no_report_unregistered :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) snapshot |-> onu_registered);
  a_one_report_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(pend_report && report_presented));
  a_report_values_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) report_frozen |=> $stable(
      qlen
  ));
`endif

endmodule
