// groton-epon shared definitions

package gep_pkg;

  // Build configuration

  typedef enum logic {
    GEP_OLT = 1'b0,
    GEP_ONU = 1'b1
  } gep_variant_e;

  typedef struct packed {
    gep_variant_e variant;
    int unsigned  llids;        // 64 to 512 (ONU: 1)
    int unsigned  llid_aw;      // table index width
    int unsigned  dsq_cells;    // 256-byte cells
    int unsigned  dsq_cell_aw;
    int unsigned  usq_words;    // 64-bit words
    int unsigned  usq_aw;
    int unsigned  win_ring;     // upstream window ring entries
    int unsigned  win_aw;
    int unsigned  hostq_words;  // 32-bit words per host frame queue
    int unsigned  hostq_aw;
    int unsigned  orpt_words;   // 64-bit words of the ONU upstream queues
    int unsigned  orpt_aw;
    int unsigned  mpcp_fifo;    // MPCPDUs queued towards the scheduler
    int unsigned  onu_grants;   // pending grants an ONU holds
    int unsigned  reg_fifo;     // pending registrations
  } gep_cfg_t;

  /* verilator coverage_off */  // elaboration-time functions of parameters only
  function automatic int unsigned gep_clog2(int unsigned value);
    int unsigned width;
    width = 0;
    while ((1 << width) < value) width++;
    return (width == 0) ? 1 : width;
  endfunction

  function automatic gep_cfg_t gep_cfg_make(gep_variant_e variant, int unsigned llids);
    gep_cfg_t cfg;
    cfg.variant     = variant;
    cfg.llids       = llids;
    cfg.llid_aw     = gep_clog2(llids);
    cfg.dsq_cells   = 1024;
    cfg.dsq_cell_aw = gep_clog2(1024);
    cfg.usq_words   = 8192;
    cfg.usq_aw      = gep_clog2(8192);
    cfg.win_ring    = 256;
    cfg.win_aw      = gep_clog2(256);
    cfg.hostq_words = 1024;
    cfg.hostq_aw    = gep_clog2(1024);
    cfg.orpt_words  = 8192;
    cfg.orpt_aw     = gep_clog2(8192);
    cfg.mpcp_fifo   = 4;
    cfg.onu_grants  = 4;
    cfg.reg_fifo    = 4;
    return cfg;
  endfunction
  /* verilator coverage_on */

  localparam gep_cfg_t GEP_CFG_OLT = gep_cfg_make(GEP_OLT, 512);
  localparam gep_cfg_t GEP_CFG_ONU = gep_cfg_make(GEP_ONU, 64);

  // Common widths and constants

  localparam int unsigned LLID_W = 15;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned LEN_W = 16;
  localparam int unsigned CLOCKS_PER_TQ = 5;
  localparam int unsigned MAX_FRAME_BYTES = 2000;

  typedef logic [LLID_W-1:0] gep_llid_t;
  typedef logic [TIME_W-1:0] gep_time_t;
  typedef logic [PHASE_W-1:0] gep_phase_t;
  typedef logic [GEN_W-1:0] gep_gen_t;
  typedef logic [LEN_W-1:0] gep_len_t;

  // Upstream rate of a window, a link or a receive path
  typedef enum logic {
    RATE_10G = 1'b0,
    RATE_1G  = 1'b1
  } gep_rate_e;

  localparam int unsigned RATES = 2;

  localparam gep_llid_t LLID_BCAST = 15'h7fff;

  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hfb;
  localparam logic [7:0] XGMII_TERM = 8'hfd;
  localparam logic [7:0] XGMII_ERROR = 8'hfe;
  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD_BYTE = 8'hd5;
  localparam logic [7:0] SLD_BYTE = 8'hd5;

  localparam logic [15:0] ETYPE_MPCP = 16'h8808;
  localparam logic [15:0] ETYPE_SLOW = 16'h8809;

  typedef enum logic [15:0] {
    MPCP_OP_GATE         = 16'h0002,
    MPCP_OP_REPORT       = 16'h0003,
    MPCP_OP_REGISTER_REQ = 16'h0004,
    MPCP_OP_REGISTER     = 16'h0005,
    MPCP_OP_REGISTER_ACK = 16'h0006
  } gep_mpcp_op_e;

  // XGMII word, lane 0 in bits 7:0

  typedef struct packed {
    logic [3:0]  ctrl;
    logic [31:0] data;
  } gep_xgmii_t;

  localparam gep_xgmii_t XGMII_IDLE_WORD = '{ctrl: 4'hf, data: {4{XGMII_IDLE}}};

  // Frame streams between units

  // One beat of a frame. Bytes fill from lane 0 (data[7:0] first), keep is
  // all ones except on the last beat, where it is a contiguous run from lane 0.
  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        sof;
    logic        eof;
    logic        err;
  } gep_beat_t;

  // Transmit beat with the frame's header fields, which are valid on sof.
  typedef struct packed {
    gep_beat_t  beat;
    gep_llid_t  llid;
    logic       mpcpdu;        // timestamp inserted, DA aligned to phase 0
    logic       has_deadline;  // GATE with a deadline
    gep_time_t  deadline;
    logic [7:0] slot;          // window ring slot of the GATE
    logic       data;          // downstream data frame, announced to gep_crypt
  } gep_tx_beat_t;

  // Receive beat with the frame's arrival, valid on sof.
  typedef struct packed {
    gep_beat_t  beat;
    gep_llid_t  llid;
    gep_time_t  arrival;  // local time when the DA's first byte was at the pins
    gep_phase_t phase;
    gep_rate_e  rate;     // receive path of the frame
  } gep_rx_beat_t;

  // Preamble bytes 4 and 5: byte 5 in bits 15:8, byte 4 in bits 7:0. An
  // encrypted frame carries its key code in bits 15:14 and the low 14 bits of
  // its IV time in bits 13:0.
  typedef logic [15:0] gep_pre45_t;

  typedef enum logic [1:0] {
    CRYPT_CODE_RESERVED = 2'b00,
    CRYPT_CODE_CLEAR    = 2'b01,
    CRYPT_CODE_KEY0     = 2'b10,
    CRYPT_CODE_KEY1     = 2'b11
  } gep_crypt_code_e;

  localparam gep_pre45_t PRE45_CLEAR = {PREAMBLE_BYTE, PREAMBLE_BYTE};

  // Receive sideband from gep_rs to gep_mac, valid with the XGMII Start word.
  typedef struct packed {
    gep_llid_t llid;
    logic      mode;
    logic      burst_first;  // idle run before it exceeded the burst gap
    logic      rejected;     // failed the LLID filter, to be counted and dropped
    logic      realigned;    // SLD found in byte 2, so the DA reached the pins a clock early
    gep_pre45_t pre45;       // preamble bytes 4 and 5 as received
    gep_rate_e rate;         // receive path of the frame
  } gep_rs_rx_meta_t;

  // Transmit sideband with the XGMII Start word, gep_mac to gep_crypt to gep_rs
  typedef struct packed {
    gep_llid_t  llid;
    logic       data;   // data frame of a downstream queue
    gep_pre45_t pre45;  // preamble bytes 4 and 5 to send
  } gep_tx_meta_t;

  // Local time

  typedef struct packed {
    gep_time_t  tq;
    gep_phase_t phase;
  } gep_now_t;

  typedef struct packed {
    logic       valid;
    gep_time_t  tq;
    gep_phase_t phase;
  } gep_time_set_t;

  // Configuration bus

  typedef enum logic [3:0] {
    GEP_U_HOST   = 4'd0,
    GEP_U_RS     = 4'd1,
    GEP_U_MAC    = 4'd2,
    GEP_U_DSQ    = 4'd3,
    GEP_U_DSS    = 4'd4,
    GEP_U_MPCP   = 4'd5,
    GEP_U_DBA    = 4'd6,
    GEP_U_USCHED = 4'd7,
    GEP_U_USMON  = 4'd8,
    GEP_U_USQ    = 4'd9,
    GEP_U_OGATE  = 4'd10,
    GEP_U_ORPT   = 4'd11,
    GEP_U_CRYPT  = 4'd12
  } gep_unit_e;

  localparam int unsigned CFG_DATA_W = 128;
  localparam int unsigned CFG_UNITS = 13;

  // A request is held until the addressed unit answers with a one-cycle ack.
  // Registers answer within two cycles, tables within the bound the
  // specification gives for each unit.
  typedef struct packed {
    logic                  valid;
    gep_unit_e             unit;
    logic                  is_table;
    logic [3:0]            table_id;
    logic [15:0]           index;     // register word address or entry index
    logic                  write;
    logic [CFG_DATA_W-1:0] wdata;     // registers use bits 31:0
  } gep_cfg_req_t;

  typedef struct packed {
    logic                  ack;
    logic                  err;
    logic [CFG_DATA_W-1:0] rdata;
  } gep_cfg_rsp_t;

  // Counters and interrupts

  typedef enum logic [5:0] {
    CNT_RS_SLD_DISCARD    = 6'd0,
    CNT_RS_CRC8_DISCARD   = 6'd1,
    CNT_RS_LLID_DISCARD   = 6'd2,
    CNT_MAC_RX_FCS_ERR    = 6'd3,
    CNT_MAC_RX_RUNT       = 6'd4,
    CNT_MAC_RX_OVERSIZE   = 6'd5,
    CNT_MAC_TX_UNDERRUN   = 6'd6,
    CNT_MAC_TX_DATA       = 6'd7,
    CNT_MAC_RX_DATA       = 6'd8,
    CNT_DSQ_DROP          = 6'd9,
    CNT_DSQ_FLUSH         = 6'd10,
    CNT_DSQ_RESET_DISCARD = 6'd11,
    CNT_USQ_DROP          = 6'd12,
    CNT_USQ_DELIVERED     = 6'd13,
    CNT_MPCP_BAD_OPCODE   = 6'd14,
    CNT_MPCP_STALE        = 6'd15,
    CNT_MPCP_REG_DROP     = 6'd16,
    CNT_MPCP_DRIFT        = 6'd17,
    CNT_MPCP_TIMEOUT      = 6'd18,
    CNT_MPCP_RX           = 6'd19,
    CNT_MPCP_TX           = 6'd20,
    CNT_DSS_GATE_LATE     = 6'd21,
    CNT_USMON_EARLY       = 6'd22,
    CNT_USMON_LATE        = 6'd23,
    CNT_USMON_MISSING     = 6'd24,
    CNT_USMON_FOREIGN     = 6'd25,
    CNT_HOST_RXQ_DROP     = 6'd26,
    CNT_ORPT_DROP         = 6'd27,
    CNT_ONU_EGRESS_DROP   = 6'd28,
    CNT_MPCP_DEREG        = 6'd29,
    CNT_MPCP_REG          = 6'd30,
    CNT_OGATE_GRANT_DROP  = 6'd31,
    CNT_RS_RX_CUT         = 6'd32,
    CNT_RS_FALSE_CARRIER  = 6'd33,
    CNT_MPCP_RATE_DROP    = 6'd34
  } gep_cnt_e;

  // Ids below CNT_IDS are kept per LLID. The global row holds CNT_GLOBAL_IDS
  // counters, and an id of CNT_IDS or more always counts there.
  localparam int unsigned CNT_IDS = 32;
  localparam int unsigned CNT_GLOBAL_IDS = 64;

  // The encryption counters share ids with counters of units that the same
  // build does not contain, so the counter table keeps 32 ids per row.
  localparam gep_cnt_e CNT_CRYPT_BLANKED = CNT_ORPT_DROP;      // OLT only
  localparam gep_cnt_e CNT_CRYPT_DISCARD = CNT_DSS_GATE_LATE;  // ONU only

  // One counting event. The event lands in the row of its LLID when that
  // LLID is below the build's LLID count, and in the global row otherwise.
  typedef struct packed {
    logic      valid;
    gep_cnt_e  id;
    gep_llid_t llid;
    gep_len_t  amount;  // bytes, or zero where only events are counted
  } gep_cnt_evt_t;

  typedef enum int unsigned {
    IRQ_REGISTERED   = 0,
    IRQ_DEREGISTERED = 1,
    IRQ_DRIFT        = 2,
    IRQ_CNT_WRAP     = 3,
    IRQ_RXQ_READY    = 4,
    IRQ_TXQ_DONE     = 5,
    IRQ_MDIO_DONE    = 6,
    IRQ_GATE_LATE    = 7,
    IRQ_REG_DROP     = 8,
    IRQ_BURST_MISS   = 9,
    IRQ_MAC_ERROR    = 10,
    IRQ_TIME_SET     = 11
  } gep_irq_e;

  localparam int unsigned IRQ_W = 12;
  typedef logic [IRQ_W-1:0] gep_irq_t;

  // Encryption

  // Fixed latency of gep_crypt on the OLT transmit path and on the ONU
  // receive path, in clocks.
  localparam int unsigned CRYPT_TX_LATENCY = 7;
  localparam int unsigned CRYPT_RX_DELAY = 13;

  // Link and registration messages

  typedef struct packed {
    logic      valid;
    gep_llid_t llid;
  } gep_llid_msg_t;

  typedef struct packed {
    logic      valid;
    gep_llid_t llid;
    gep_gen_t  gen;
    logic      registered;  // 1 registration, 0 deregistration
    gep_rate_e rate;        // valid with registered
  } gep_reg_msg_t;

  // Queue open and close from gep_mpcp to gep_dsq
  typedef struct packed {
    logic      valid;
    gep_llid_t llid;
    logic      open;
  } gep_qctl_t;

  // RS receive filter lookup on the link table, answered at fixed latency
  typedef struct packed {
    logic      valid;
    gep_llid_t llid;
  } gep_lookup_req_t;

  typedef struct packed {
    logic valid;
    logic enabled;
  } gep_lookup_rsp_t;

  localparam int unsigned LOOKUP_LATENCY = 4;

  // REPORT contents towards the allocator's report table
  typedef struct packed {
    logic                  valid;
    gep_llid_t             llid;
    gep_gen_t              gen;
    logic [2:0]            sets;   // queue sets present, 0 to 4
    logic [3:0][LEN_W-1:0] total;  // queue-set totals in TQ, set 0 first
  } gep_report_t;

  // Upstream timeline

  typedef enum logic [1:0] {
    WIN_NORMAL    = 2'd0,
    WIN_DISCOVERY = 2'd1
  } gep_win_kind_e;

  // Grant from gep_dba to gep_usched, valid and ready
  typedef struct packed {
    gep_llid_t     llid;
    gep_gen_t      gen;
    gep_len_t      length;  // TQ, REPORT allowance included
    gep_win_kind_e kind;
    gep_rate_e     rate;
  } gep_grant_t;

  // GATE request from gep_usched to gep_mpcp, valid and ready
  typedef struct packed {
    gep_llid_t     llid;
    gep_gen_t      gen;
    gep_time_t     start;     // ONU time
    gep_len_t      length;    // TQ, laser-on, sync and laser-off included
    gep_time_t     deadline;  // OLT time by which the GATE must leave
    gep_win_kind_e kind;
    logic [7:0]    slot;
    gep_rate_e     rate;
  } gep_gate_req_t;

  // Link timing write from gep_mpcp to gep_usched, answered by an ack pulse
  typedef struct packed {
    logic      valid;
    gep_llid_t llid;
    gep_len_t  rtt;        // TQ
    gep_len_t  laser_on;   // TQ
    gep_len_t  laser_off;  // TQ
    gep_rate_e rate;
  } gep_ltim_t;

  // Window ring entry
  typedef struct packed {
    gep_time_t     arrival;  // OLT time of the first granted TQ at the receiver
    gep_len_t      length;   // granted TQ, guards excluded
    gep_llid_t     llid;
    gep_gen_t      gen;
    gep_win_kind_e kind;
    gep_rate_e     rate;
  } gep_window_t;

  // Receive delay of one rate from the optical receiver to the receive pins,
  // in clocks and split into whole TQ and the remaining clocks
  localparam int unsigned RX_DELAY_W = 14;
  localparam int unsigned RX_DELAY_TQ_W = 12;

  typedef struct packed {
    logic [RX_DELAY_W-1:0]    clocks;
    logic [RX_DELAY_TQ_W-1:0] tq;
    gep_phase_t               phase;  // 0 to 4
  } gep_rx_delay_t;

  // Both receive delays, indexed by gep_rate_e
  typedef gep_rx_delay_t [RATES-1:0] gep_rx_delays_t;

  // Receive select from gep_usched to gep_rs, one pulse per window
  typedef struct packed {
    logic      valid;
    gep_rate_e rate;
  } gep_rx_sel_t;

  // Window from gep_usched to gep_usmon, in arrival order
  typedef struct packed {
    logic        valid;
    gep_window_t win;
    logic [7:0]  slot;
  } gep_win_msg_t;

  // Window closed, from gep_usmon to gep_dba
  typedef struct packed {
    logic      valid;
    gep_llid_t llid;
    gep_gen_t  gen;
  } gep_wclose_t;

  // Frame arrival seen by the burst monitor
  typedef struct packed {
    logic       valid;
    gep_llid_t  llid;
    gep_time_t  arrival;
    gep_phase_t phase;
    logic       burst_first;
    logic       accepted;
  } gep_burst_evt_t;

  // GATE discarded past its deadline, from gep_dss to gep_usmon
  typedef struct packed {
    logic       valid;
    logic [7:0] slot;
    gep_llid_t  llid;
  } gep_gate_late_t;

  // Downstream queues

  // XOFF and XON event towards the host
  typedef struct packed {
    logic      valid;
    gep_llid_t llid;
    logic      xoff;
  } gep_xoff_evt_t;

  // Read request from gep_dss to gep_dsq: send the head frame of a queue
  typedef struct packed {gep_llid_t llid;} gep_dsq_rd_req_t;

  // End of a frame read, from gep_dsq to gep_dss
  typedef struct packed {
    logic      valid;
    gep_llid_t llid;
    gep_len_t  bytes;
    logic      empty;  // no frame, whole or in progress, remains queued
  } gep_dsq_rd_done_t;

  // ONU grant handling

  // Grant parsed from a GATE, from gep_mpcp to gep_ogate
  typedef struct packed {
    logic          valid;
    gep_time_t     start;
    gep_len_t      length;
    gep_win_kind_e kind;
    logic          force_report;
  } gep_onu_grant_t;

  // Timestamp of a received MPCPDU, from gep_mpcp to gep_ogate
  typedef struct packed {
    logic       valid;
    gep_time_t  timestamp;
    gep_time_t  arrival;
    gep_phase_t arrival_phase;
  } gep_ts_evt_t;

  // Grant being executed, from gep_ogate to gep_orpt and gep_mpcp
  typedef struct packed {
    logic          valid;         // one-cycle pulse when sending may begin
    gep_len_t      length;        // TQ left for frames and gaps
    gep_win_kind_e kind;
    logic          force_report;
  } gep_grant_exec_t;

  // REPORT values from gep_orpt to gep_mpcp
  localparam int unsigned ONU_QUEUES = 8;
  localparam int unsigned ONU_SETS = 4;

  typedef struct packed {
    logic [ONU_SETS-1:0][ONU_QUEUES-1:0][LEN_W-1:0] qlen;  // TQ
    logic [ONU_QUEUES-1:0]                          busy;
  } gep_onu_report_t;

endpackage
