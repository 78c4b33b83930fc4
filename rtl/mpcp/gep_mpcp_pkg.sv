// MPCP engine internal types

package gep_mpcp_pkg;

  import gep_pkg::*;

  localparam int unsigned MAC_W = 48;
  localparam int unsigned BODY_BYTES = 28;  // bytes 20 to 47 of an MPCPDU

  // Register word addresses
  localparam logic [15:0] REG_CTRL = 16'h00;
  localparam logic [15:0] REG_TIME_NOW = 16'h01;
  localparam logic [15:0] REG_TIME_SET = 16'h02;
  localparam logic [15:0] REG_TIME_LOAD = 16'h03;
  localparam logic [15:0] REG_SA_HI = 16'h04;
  localparam logic [15:0] REG_SA_LO = 16'h05;
  localparam logic [15:0] REG_TIMEOUT = 16'h06;
  localparam logic [15:0] REG_DRIFT_GUARD = 16'h07;
  localparam logic [15:0] REG_QUARANTINE = 16'h08;
  localparam logic [15:0] REG_SYNC_TIME = 16'h09;
  localparam logic [15:0] REG_DISC_INFO = 16'h0a;
  localparam logic [15:0] REG_LASER = 16'h0b;
  localparam logic [15:0] REG_SCAN_INTERVAL = 16'h0c;
  localparam logic [15:0] REG_DEREG = 16'h0d;
  localparam logic [15:0] REG_STATUS = 16'h0e;
  localparam logic [15:0] REG_SEED = 16'h0f;
  localparam logic [15:0] REG_REQ_LEN = 16'h10;
  localparam logic [15:0] REG_SYNC_TIME_1G = 16'h11;

  localparam logic [3:0] TABLE_LINK = 4'd0;
  localparam logic [3:0] TABLE_FREE_RING = 4'd1;

  localparam logic [MAC_W-1:0] MAC_CONTROL_DA = 48'h0180_c200_0001;

  // Largest RTT in TQ that a received MPCPDU may measure (20 km)
  localparam gep_len_t RTT_LIMIT = 16'd12500;

  // Discovery information bits, discovery GATE and REGISTER_REQ alike
  localparam int unsigned DISC_CAP_1G = 0;
  localparam int unsigned DISC_CAP_10G = 1;
  localparam int unsigned DISC_WINDOW_1G = 4;
  localparam int unsigned DISC_WINDOW_10G = 5;

  // Discovery information of every ONU REGISTER_REQ, 10 Gb/s capability and attempt
  localparam gep_len_t ONU_DISC_INFO = 16'h0022;

  // REGISTER flags
  localparam logic [7:0] REG_FLAG_REREGISTER = 8'd1;
  localparam logic [7:0] REG_FLAG_DEREGISTER = 8'd2;
  localparam logic [7:0] REG_FLAG_ACK = 8'd3;
  localparam logic [7:0] REG_FLAG_NACK = 8'd4;

  // Programmed values shared by the sub-modules
  typedef struct packed {
    logic             drift_dereg_en;
    logic             timeout_en;
    logic [MAC_W-1:0] sa;
    gep_time_t        timeout;
    gep_len_t         drift_guard;
    gep_time_t        quarantine;
    gep_len_t         sync_time;
    gep_len_t         sync_time_1g;
    gep_len_t         disc_info;
    logic [7:0]       laser_on;
    logic [7:0]       laser_off;
    gep_len_t         scan_interval;
    gep_len_t         req_len;
  } mpcp_cfg_t;

  // Link table entry, bit layout of table 0
  typedef enum logic [2:0] {
    LINK_FREE       = 3'd0,
    LINK_PENDING    = 3'd1,
    LINK_REGISTERED = 3'd2,
    LINK_RETIRING   = 3'd3,
    LINK_QUARANTINE = 3'd4
  } link_state_e;

  typedef struct packed {
    gep_rate_e        rate;
    logic             dsq_done;
    logic             dba_done;
    link_state_e      state;
    gep_gen_t         gen;
    logic [MAC_W-1:0] mac;
    gep_len_t         rtt;
    gep_time_t        last;
  } link_entry_t;

  localparam int unsigned LINK_W = $bits(link_entry_t);

  // Received MPCPDU, valid for one cycle after its last beat
  typedef struct packed {
    logic                       valid;
    logic [15:0]                opcode;
    gep_llid_t                  llid;
    logic [MAC_W-1:0]           da;
    logic [MAC_W-1:0]           sa;
    gep_time_t                  timestamp;
    gep_time_t                  arrival;    // OLT: moved back by the receive delay
    gep_phase_t                 phase;
    gep_rate_e                  rate;       // receive path
    gep_len_t                   rtt;        // rounded to TQ, valid with rtt_ok
    logic                       rtt_ok;     // 0 to RTT_LIMIT
    logic [BODY_BYTES-1:0][7:0] body;       // body[0] is byte 20
    logic [2:0]                 sets;       // REPORT only
    logic [3:0][LEN_W-1:0]      total;
  } rx_msg_t;

  // Link pipeline events
  typedef enum logic [2:0] {
    EV_REG_REQ     = 3'd0,
    EV_REPORT      = 3'd1,
    EV_REG_ACK     = 3'd2,
    EV_SCAN        = 3'd3,
    EV_DEREG       = 3'd4,
    EV_DBA_RETIRED = 3'd5,
    EV_DSQ_FLUSHED = 3'd6,
    EV_TABLE       = 3'd7
  } ev_kind_e;

  // payload holds the queue-set totals of a REPORT, {mac, pending grants,
  // laser-on, laser-off} of a REGISTER_REQ and {port, flags} of a
  // REGISTER_ACK
  localparam int unsigned PAYLOAD_W = 72;

  typedef struct packed {
    ev_kind_e             kind;
    gep_llid_t            llid;
    gep_len_t             rtt;
    logic [2:0]           sets;
    gep_rate_e            rate;
    logic [PAYLOAD_W-1:0] payload;
  } link_event_t;

  // Registration and deregistration work after the link pipeline
  typedef struct packed {
    logic             dereg;
    gep_llid_t        llid;
    gep_gen_t         gen;
    logic [MAC_W-1:0] mac;
    gep_len_t         rtt;
    logic [7:0]       pending;
    logic [7:0]       laser_on;
    logic [7:0]       laser_off;
    gep_rate_e        rate;
  } notify_t;

  // Frames queued towards the scheduler
  typedef enum logic [1:0] {
    FRAME_GATE      = 2'd0,
    FRAME_DISCOVERY = 2'd1,
    FRAME_REGISTER  = 2'd2
  } frame_kind_e;

  typedef struct packed {
    frame_kind_e      kind;
    gep_llid_t        llid;       // GATE LLID, or the port of a REGISTER
    gep_time_t        start;
    gep_len_t         length;
    gep_time_t        deadline;
    logic [7:0]       slot;
    logic [MAC_W-1:0] da;
    logic [7:0]       flags;
    logic [7:0]       pending;
    logic [7:0]       laser_on;
    logic [7:0]       laser_off;
    gep_rate_e        rate;       // sync time and window bit
  } frame_desc_t;

  // Table access from the register block
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [3:0]            table_id;
    logic [15:0]           index;
    logic [CFG_DATA_W-1:0] wdata;
  } table_req_t;

  typedef struct packed {
    logic                  ack;
    logic                  err;
    logic [CFG_DATA_W-1:0] rdata;
  } table_rsp_t;

  // Byte helpers
  function automatic logic [15:0] be16(logic [7:0] high, logic [7:0] low);
    return {high, low};
  endfunction

  // Byte 0 of a MAC address leaves first
  function automatic logic [7:0] mac_byte(logic [MAC_W-1:0] mac, logic [2:0] index);
    case (index)
      3'd0: return mac[47:40];
      3'd1: return mac[39:32];
      3'd2: return mac[31:24];
      3'd3: return mac[23:16];
      3'd4: return mac[15:8];
      3'd5: return mac[7:0];
      default: return 8'h00;
    endcase
  endfunction

endpackage
