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
    output logic                           lost
);

  localparam int unsigned ROWS = CFG.llids + 1;
  localparam int unsigned ROW_W = gep_clog2(ROWS);
  localparam int unsigned DEPTH = ROWS * CNT_IDS;
  localparam int unsigned ADDR_W = ROW_W + CNT_ID_W;
  localparam int unsigned OVF_W = 2 + CNT_ID_W + LLID_W;
  localparam logic [ROW_W-1:0] GLOBAL_ROW = ROW_W'(CFG.llids);

  typedef enum logic [1:0] {
    OP_EVENT,
    OP_READ,
    OP_WRITE
  } op_kind_e;

  typedef struct packed {
    logic [ROW_W-1:0]    row;
    logic [CNT_ID_W-1:0] id;
    gep_len_t            amount;
  } entry_t;

  typedef struct packed {
    logic              valid;
    op_kind_e          kind;
    logic [ADDR_W-1:0] addr;
    gep_len_t          amount;
  } stage_t;

  // Clear the table after reset
  logic [ADDR_W-1:0] init_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_addr <= init_addr + 1'b1;
      if (init_addr == ADDR_W'(DEPTH - 1)) init_done <= 1'b1;
    end
  end

  // Queue the events of each unit
  logic   [CFG_UNITS-1:0] fifo_valid;
  entry_t [CFG_UNITS-1:0] fifo_head;
  logic   [CFG_UNITS-1:0] fifo_pop;

  for (genvar unit = 0; unit < CFG_UNITS; unit++) begin : g_unit
    if (unit_present(CFG.variant, 4'(unit))) begin : g_fifo
      cnt_evt_t                            source;
      entry_t                              entry;
      logic                                empty;
      logic                                unused_full;
      logic     [$clog2(CNT_FIFO_DEPTH):0] unused_count;

      assign source = (unit == GEP_U_HOST) ? host_evt : cnt_evt[unit];

      // Map the LLID to its row
      always_comb begin
        entry.row    = (32'(source.llid) < CFG.llids) ? ROW_W'(source.llid) : GLOBAL_ROW;
        entry.id     = CNT_ID_W'(source.id);
        entry.amount = source.amount;
      end

      gep_host_fifo #(
          .WIDTH($bits(entry_t)),
          .DEPTH(CNT_FIFO_DEPTH)
      ) u_fifo (
          .clk  (clk),
          .rst_n(rst_n),
          .push (source.valid && init_done),
          .wdata(entry),
          .pop  (fifo_pop[unit]),
          .rdata(fifo_head[unit]),
          .empty(empty),
          .full (unused_full),
          .count(unused_count)
      );

      assign fifo_valid[unit] = !empty;

`ifndef SYNTHESIS
      a_id_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          source.valid |-> 32'(source.id) < CNT_IDS);
`endif
    end else begin : g_absent
      assign fifo_valid[unit] = 1'b0;
      assign fifo_head[unit]  = '0;
    end
  end

  // Take software requests ahead of events
  logic sw_pending;
  logic sw_take;
  logic sw_in_range;

  assign sw_in_range = (32'(sw_index) < DEPTH);
  assign sw_take     = sw_pending && sw_in_range;

  // Pick one event per cycle
  logic [CFG_UNITS-1:0] grant;
  logic [CFG_UNITS-1:0] last_grant;
  logic                 arb_enable;

  assign arb_enable = init_done && !sw_take;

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
  stage_t chosen;
  stage_t s1;
  entry_t granted;

  always_comb begin
    granted = '0;
    for (int unit = 0; unit < CFG_UNITS; unit++) begin
      if (grant[unit]) granted = fifo_head[unit];
    end
    chosen = '0;
    if (sw_take) begin
      chosen.valid = 1'b1;
      chosen.kind  = sw_write ? OP_WRITE : OP_READ;
      chosen.addr  = ADDR_W'(sw_index);
    end else if (|grant) begin
      chosen.valid  = 1'b1;
      chosen.kind   = OP_EVENT;
      chosen.addr   = {granted.row, granted.id};
      chosen.amount = granted.amount;
    end
  end

  // Follow the table read
  stage_t s2;
  stage_t s3;
  logic s3_write;
  logic s4_write;
  logic [ADDR_W-1:0] s4_addr;
  logic [CNT_WORD_W-1:0] s4_data;
  logic [CNT_WORD_W-1:0] s3_rdata;
  logic [CNT_WORD_W-1:0] ram_rdata;
  logic hist1_write;
  logic [ADDR_W-1:0] hist1_addr;
  logic [CNT_WORD_W-1:0] hist1_data;
  logic [CNT_WORD_W-1:0] hist2_data;
  logic [2:0] s3_match;
  logic [2:0] s2_match;

  assign s3_write = s3.valid && (s3.kind != OP_READ);

  // Compare against the writes that the stage-1 read could not see
  assign s2_match[0] = s3_write && (s3.addr == s2.addr);
  assign s2_match[1] = s4_write && (s4_addr == s2.addr);
  assign s2_match[2] = hist1_write && (hist1_addr == s2.addr);

  // Merge the newest value and update it
  logic [CNT_WORD_W-1:0] base;
  logic [CNT_EVENTS_W-1:0] events_next;
  logic [CNT_BYTES_W:0] bytes_sum;
  logic [CNT_WORD_W-1:0] result;
  logic events_wrap;
  logic bytes_wrap;

  always_comb begin
    if (s3_match[0]) base = s4_data;
    else if (s3_match[1]) base = hist1_data;
    else if (s3_match[2]) base = hist2_data;
    else base = s3_rdata;
  end

  assign events_next = base[CNT_EVENTS_W-1:0] + 1'b1;
  assign bytes_sum   = {1'b0, base[CNT_WORD_W-1:CNT_EVENTS_W]} + (CNT_BYTES_W + 1)'(s3.amount);
  assign events_wrap = (s3.kind == OP_EVENT) && (&base[CNT_EVENTS_W-1:0]);
  assign bytes_wrap  = (s3.kind == OP_EVENT) && bytes_sum[CNT_BYTES_W];

  always_comb begin
    case (s3.kind)
      OP_EVENT: result = {bytes_sum[CNT_BYTES_W-1:0], events_next};
      OP_WRITE: result = sw_wdata;
      default:  result = base;
    endcase
  end

  // Advance the pipeline
  logic s4_valid;
  logic s4_events_wrap;
  logic s4_bytes_wrap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1             <= '0;
      s2             <= '0;
      s3             <= '0;
      s3_match       <= '0;
      s4_valid       <= 1'b0;
      s4_write       <= 1'b0;
      s4_events_wrap <= 1'b0;
      s4_bytes_wrap  <= 1'b0;
      s4_addr        <= '0;
      hist1_write    <= 1'b0;
      hist1_addr     <= '0;
      sw_pending     <= 1'b0;
      sw_ack         <= 1'b0;
      sw_err         <= 1'b0;
    end else begin
      s1             <= chosen;
      s2             <= s1;
      s3             <= s2;
      s3_match       <= s2.valid ? s2_match : 3'b000;

      s4_valid       <= s3.valid;
      s4_write       <= s3_write;
      s4_events_wrap <= s3.valid && events_wrap;
      s4_bytes_wrap  <= s3.valid && bytes_wrap;
      s4_addr        <= s3.addr;

      hist1_write    <= s4_write;
      hist1_addr     <= s4_addr;

      // Accept and answer the software access
      sw_ack         <= 1'b0;
      sw_err         <= 1'b0;
      if (sw_start) sw_pending <= 1'b1;
      if (sw_pending && !sw_in_range) begin
        sw_pending <= 1'b0;
        sw_ack     <= 1'b1;
        sw_err     <= 1'b1;
      end
      if (sw_take) sw_pending <= 1'b0;
      if (s3.valid && (s3.kind != OP_EVENT)) sw_ack <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    s3_rdata   <= ram_rdata;
    s4_data    <= result;
    hist1_data <= s4_data;
    hist2_data <= hist1_data;
    if (s3.valid && (s3.kind != OP_EVENT)) sw_rdata <= result;
  end

  // Keep the counters, written by this pipeline and the initialiser only
  gep_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CNT_WORD_W)
  ) u_table (
      .clk  (clk),
      .re   (s1.valid),
      .raddr(s1.addr),
      .rdata(ram_rdata),
      .we   (!init_done || s4_write),
      .waddr(init_done ? s4_addr : init_addr),
      .wdata(init_done ? s4_data : '0)
  );

  // Post wraps to the overflow FIFO
  logic [ROW_W-1:0] s4_row;
  logic [LLID_W-1:0] s4_llid;
  logic [OVF_W-1:0] ovf_entry;
  logic [OVF_W-1:0] ovf_rdata;
  logic ovf_full;
  logic ovf_empty;
  logic ovf_push;

  assign s4_row    = s4_addr[ADDR_W-1:CNT_ID_W];
  assign s4_llid   = (s4_row == GLOBAL_ROW) ? LLID_BCAST : LLID_W'(s4_row);
  assign ovf_entry = {s4_bytes_wrap, s4_events_wrap, s4_addr[CNT_ID_W-1:0], s4_llid};
  assign ovf_push  = s4_valid && (s4_events_wrap || s4_bytes_wrap);

  gep_host_fifo #(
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
      {1'b1, 5'd0, ovf_rdata[OVF_W-1-:2], 3'd0, ovf_rdata[LLID_W+:CNT_ID_W], 1'b0,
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
  a_sw_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) sw_start |-> !sw_pending);
  a_no_ops_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !chosen.valid);
  a_one_op_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_software_waits_for_events :
  assert property (@(posedge clk) disable iff (!rst_n) sw_take |-> grant == '0);
`endif

endmodule
