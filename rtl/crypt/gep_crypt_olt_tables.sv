// Key tables, commands and announcements

module gep_crypt_olt_tables
  import gep_pkg::*;
  import gep_crypt_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cfg_req_t = gep_cfg_req_t,
    parameter type cfg_rsp_t = gep_cfg_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  gep_now_t now,
    output logic     init_done,

    input  cfg_req_t cfg_req,
    output cfg_rsp_t cfg_rsp,
    output logic     irq_crypt,

    input  gep_llid_msg_t    ann,
    input  gep_llid_msg_t    ann_cancel,
    input  gep_llid_msg_t    retire,
    output gep_llid_msg_t    retire_ack,
    output logic             any_enabled,

    // Keystream contexts
    output logic       alloc,
    input  logic       alloc_ready,
    output logic       fill,
    output logic       fill_encrypt,
    output logic       fill_blank,
    output gep_block_t fill_key,
    output gep_time_t  fill_iv,
    output gep_llid_t  fill_llid,
    output logic       fill_index,
    output gep_block_t early_key,
    output gep_time_t  early_iv,
    output gep_llid_t  early_llid,
    output logic       early_index,
    output logic       cancel,
    output logic       drop
);

  localparam int unsigned QUEUES = CFG.llids + 1;
  localparam int unsigned QW = $clog2(QUEUES);
  localparam int unsigned EXP_DEPTH = 8;
  localparam int unsigned SWEEP_INTERVAL = 64;
  localparam gep_time_t LIFETIME_MAX = 32'h8000_0000;

  typedef logic [QW-1:0] queue_t;

  // Key-state row, which is also the table 1 entry
  typedef struct packed {
    logic [1:0] loaded;    // slot 1 in bit 1
    logic       expired;
    logic       active;
    logic       enable;
    gep_time_t  act_time;
  } state_t;

  localparam int unsigned STATE_W = $bits(state_t);

  // Map an LLID to its queue, broadcast last
  function automatic queue_t queue_of(gep_llid_t llid);
    return (llid == LLID_BCAST) ? QW'(CFG.llids) : QW'(llid);
  endfunction

  // Signals used ahead of the step that drives them
  gep_crypt_count_t count_enabled;
  logic             seq_write_needed;
  logic             seq_leave;
  logic             seq_hold;
  state_t           seq_state_out;
  logic             expfifo_empty;
  queue_t           expfifo_queue;
  gep_crypt_lost_t  exp_lost;

  // Walk both tables to zero after reset
  queue_t           init_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      init_index <= init_index + 1'b1;
      if (32'(init_index) == QUEUES - 1) init_done <= 1'b1;
    end
  end

  // Take announcements, and cancel those that find their queue empty
  logic      take;
  gep_llid_t take_llid;
  logic      drop_taken;

  gep_crypt_olt_ann u_ann (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .init_done  (init_done),
      .alloc_ready(alloc_ready),
      .ann        (ann),
      .ann_cancel (ann_cancel),
      .take       (take),
      .take_llid  (take_llid),
      .drop_taken (drop_taken)
  );

  assign alloc = take;
  assign drop  = drop_taken;

  // Share the two one-port tables, announcements first
  logic           ram_en;
  logic           ram_we;
  logic           key_we;
  queue_t         ram_addr;
  logic   [255:0] key_wdata;
  logic   [255:0] key_rdata;
  state_t         state_wdata;
  state_t         state_rdata;
  logic           seq_read;
  logic           seq_write;
  logic           seq_key_write;
  queue_t         seq_queue;
  logic   [255:0] seq_key_row;
  state_t         seq_state_row;

  always_comb begin
    ram_en      = 1'b0;
    ram_we      = 1'b0;
    key_we      = 1'b0;
    ram_addr    = seq_queue;
    key_wdata   = seq_key_row;
    state_wdata = seq_state_out;
    if (!init_done) begin
      ram_en      = 1'b1;
      ram_we      = 1'b1;
      key_we      = 1'b1;
      ram_addr    = init_index;
      key_wdata   = '0;
      state_wdata = '0;
    end else if (take) begin
      ram_en   = 1'b1;
      ram_addr = queue_of(take_llid);
    end else if (seq_read) begin
      ram_en = 1'b1;
    end else if (seq_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      key_we = seq_key_write;
    end
  end

  gep_ram_sp #(
      .DEPTH(QUEUES),
      .WIDTH(256),
      .MACRO(1'b1)
  ) u_key_ram (
      .clk  (clk),
      .en   (ram_en && (!ram_we || key_we)),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(key_wdata),
      .rdata(key_rdata)
  );

  gep_ram_sp #(
      .DEPTH(QUEUES),
      .WIDTH(STATE_W),
      .MACRO(1'b1)
  ) u_state_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(state_wdata),
      .rdata(state_rdata)
  );

  // Register the rows read for an announcement, then open its context. A
  // cancellation stops the youngest announcement in the first stage that
  // holds one, because takes are in announcement order.
  logic       take_q;
  logic       ann_q;
  gep_time_t  take_tq_q;
  gep_time_t  ann_tq;
  gep_llid_t  take_llid_q;
  gep_llid_t  ann_llid;
  gep_block_t ann_key;
  state_t     ann_state;
  gep_time_t  lifetime;
  gep_time_t  ann_age;
  logic       ann_fresh_expiry;
  logic       fill_q;
  logic       fresh_q;
  queue_t     fresh_queue_q;
  gep_time_t  fresh_time_q;
  logic       take_kill;
  logic       ann_kill;
  logic       fill_kill;

  assign take_kill = drop_taken && take_q;
  assign ann_kill  = drop_taken && !take_q && ann_q;
  assign fill_kill = drop_taken && !take_q && !ann_q && fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q  <= 1'b0;
      ann_q   <= 1'b0;
      fill_q  <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      take_q  <= take;
      ann_q   <= take_q && !take_kill;
      fill_q  <= ann_q && !ann_kill && fill_encrypt;
      fresh_q <= ann_q && ann_fresh_expiry;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      take_tq_q   <= now.tq;
      take_llid_q <= take_llid;
    end
    if (take_q) begin
      ann_tq    <= take_tq_q;
      ann_llid  <= take_llid_q;
      ann_key   <= early_key;
      ann_state <= state_rdata;
    end
    if (ann_q) begin
      fresh_queue_q <= queue_of(ann_llid);
      fresh_time_q  <= ann_state.act_time;
    end
  end

  assign ann_age          = ann_tq - ann_state.act_time;
  assign ann_fresh_expiry = ann_state.enable && !ann_state.expired && (ann_age >= lifetime);

  assign fill             = ann_q && !ann_kill;
  assign fill_encrypt     = ann_state.enable && !ann_state.expired;
  assign fill_blank       = ann_state.enable && ann_state.expired;
  assign fill_key         = ann_key;
  assign fill_iv          = ann_tq;
  assign fill_llid        = ann_llid;
  assign fill_index       = ann_state.active;

  // Give the fill a clock early for the engines
  assign early_key        = state_rdata.active ? key_rdata[127:0] : key_rdata[255:128];
  assign early_iv         = take_tq_q;
  assign early_llid       = take_llid_q;
  assign early_index      = state_rdata.active;

  // Blank a frame whose key was found expired by its own announcement
  assign cancel           = fill_q && fresh_q && !fill_kill;

  // Queue the work of the table pipeline
  logic retq_empty;
  logic retq_full;
  logic retq_pop;
  gep_llid_t retq_llid;
  logic [1:0] retq_count;
  logic expq_empty;
  logic expq_full;
  logic expq_pop;
  queue_t expq_queue;

  gep_fifo #(
      .WIDTH(LLID_W),
      .DEPTH(2)
  ) u_retire_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (retire.valid),
      .wdata(retire.llid),
      .pop  (retq_pop),
      .rdata(retq_llid),
      .empty(retq_empty),
      .full (retq_full),
      .count(retq_count)
  );

  // Keep the finds of announcements in order, each with the activation time
  // it found expired, so that a command can see the finds of its queue
  localparam int unsigned FINDS = 4;

  logic      [FINDS-1:0] find_valid;
  logic      [FINDS-1:0] find_left;
  logic      [FINDS-1:0] find_slot;
  queue_t                find_queue [FINDS];
  gep_time_t             find_time  [FINDS];

  assign expq_empty = !find_valid[0];
  assign expq_full  = find_valid[FINDS-1];
  assign expq_queue = find_queue[0];

  always_comb begin
    find_left = expq_pop ? (find_valid >> 1) : find_valid;
    find_slot = '0;
    for (int slot = 0; slot < FINDS; slot++) begin
      if (!find_left[slot] && (slot == 0 || find_left[slot-1])) find_slot[slot] = fresh_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) find_valid <= '0;
    else find_valid <= find_left | find_slot;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < FINDS; slot++) begin
      if (find_slot[slot]) begin
        find_queue[slot] <= fresh_queue_q;
        find_time[slot]  <= fresh_time_q;
      end else if (expq_pop && slot < FINDS - 1) begin
        find_queue[slot] <= find_queue[slot+1];
        find_time[slot]  <= find_time[slot+1];
      end
    end
  end

  // Step the sweep. A tick that finds the last visit still owed makes the
  // sweep urgent, and an urgent visit goes ahead of configuration accesses
  // and finds, so that bus load delays a visit but never drops one.
  logic   [$clog2(SWEEP_INTERVAL)-1:0] sweep_timer;
  logic                                sweep_tick;
  logic                                sweep_due;
  logic                                sweep_urgent;
  logic                                sweep_pop;
  queue_t                              sweep_queue;

  assign sweep_tick = (sweep_timer == '1) && init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_timer  <= '0;
      sweep_due    <= 1'b0;
      sweep_urgent <= 1'b0;
      sweep_queue  <= '0;
    end else begin
      sweep_timer <= sweep_timer + 1'b1;

      // Count the visits owed, up to two
      if (sweep_tick && !sweep_pop) begin
        if (sweep_due) sweep_urgent <= 1'b1;
        sweep_due <= 1'b1;
      end else if (sweep_pop && !sweep_tick) begin
        if (sweep_urgent) sweep_urgent <= 1'b0;
        else sweep_due <= 1'b0;
      end

      if (sweep_pop) sweep_queue <= (32'(sweep_queue) == QUEUES - 1) ? '0 : sweep_queue + 1'b1;
    end
  end

  // Decode configuration access
  logic                 cfg_hit;
  logic                 cfg_done;
  logic                 cfg_wait;
  logic                 cfg_now;
  logic                 cfg_now_err;
  logic          [31:0] cfg_now_rdata;
  logic                 cfg_to_seq;
  gep_crypt_op_e        cfg_op;
  queue_t               cfg_queue;
  logic                 cfg_slot;
  logic                 exp_pop;
  logic                 lost_clear;
  logic                 lifetime_write;

  assign cfg_hit = cfg_req.valid && (cfg_req.unit == GEP_U_CRYPT) && !cfg_done && !cfg_wait;

  gep_crypt_olt_decode #(
      .CFG         (CFG),
      .cfg_req_t   (cfg_req_t),
      .LIFETIME_MAX(LIFETIME_MAX)
  ) u_decode (
      .cfg_req       (cfg_req),
      .init_done     (init_done),
      .count_enabled (count_enabled),
      .lifetime      (lifetime),
      .expfifo_empty (expfifo_empty),
      .expfifo_queue (expfifo_queue),
      .exp_lost      (exp_lost),
      .cfg_op        (cfg_op),
      .cfg_queue     (cfg_queue),
      .cfg_slot      (cfg_slot),
      .cfg_now       (cfg_now),
      .cfg_now_err   (cfg_now_err),
      .cfg_now_rdata (cfg_now_rdata),
      .exp_pop       (exp_pop),
      .lost_clear    (lost_clear),
      .lifetime_write(lifetime_write)
  );

  assign cfg_to_seq = cfg_hit && !cfg_now;

  // Hold the queued configuration operation
  logic                         cfg_pending;
  gep_crypt_op_e                pend_op;
  queue_t                       pend_queue;
  logic                         pend_slot;
  gep_crypt_cmd_e               pend_cmd;
  gep_block_t                   pend_key;
  logic                         seq_idle;
  logic                         seq_take_cfg;
  logic                         seq_take_retire;
  logic                         seq_take_check;
  logic                         seq_take_sweep;
  logic                         seq_answer;
  logic                         seq_answer_err;
  logic           [STATE_W-1:0] seq_answer_data;

  // Rank the work: retirements, an urgent visit, accesses, finds, a visit
  assign seq_take_retire = seq_idle && init_done && !retq_empty;
  assign seq_take_cfg = seq_idle && init_done && retq_empty && !sweep_urgent && cfg_pending;
  assign seq_take_check = seq_idle && init_done && retq_empty && !sweep_urgent && !cfg_pending &&
      !expq_empty;
  assign seq_take_sweep = seq_idle && init_done && retq_empty &&
      (sweep_urgent || (!cfg_pending && expq_empty && sweep_due));
  assign retq_pop = seq_take_retire;
  assign expq_pop = seq_take_check;
  assign sweep_pop = seq_take_sweep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pending <= 1'b0;
      cfg_wait    <= 1'b0;
    end else begin
      if (cfg_to_seq) begin
        cfg_pending <= 1'b1;
        cfg_wait    <= 1'b1;
      end else if (seq_take_cfg) begin
        cfg_pending <= 1'b0;
      end
      if (seq_answer) cfg_wait <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_to_seq) begin
      pend_op    <= cfg_op;
      pend_queue <= cfg_queue;
      pend_slot  <= cfg_slot;
      pend_cmd   <= gep_crypt_cmd_e'(cfg_req.wdata[17:16]);
      pend_key   <= cfg_req.wdata[BLOCK_W-1:0];
    end
  end

  // Register the local time for the sequencer, whose ages and activation
  // times may lag by a clock
  gep_time_t now_tq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_tq <= '0;
    else now_tq <= now.tq;
  end

  // Run one read-modify-write at a time: read, register, decide, write
  typedef enum logic [2:0] {
    S_IDLE,
    S_READ,
    S_LAND,
    S_DECIDE,
    S_WRITE
  } seq_state_e;

  seq_state_e             seq_state;
  gep_crypt_op_e          seq_op;
  logic                   seq_slot;
  gep_crypt_cmd_e         seq_cmd;
  gep_block_t             seq_key;
  logic           [255:0] row_key;
  state_t                 row_state;
  gep_time_t              row_age;
  logic                   seq_refuse;
  logic                   seq_do_write;
  logic                   seq_expire;
  logic                   seq_enabled_up;
  logic                   seq_enabled_down;
  logic                   seq_ends_key;
  logic                   seq_disable;

  assign seq_idle  = (seq_state == S_IDLE);
  assign seq_read  = (seq_state == S_READ) && init_done;
  assign seq_write = (seq_state == S_WRITE) && seq_write_needed && !seq_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= S_IDLE;
      seq_op    <= OP_CHECK;
      seq_queue <= '0;
    end else begin
      case (seq_state)
        S_IDLE: begin
          if (seq_take_retire) begin
            seq_op    <= OP_RETIRE;
            seq_queue <= queue_of(retq_llid);
            seq_state <= S_READ;
          end else if (seq_take_cfg) begin
            seq_op    <= pend_op;
            seq_queue <= pend_queue;
            seq_state <= S_READ;
          end else if (seq_take_check) begin
            seq_op    <= OP_CHECK;
            seq_queue <= expq_queue;
            seq_state <= S_READ;
          end else if (seq_take_sweep) begin
            seq_op    <= OP_CHECK;
            seq_queue <= sweep_queue;
            seq_state <= S_READ;
          end
        end
        S_READ:   if (!take) seq_state <= S_LAND;
        S_LAND:   seq_state <= S_DECIDE;
        S_DECIDE: seq_state <= S_WRITE;
        S_WRITE:  if (seq_leave) seq_state <= S_IDLE;
        default:  seq_state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (seq_take_cfg) begin
      seq_slot <= pend_slot;
      seq_cmd  <= pend_cmd;
      seq_key  <= pend_key;
    end
    if (seq_state == S_LAND) begin
      row_key   <= key_rdata;
      row_state <= state_rdata;
    end
    if (seq_state == S_DECIDE) row_age <= now_tq - row_state.act_time;
  end

  // Decide the outcome from the registered rows
  always_ff @(posedge clk) begin
    if (seq_state == S_DECIDE) begin
      seq_key_row      <= row_key;
      seq_state_row    <= row_state;
      seq_refuse       <= 1'b0;
      seq_do_write     <= 1'b0;
      seq_key_write    <= 1'b0;
      seq_enabled_up   <= 1'b0;
      seq_enabled_down <= 1'b0;
      seq_ends_key     <= 1'b0;
      seq_disable      <= 1'b0;
      case (seq_op)
        OP_KEY: begin
          if (row_state.enable && (row_state.active == seq_slot)) begin
            seq_refuse <= 1'b1;
          end else begin
            seq_do_write  <= 1'b1;
            seq_key_write <= 1'b1;
            if (seq_slot) seq_key_row[127:0] <= seq_key;
            else seq_key_row[255:128] <= seq_key;
            seq_state_row.loaded[seq_slot] <= 1'b1;
          end
        end
        OP_CMD: begin
          case (seq_cmd)
            CMD_ENABLE, CMD_SWITCH: begin
              if ((row_state.enable == (seq_cmd == CMD_ENABLE)) || !row_state.loaded[seq_slot]) begin
                seq_refuse <= 1'b1;
              end else begin
                seq_do_write                   <= 1'b1;
                seq_ends_key                   <= 1'b1;
                seq_enabled_up                 <= (seq_cmd == CMD_ENABLE);
                seq_state_row.enable           <= 1'b1;
                seq_state_row.active           <= seq_slot;
                seq_state_row.act_time         <= now_tq;
                seq_state_row.expired          <= 1'b0;
                seq_state_row.loaded[seq_slot] <= 1'b0;
              end
            end
            default: begin
              seq_do_write         <= row_state.enable;
              seq_ends_key         <= row_state.enable;
              seq_disable          <= 1'b1;
              seq_enabled_down     <= row_state.enable;
              seq_state_row.enable <= 1'b0;
            end
          endcase
        end
        OP_RETIRE: begin
          seq_do_write     <= 1'b1;
          seq_key_write    <= 1'b1;
          seq_ends_key     <= 1'b1;
          seq_enabled_down <= row_state.enable;
          seq_key_row      <= '0;
          seq_state_row    <= '0;
        end
        default: ;
      endcase
    end
  end

  // Expire from the age, one stage after it is formed
  logic seq_from_cfg;
  logic retire_ack_now;

  assign seq_expire = (seq_op == OP_CHECK) && seq_state_row.enable && !seq_state_row.expired &&
      (row_age >= lifetime);
  assign seq_write_needed = (seq_op == OP_CHECK) ? seq_expire : seq_do_write;
  assign seq_leave = (seq_state == S_WRITE) && !seq_hold && (!take || !seq_write_needed);

  // Report an expiry that an announcement found before a command ends the
  // key, because the check of that find runs later and sees only the new
  // state. The command waits until the announcements taken during it have
  // reached the check queue, and those read the same row.
  logic seq_found;
  logic seq_report;

  always_comb begin
    seq_found = fresh_q && (fresh_queue_q == seq_queue) && (fresh_time_q == row_state.act_time);
    for (int slot = 0; slot < FINDS; slot++) begin
      if (find_valid[slot] && (find_queue[slot] == seq_queue) &&
          (find_time[slot] == row_state.act_time)) begin
        seq_found = 1'b1;
      end
    end
  end

  assign seq_report = seq_ends_key && row_state.enable && !row_state.expired && seq_found;
  assign seq_hold   = seq_ends_key && row_state.enable && !row_state.expired && (take_q || ann_q);

  always_comb begin
    seq_state_out = seq_state_row;
    if (seq_op == OP_CHECK) seq_state_out.expired = 1'b1;
    if (seq_disable && seq_report) seq_state_out.expired = 1'b1;
  end

  // Answer the configuration bus and the retirement
  assign seq_answer = seq_leave && seq_from_cfg;
  assign seq_answer_err = seq_refuse;
  assign seq_answer_data = row_state;
  assign retire_ack_now = seq_leave && (seq_op == OP_RETIRE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_from_cfg <= 1'b0;
    else if (seq_idle) seq_from_cfg <= seq_take_cfg;
  end

  gep_llid_t retire_llid_q;

  always_ff @(posedge clk) begin
    if (seq_take_retire) retire_llid_q <= retq_llid;
  end

  // Keep the expiry events for software
  logic       expfifo_full;
  logic [3:0] expfifo_count;
  logic       exp_push;

  assign exp_push = seq_leave && (seq_expire || seq_report);

  gep_fifo #(
      .WIDTH(QW),
      .DEPTH(EXP_DEPTH)
  ) u_expiry_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (exp_push && !expfifo_full),
      .wdata(seq_queue),
      .pop  (cfg_hit && exp_pop),
      .rdata(expfifo_queue),
      .empty(expfifo_empty),
      .full (expfifo_full),
      .count(expfifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lifetime      <= LIFETIME_MAX;
      exp_lost      <= '0;
      count_enabled <= '0;
      irq_crypt     <= 1'b0;
      retire_ack    <= '0;
      cfg_rsp       <= '0;
      cfg_done      <= 1'b0;
    end else begin
      irq_crypt  <= exp_push;
      retire_ack <= '{valid: retire_ack_now, llid: retire_llid_q};
      if (cfg_hit && lifetime_write) begin
        lifetime <= cfg_req.wdata[31:0];
      end
      if (cfg_hit && lost_clear) exp_lost <= '0;
      else if (exp_push && expfifo_full && (exp_lost != '1)) exp_lost <= exp_lost + 1'b1;
      if (seq_leave && (seq_op != OP_CHECK)) begin
        if (seq_enabled_up) count_enabled <= count_enabled + 1'b1;
        if (seq_enabled_down) count_enabled <= count_enabled - 1'b1;
      end

      cfg_rsp <= '0;
      if (!cfg_req.valid) cfg_done <= 1'b0;
      if (cfg_hit && cfg_now) begin
        cfg_rsp.ack   <= 1'b1;
        cfg_rsp.err   <= cfg_now_err;
        cfg_rsp.rdata <= CFG_DATA_W'(cfg_now_rdata);
        cfg_done      <= 1'b1;
      end
      if (seq_answer) begin
        cfg_rsp.ack   <= 1'b1;
        cfg_rsp.err   <= seq_answer_err;
        cfg_rsp.rdata <= (seq_op == OP_READ) ? CFG_DATA_W'(seq_answer_data) : '0;
        cfg_done      <= 1'b1;
      end
    end
  end

  assign any_enabled = (count_enabled != '0);

  // Mark unused signals
  logic unused_tables;

  assign unused_tables = ^{now.phase, ann_state.loaded, retq_count, expfifo_count};

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_retire_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) retire.valid |-> !retq_full);

  a_check_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) fresh_q |-> !expq_full);

  a_retire_after_init :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) retire.valid |-> init_done);

  // Count the clocks from a retirement request to its answer
  localparam int unsigned RETIRE_BOUND = 28;

  logic [4:0] retire_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retire_age <= '0;
    else if (retire.valid) retire_age <= 5'd1;
    else if (retire_ack.valid) retire_age <= '0;
    else if (retire_age != '0 && retire_age != '1) retire_age <= retire_age + 1'b1;
  end

  a_retire_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) retire_age <= 5'(RETIRE_BOUND));

  // Keep one retirement outstanding, as gep_mpcp does. The sweep bound
  // relies on it, because a retirement goes ahead of an urgent visit.
  logic retire_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retire_busy <= 1'b0;
    else if (retire.valid) retire_busy <= 1'b1;
    else if (retire_ack.valid) retire_busy <= 1'b0;
  end

  a_one_retirement :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) retire.valid |-> !retire_busy);

  // Count the clocks an urgent visit waits
  localparam int unsigned URGENT_BOUND = 27;

  logic [4:0] urgent_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) urgent_wait <= '0;
    else if (!sweep_urgent || sweep_pop) urgent_wait <= '0;
    else if (urgent_wait != '1) urgent_wait <= urgent_wait + 1'b1;
  end

  a_sweep_urgent_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    urgent_wait <= 5'(URGENT_BOUND));

  a_sweep_owes_two_at_most :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    sweep_tick && sweep_urgent |-> sweep_pop);

  a_enabled_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) 32'(count_enabled) <= QUEUES);
`endif

endmodule
