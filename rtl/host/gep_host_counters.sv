// Per-LLID wrapping counters

module gep_host_counters
  import gep_pkg::*;
  import gep_host_pkg::*;
#(
    parameter gep_cfg_t CFG = GEP_CFG_OLT,
    parameter type cnt_evt_t = gep_cnt_evt_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Events, the host slot taken from host_evt
    input cnt_evt_t [CFG_UNITS-1:0] cnt_evt,
    input cnt_evt_t                 host_evt,

    // Software access, fields held until sw_ack
    input  logic                  sw_start,
    input  logic                  sw_write,
    input  logic [          15:0] sw_index,
    input  logic [CNT_WORD_W-1:0] sw_wdata,
    output logic                  sw_ack,
    output logic                  sw_err,
    output logic [CNT_WORD_W-1:0] sw_rdata,

    // Overflow FIFO
    input  logic                           ovf_pop,
    output logic [                   31:0] ovf_head,
    output logic [$clog2(CNT_OVF_DEPTH):0] ovf_level,
    output logic                           wrap,
    output logic                           lost,

    // Events dropped at full unit FIFOs
    input  logic                  lost_read,
    output logic [CNT_LOST_W-1:0] lost_count,
    output logic [ CFG_UNITS-1:0] lost_units,
    output logic                  evt_lost
);

  localparam int unsigned ROWS = CFG.llids + 1;
  localparam int unsigned ROW_W = gep_clog2(ROWS);
  localparam int unsigned GLOBAL_BASE = CFG.llids * CNT_IDS;
  localparam int unsigned INDEX_LIMIT = GLOBAL_BASE + CNT_GLOBAL_IDS;
  localparam int unsigned OVF_W = 2 + CNT_GLOBAL_ID_W + LLID_W;
  localparam logic [ROW_W-1:0] GLOBAL_ROW = ROW_W'(CFG.llids);

  // LLID rows fill whole 2,048-word macros, the global row has its own store
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MAIN_WORDS = CFG.llids * CNT_IDS;
  localparam int unsigned MAIN_DEPTH = (MAIN_WORDS + MACRO_WORDS - 1) / MACRO_WORDS * MACRO_WORDS;
  localparam int unsigned MAIN_AW = $clog2(MAIN_DEPTH);
  localparam int unsigned HALF_W = CNT_WORD_W / 2;

  typedef enum logic [1:0] {
    OP_EVENT,
    OP_READ,
    OP_WRITE
  } op_kind_e;

  typedef struct packed {
    logic                       is_global;
    logic [ROW_W-1:0]           row;
    logic [CNT_GLOBAL_ID_W-1:0] id;
    gep_len_t                   amount;
  } entry_t;

  typedef struct packed {
    logic     valid;
    op_kind_e kind;
    entry_t   entry;
  } op_t;

  // Clear the table after reset
  logic [MAIN_AW-1:0] init_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_addr <= init_addr + 1'b1;
      if (init_addr == MAIN_AW'(MAIN_WORDS - 1)) init_done <= 1'b1;
    end
  end

  // Alternate issue slots with write cycles
  logic issue_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_slot <= 1'b0;
    else issue_slot <= !issue_slot;
  end

  // Queue the events of each unit, counting those that find the FIFO full
  logic   [CFG_UNITS-1:0] fifo_valid;
  entry_t [CFG_UNITS-1:0] fifo_head;
  logic   [CFG_UNITS-1:0] fifo_pop;
  logic   [CFG_UNITS-1:0] drop;

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );
`endif

  for (genvar unit = 0; unit < CFG_UNITS; unit++) begin : g_unit
    if (unit_present(CFG.variant, 4'(unit))) begin : g_fifo
      cnt_evt_t                            source;
      entry_t                              entry;
      logic                                arrive;
      logic                                spare_id;
      logic                                empty;
      logic                                full;
      logic     [$clog2(CNT_FIFO_DEPTH):0] unused_count;

      assign source = (unit == GEP_U_HOST) ? host_evt : cnt_evt[unit];

      // Drop events of the spare global ids, which are never counted
      assign spare_id = 32'(source.id) > 32'(CNT_MPCP_RATE_DROP);
      assign arrive = source.valid && init_done && !spare_id;
      assign drop[unit] = arrive && full && !fifo_pop[unit];

      // Map the LLID to its row, and every id past the LLID rows to the global row
      always_comb begin
        entry.is_global = !(32'(source.llid) < CFG.llids) || !(32'(source.id) < CNT_IDS);
        entry.row       = entry.is_global ? GLOBAL_ROW : ROW_W'(source.llid);
        entry.id        = CNT_GLOBAL_ID_W'(source.id);
        entry.amount    = source.amount;
      end

      gep_fifo #(
          .WIDTH($bits(entry_t)),
          .DEPTH(CNT_FIFO_DEPTH)
      ) u_fifo (
          .clk  (clk),
          .rst_n(rst_n),
          .push (arrive && !drop[unit]),
          .wdata(entry),
          .pop  (fifo_pop[unit]),
          .rdata(fifo_head[unit]),
          .empty(empty),
          .full (full),
          .count(unused_count)
      );

      assign fifo_valid[unit] = !empty;
    end else begin : g_absent
      assign fifo_valid[unit] = 1'b0;
      assign fifo_head[unit]  = '0;
      assign drop[unit]       = 1'b0;
    end
  end

  // Count dropped events, a drop in the cycle of a read kept for the next one
  logic [  CNT_LOST_W:0] lost_sum;
  logic [CNT_LOST_W-1:0] lost_base;

  always_comb begin
    lost_base = lost_read ? '0 : lost_count;
    lost_sum  = {1'b0, lost_base};
    for (int unit = 0; unit < CFG_UNITS; unit++) lost_sum += (CNT_LOST_W + 1)'(drop[unit]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_count <= '0;
      lost_units <= '0;
      evt_lost   <= 1'b0;
    end else begin
      lost_count <= lost_sum[CNT_LOST_W] ? '1 : lost_sum[CNT_LOST_W-1:0];
      lost_units <= (lost_read ? '0 : lost_units) | drop;
      evt_lost   <= |drop;
    end
  end

  // Take a software access at the next issue slot, ahead of events
  logic sw_pending;
  logic sw_request;
  logic sw_in_range;
  logic sw_take;

  assign sw_request  = sw_start || sw_pending;
  assign sw_in_range = (32'(sw_index) < INDEX_LIMIT);
  assign sw_take     = init_done && issue_slot && sw_request && sw_in_range;

  // Pick one event per issue slot
  logic [CFG_UNITS-1:0] grant;
  logic [CFG_UNITS-1:0] last_grant;
  logic                 arb_enable;

  assign arb_enable = init_done && issue_slot && !(sw_request && sw_in_range);

  // Prefer the units after the one served last, then wrap to the lowest
  always_comb begin
    logic [CFG_UNITS-1:0] after_last;
    logic found;
    after_last = '0;
    found = 1'b0;
    grant = '0;
    for (int unit = 1; unit < CFG_UNITS; unit++) begin
      after_last[unit] = after_last[unit-1] | last_grant[unit-1];
    end
    for (int unit = 0; unit < CFG_UNITS; unit++) begin
      if (!found && fifo_valid[unit] && after_last[unit]) begin
        grant[unit] = 1'b1;
        found = 1'b1;
      end
    end
    for (int unit = 0; unit < CFG_UNITS; unit++) begin
      if (!found && fifo_valid[unit]) begin
        grant[unit] = 1'b1;
        found = 1'b1;
      end
    end
    if (!arb_enable) grant = '0;
  end

  assign fifo_pop = grant;

  // Absent units and the host slot of cnt_evt are never read
  logic unused_inputs;
  assign unused_inputs = ^{cnt_evt, fifo_pop};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_grant <= '0;
    else if (|grant) last_grant <= grant;
  end

  // Select the operation
  op_t    chosen;
  entry_t granted;
  entry_t sw_entry;

  logic [CNT_GLOBAL_ID_W-1:0] sw_global_id;

  assign sw_global_id = CNT_GLOBAL_ID_W'(sw_index - 16'(GLOBAL_BASE));

  always_comb begin
    sw_entry = '0;
    sw_entry.is_global = !(32'(sw_index) < GLOBAL_BASE);
    sw_entry.row = sw_entry.is_global ? GLOBAL_ROW : ROW_W'(sw_index >> CNT_ID_W);
    sw_entry.id = sw_entry.is_global ? sw_global_id : CNT_GLOBAL_ID_W'(sw_index[CNT_ID_W-1:0]);
  end

  always_comb begin
    granted = '0;
    for (int unit = 0; unit < CFG_UNITS; unit++) begin
      if (grant[unit]) granted = fifo_head[unit];
    end
    chosen = '0;
    if (sw_take) begin
      chosen.valid = 1'b1;
      chosen.kind  = sw_write ? OP_WRITE : OP_READ;
      chosen.entry = sw_entry;
    end else if (|grant) begin
      chosen.valid = 1'b1;
      chosen.kind  = OP_EVENT;
      chosen.entry = granted;
    end
  end

  // Advance the read, data, update and write stages
  op_t read_op;
  op_t data_op;
  op_t update_op;
  op_t write_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_op   <= '0;
      data_op   <= '0;
      update_op <= '0;
      write_op  <= '0;
    end else begin
      read_op   <= chosen;
      data_op   <= read_op;
      update_op <= data_op;
      write_op  <= update_op;
    end
  end

  // Form the table addresses
  logic [MAIN_AW-1:0] read_addr;
  logic [MAIN_AW-1:0] write_addr;

  assign read_addr  = MAIN_AW'({read_op.entry.row, read_op.entry.id[CNT_ID_W-1:0]});
  assign write_addr = MAIN_AW'({write_op.entry.row, write_op.entry.id[CNT_ID_W-1:0]});

  // Keep the LLID rows in single-port macros and the global row in a small one
  logic                       main_read;
  logic                       main_write;
  logic [        MAIN_AW-1:0] main_addr;
  logic [         HALF_W-1:0] main_rdata_low;
  logic [         HALF_W-1:0] main_rdata_high;
  logic                       global_read;
  logic                       global_write;
  logic [CNT_GLOBAL_ID_W-1:0] global_waddr;
  logic [     CNT_WORD_W-1:0] global_rdata;
  logic [     CNT_WORD_W-1:0] result_q;
  logic [     CNT_WORD_W-1:0] table_wdata;
  logic                       write_back;

  assign write_back = write_op.valid && (write_op.kind != OP_READ);
  assign main_read = read_op.valid && !read_op.entry.is_global;
  assign main_write = !init_done || (write_back && !write_op.entry.is_global);
  assign main_addr = init_done ? (main_read ? read_addr : write_addr) : init_addr;
  assign global_read = read_op.valid && read_op.entry.is_global;
  assign global_write = (!init_done && init_addr < MAIN_AW'(CNT_GLOBAL_IDS))
                        || (write_back && write_op.entry.is_global);
  assign global_waddr = init_done ? write_op.entry.id : CNT_GLOBAL_ID_W'(init_addr);
  assign table_wdata = init_done ? result_q : '0;

  gep_ram_sp #(
      .DEPTH(MAIN_DEPTH),
      .WIDTH(HALF_W)
  ) u_low (
      .clk  (clk),
      .en   (main_read || main_write),
      .we   (!main_read),
      .addr (main_addr),
      .wdata(table_wdata[HALF_W-1:0]),
      .rdata(main_rdata_low)
  );

  gep_ram_sp #(
      .DEPTH(MAIN_DEPTH),
      .WIDTH(HALF_W)
  ) u_high (
      .clk  (clk),
      .en   (main_read || main_write),
      .we   (!main_read),
      .addr (main_addr),
      .wdata(table_wdata[CNT_WORD_W-1:HALF_W]),
      .rdata(main_rdata_high)
  );

  gep_ram_1r1w #(
      .DEPTH(CNT_GLOBAL_IDS),
      .WIDTH(CNT_WORD_W)
  ) u_global (
      .clk  (clk),
      .re   (global_read),
      .raddr(read_op.entry.id),
      .rdata(global_rdata),
      .we   (global_write),
      .waddr(global_waddr),
      .wdata(table_wdata)
  );

  // Register the read word and find a match with the last operation
  logic [     CNT_WORD_W-1:0] word_q;
  logic                       last_valid;
  logic [          ROW_W-1:0] last_row;
  logic [CNT_GLOBAL_ID_W-1:0] last_id;
  logic                       forward;

  // The last operation's word is written after this one was read, so take
  // its result instead. Operations enter two cycles apart, so that result is
  // already in result_q when this word arrives, and the select stays out of
  // the adder's stage.
  assign forward = last_valid && (last_row == data_op.entry.row) && (last_id == data_op.entry.id);

  always_ff @(posedge clk) begin
    if (data_op.valid) begin
      if (forward) word_q <= result_q;
      else word_q <= data_op.entry.is_global ? global_rdata : {main_rdata_high, main_rdata_low};
    end
  end

  // Merge the newest value and update it
  logic [CNT_WORD_W-1:0] base;
  logic [CNT_EVENTS_W-1:0] events_next;
  logic [CNT_BYTES_W:0] bytes_sum;
  logic [CNT_WORD_W-1:0] result;
  logic events_wrap;
  logic bytes_wrap;

  assign base = word_q;
  assign events_next = base[CNT_EVENTS_W-1:0] + 1'b1;
  assign bytes_sum   = {1'b0, base[CNT_WORD_W-1:CNT_EVENTS_W]} + (CNT_BYTES_W + 1)'(update_op.entry.amount);
  assign events_wrap = (update_op.kind == OP_EVENT) && (&base[CNT_EVENTS_W-1:0]);
  assign bytes_wrap = (update_op.kind == OP_EVENT) && bytes_sum[CNT_BYTES_W];

  always_comb begin
    case (update_op.kind)
      OP_EVENT: result = {bytes_sum[CNT_BYTES_W-1:0], events_next};
      OP_WRITE: result = sw_wdata;
      default:  result = base;
    endcase
  end

  // Hold the result for the write and the next operation
  logic write_events_wrap;
  logic write_bytes_wrap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid        <= 1'b0;
      last_row          <= '0;
      last_id           <= '0;
      write_events_wrap <= 1'b0;
      write_bytes_wrap  <= 1'b0;
    end else begin
      write_events_wrap <= update_op.valid && events_wrap;
      write_bytes_wrap  <= update_op.valid && bytes_wrap;
      if (update_op.valid) begin
        last_valid <= 1'b1;
        last_row   <= update_op.entry.row;
        last_id    <= update_op.entry.id;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update_op.valid) result_q <= result;
    if (update_op.valid && (update_op.kind != OP_EVENT)) sw_rdata <= result;
  end

  // Answer the software access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_pending <= 1'b0;
      sw_ack     <= 1'b0;
      sw_err     <= 1'b0;
    end else begin
      sw_ack <= 1'b0;
      sw_err <= 1'b0;
      if (sw_start) sw_pending <= 1'b1;
      if (sw_request && !sw_in_range) begin
        sw_pending <= 1'b0;
        sw_ack     <= 1'b1;
        sw_err     <= 1'b1;
      end
      if (sw_take) sw_pending <= 1'b0;
      if (update_op.valid && (update_op.kind != OP_EVENT)) sw_ack <= 1'b1;
    end
  end

  // Post wraps to the overflow FIFO
  logic [LLID_W-1:0] write_llid;
  logic [OVF_W-1:0] ovf_entry;
  logic [OVF_W-1:0] ovf_rdata;
  logic ovf_full;
  logic ovf_empty;
  logic ovf_push;

  assign write_llid = write_op.entry.is_global ? LLID_BCAST : LLID_W'(write_op.entry.row);
  assign ovf_entry  = {write_bytes_wrap, write_events_wrap, write_op.entry.id, write_llid};
  assign ovf_push   = write_events_wrap || write_bytes_wrap;

  gep_fifo #(
      .WIDTH(OVF_W),
      .DEPTH(CNT_OVF_DEPTH)
  ) u_ovf_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (ovf_push && !ovf_full),
      .wdata(ovf_entry),
      .pop  (ovf_pop && !ovf_empty),
      .rdata(ovf_rdata),
      .empty(ovf_empty),
      .full (ovf_full),
      .count(ovf_level)
  );

  assign ovf_head = ovf_empty ? 32'd0 :
      {1'b1, 5'd0, ovf_rdata[OVF_W-1-:2], 2'd0, ovf_rdata[LLID_W+:CNT_GLOBAL_ID_W], 1'b0,
       ovf_rdata[LLID_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap <= 1'b0;
      lost <= 1'b0;
    end else begin
      wrap <= ovf_push && !ovf_full;
      lost <= ovf_push && ovf_full;
    end
  end

`ifndef SYNTHESIS
  initial
    assert (CFG.llids * CNT_IDS <= MAIN_DEPTH && MAIN_DEPTH % MACRO_WORDS == 0)
    else $error("counter table depth %0d does not fill whole macros", MAIN_DEPTH);
  initial
    assert (MAIN_WORDS >= CNT_GLOBAL_IDS && INDEX_LIMIT <= 32'hffff)
    else $error("init walk of %0d words cannot clear the global row", MAIN_WORDS);

  a_sw_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sw_start |-> !sw_pending);
  a_sw_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sw_start |-> ##[1:5] sw_ack);
  a_no_ops_during_init :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !init_done |-> !chosen.valid);
  a_one_op_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(grant));
  a_software_first :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sw_take |-> grant == '0);
  a_issue_on_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) chosen.valid |-> issue_slot);
  a_read_never_meets_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(main_read && write_back));
  a_global_read_never_meets_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(global_read && write_back));
  a_global_ids_in_global_row :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    chosen.valid && !(32'(chosen.entry.id) < CNT_IDS) |-> chosen.entry.is_global);
  a_forward_from_registered_result :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) data_op.valid |-> !update_op.valid);
  a_lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) |drop |=> evt_lost && lost_count != '0);
`endif

endmodule
