// Downstream scheduler service pipeline

module gep_dss_svc
  import gep_pkg::*;
  import gep_dss_pkg::*;
#(
    parameter int unsigned ENTRIES = 512,
    parameter int unsigned IDX_W   = 10
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] now_tq,
    input  logic        now_loaded,
    output logic        init_done,

    // Visit start: refill, add the quantum
    input  logic                 start_req,
    input  logic     [IDX_W-1:0] start_idx,
    input  logic                 start_owner,
    output logic                 start_grant,
    output logic                 res_valid,
    output logic                 res_owner,
    output logic     [IDX_W-1:0] res_idx,
    output svc_t                 res_state,
    output shaping_t             res_shaping,

    // Visit end write-back
    input  logic             end_req,
    input  logic [IDX_W-1:0] end_idx,
    input  svc_t             end_state,
    output logic             end_grant,

    // Refresh sweep
    input  logic             sweep_req,
    input  logic [IDX_W-1:0] sweep_idx,
    output logic             sweep_grant,

    // Software access
    input  logic                 cfg_rd_req,
    input  logic                 cfg_rd_shaping,
    input  logic     [IDX_W-1:0] cfg_rd_idx,
    output logic                 cfg_rd_grant,
    output logic                 cfg_rd_valid,
    output logic     [    127:0] cfg_rd_data,
    input  logic                 cfg_wr,
    input  logic     [IDX_W-1:0] cfg_wr_idx,
    input  shaping_t             cfg_wr_data
);

  typedef enum logic [2:0] {
    SV_NONE,
    SV_START,
    SV_END,
    SV_SWEEP,
    SV_CFG
  } svc_op_e;

  typedef struct packed {
    svc_op_e          kind;
    logic [IDX_W-1:0] idx;
    logic             owner;
    logic             shaping;
  } svc_op_t;

  localparam int unsigned STAGES = 6;
  localparam int unsigned TABLE_AW = $clog2(ENTRIES);

  // Keep the entry just past the tables, where the index reaches it, in registers
  localparam bit BCAST_ENTRY = (ENTRIES < 2 ** IDX_W);
  localparam int unsigned LAST_ENTRY = BCAST_ENTRY ? ENTRIES : ENTRIES - 1;

  function automatic logic in_registers(logic [IDX_W-1:0] idx);
    return BCAST_ENTRY && (32'(idx) == ENTRIES);
  endfunction

  // Pick one operation a cycle
  svc_op_t sel;
  svc_op_t op[1:STAGES];
  logic    init_busy;
  logic [IDX_W-1:0] init_index;

  // Hold a read while a write to its entry is in the pipeline
  function automatic logic pending_write(logic [IDX_W-1:0] idx, svc_op_e kind,
                                         logic [IDX_W-1:0] stage_idx);
    return ((kind == SV_END) || (kind == SV_SWEEP)) && (stage_idx == idx);
  endfunction

  logic start_blocked;
  logic sweep_blocked;
  logic cfg_blocked;

  always_comb begin
    start_blocked = 1'b0;
    sweep_blocked = 1'b0;
    cfg_blocked   = 1'b0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      start_blocked |= pending_write(start_idx, op[stage].kind, op[stage].idx);
      sweep_blocked |= pending_write(sweep_idx, op[stage].kind, op[stage].idx);
      cfg_blocked |= pending_write(cfg_rd_idx, op[stage].kind, op[stage].idx);
    end
  end

  always_comb begin
    sel          = '0;
    start_grant  = 1'b0;
    end_grant    = 1'b0;
    sweep_grant  = 1'b0;
    cfg_rd_grant = 1'b0;
    if (init_busy) begin
      sel = '0;
    end else if (end_req) begin
      end_grant = 1'b1;
      sel       = '{kind: SV_END, idx: end_idx, owner: 1'b0, shaping: 1'b0};
    end else if (cfg_wr) begin
      // Leave the single shaping port to a software write for one cycle
      sel = '0;
    end else if (start_req && !start_blocked) begin
      start_grant = 1'b1;
      sel         = '{kind: SV_START, idx: start_idx, owner: start_owner, shaping: 1'b0};
    end else if (cfg_rd_req && !cfg_blocked) begin
      cfg_rd_grant = 1'b1;
      sel          = '{kind: SV_CFG, idx: cfg_rd_idx, owner: 1'b0, shaping: cfg_rd_shaping};
    end else if (sweep_req && !sweep_blocked) begin
      sweep_grant = 1'b1;
      sel         = '{kind: SV_SWEEP, idx: sweep_idx, owner: 1'b0, shaping: 1'b0};
    end
  end

  // Service and shaping tables, with the broadcast entry beside them

  svc_t                 svc_rdata;
  shaping_t             shp_rdata;
  logic                 svc_we;
  logic     [IDX_W-1:0] svc_waddr;
  svc_t                 svc_wdata;
  logic                 shp_we;
  logic     [IDX_W-1:0] shp_waddr;
  shaping_t             shp_wdata;
  logic                 table_re;
  logic                 shp_table_re;
  logic                 shp_table_we;
  svc_t                 bcast_svc;
  shaping_t             bcast_shaping;

  assign table_re = (sel.kind != SV_NONE) && !in_registers(sel.idx);

  // Read the shaping parameters for every operation but a write-back, which needs none
  assign shp_table_re = table_re && (sel.kind != SV_END);
  assign shp_table_we = shp_we && !in_registers(shp_waddr);

  gep_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(svc_t))
  ) u_service (
      .clk  (clk),
      .re   (table_re),
      .raddr(sel.idx[TABLE_AW-1:0]),
      .rdata(svc_rdata),
      .we   (svc_we && !in_registers(svc_waddr)),
      .waddr(svc_waddr[TABLE_AW-1:0]),
      .wdata(svc_wdata)
  );

  gep_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(shaping_t))
  ) u_shaping (
      .clk  (clk),
      .en   (shp_table_re || shp_table_we),
      .we   (shp_table_we),
      .addr (shp_table_we ? shp_waddr[TABLE_AW-1:0] : sel.idx[TABLE_AW-1:0]),
      .wdata(shp_wdata),
      .rdata(shp_rdata)
  );

  // Write the broadcast entry with the tables' write ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_svc     <= '0;
      bcast_shaping <= SHAPING_RESET;
    end else begin
      if (svc_we && in_registers(svc_waddr)) bcast_svc <= svc_wdata;
      if (shp_we && in_registers(shp_waddr)) bcast_shaping <= shp_wdata;
    end
  end

  // Stage data
  svc_t                        state2;
  shaping_t                    shaping2;
  svc_t                        end_state1;

  // Stage 3
  svc_t                        state3;
  shaping_t                    shaping3;
  logic        [ELAPSED_W-1:0] elapsed3;
  logic                        full3;

  // Stage 4
  svc_t                        state4;
  shaping_t                    shaping4;
  logic        [         27:0] part_low4;
  logic        [         27:0] part_high4;
  logic                        full4;

  // Stage 5
  svc_t                        state5;
  shaping_t                    shaping5;
  logic signed [         41:0] sum5;
  logic signed [         41:0] bucket5;
  logic                        full5;

  // Stage 6
  svc_t                        state6;
  shaping_t                    shaping6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= STAGES; stage++) op[stage] <= '0;
    end else begin
      op[1] <= sel;
      for (int stage = 2; stage <= STAGES; stage++) op[stage] <= op[stage-1];
    end
  end

  // Register the local time, because its subtract does not fit behind the port's input delay
  logic [31:0] now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_tq;
  end

  // Keep the time of the last load of local time
  logic [31:0] load_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_time <= '0;
    else if (init_busy || now_loaded) load_time <= now_tq;
  end

  // Compute the elapsed time and the new deficit. A stamp ahead of local time was written before a
  // load backwards, so count the time since that load, which is never more than the true time.
  logic [31:0] since_stamp2;
  logic [31:0] since_load2;
  logic [31:0] elapsed2;
  logic signed [DEFICIT_W-1:0] deficit2;

  assign since_stamp2 = now_q - state2.last;
  assign since_load2 = now_q - load_time;
  assign elapsed2 = since_stamp2[31] ? since_load2 : since_stamp2;
  assign deficit2 = ((state2.deficit > 0) ? '0 : state2.deficit) + visit_quantum(shaping2.quantum);

  // Read the broadcast entry a cycle after its address, where the tables return theirs
  svc_t     state1;
  shaping_t shaping1;

  assign state1   = in_registers(op[1].idx) ? bcast_svc : svc_rdata;
  assign shaping1 = in_registers(op[1].idx) ? bcast_shaping : shp_rdata;

  always_ff @(posedge clk) begin
    end_state1 <= end_state;
    state2     <= (op[1].kind == SV_END) ? end_state1 : state1;
    shaping2   <= shaping1;

    // Clamp the elapsed time
    state3     <= state2;
    shaping3   <= shaping2;
    full3      <= !elapsed2[31] && (elapsed2[31:ELAPSED_W] != '0);
    elapsed3   <= elapsed2[31] ? '0 : elapsed2[ELAPSED_W-1:0];
    if (op[2].kind == SV_START || op[2].kind == SV_SWEEP) begin
      state3.last <= now_q;
      if (op[2].kind == SV_START) state3.deficit <= deficit2;
    end

    // Multiply rate by elapsed time, in two halves
    state4     <= state3;
    shaping4   <= shaping3;
    full4      <= full3;
    part_low4  <= elapsed3[11:0] * shaping3.rate;
    part_high4 <= elapsed3[23:12] * shaping3.rate;

    // Add the refill
    state5     <= state4;
    shaping5   <= shaping4;
    full5      <= full4;
    sum5       <= 42'(signed'(state4.tokens)) + 42'(part_low4) + (42'(part_high4) << 12);

    // Cap at the bucket
    state6     <= state5;
    shaping6   <= shaping5;
    if ((op[5].kind == SV_START || op[5].kind == SV_SWEEP) && shaping5.rate != '0) begin
      if (full5 || sum5 > bucket5) state6.tokens <= TOKENS_W'({shaping5.bucket, 10'b0});
      else state6.tokens <= TOKENS_W'(sum5);
    end
  end

  assign bucket5      = signed'(42'({shaping5.bucket, 10'b0}));

  // Return results and write back
  assign res_valid    = (op[STAGES].kind == SV_START);
  assign res_owner    = op[STAGES].owner;
  assign res_idx      = op[STAGES].idx;
  assign res_state    = state6;
  assign res_shaping  = shaping6;

  assign cfg_rd_valid = (op[STAGES].kind == SV_CFG);
  assign cfg_rd_data  = op[STAGES].shaping ? 128'(shaping6) : 128'(state6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      init_index <= '0;
      init_done  <= 1'b0;
    end else if (init_busy) begin
      init_index <= init_index + 1'b1;
      if (32'(init_index) == LAST_ENTRY) begin
        init_busy <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  assign svc_we    = init_busy || (op[STAGES].kind == SV_END) || (op[STAGES].kind == SV_SWEEP);
  assign svc_waddr = init_busy ? init_index : op[STAGES].idx;
  assign svc_wdata = init_busy ? '{last: now_tq, tokens: '0, deficit: '0} : state6;
  assign shp_we    = init_busy || cfg_wr;
  assign shp_waddr = init_busy ? init_index : cfg_wr_idx;
  assign shp_wdata = init_busy ? SHAPING_RESET : cfg_wr_data;

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  // Check that reads never pass a write to the same entry
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) start_grant |-> !start_blocked);
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) sweep_grant |-> !sweep_blocked);

  // Check that software writes only after the walk
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) cfg_wr |-> !init_busy);

  // Check that no read of an entry is granted while a write-back to it is in flight
  for (genvar back = 1; back <= STAGES; back++) begin : g_read_after_write
    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        start_grant || sweep_grant || cfg_rd_grant |-> !($past(
        end_grant || sweep_grant, back
    ) && ($past(
        sel.idx, back
    ) == sel.idx)));
  end

  // Check that a visit's write-back lands with the state it was given
  a_end_lands :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      end_grant |-> ##STAGES svc_we && (svc_waddr == $past(
      end_idx, STAGES
  )) && (svc_wdata == $past(
      end_state, STAGES
  )));

  // Check that a sweep lands, and that nothing wrote its entry since its read
  a_sweep_lands :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      sweep_grant |-> ##STAGES svc_we && (svc_waddr == $past(
      sweep_idx, STAGES
  )));

  for (genvar back = 1; back < STAGES; back++) begin : g_sweep_unbroken
    a_sweep_unbroken :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) op[STAGES].kind == SV_SWEEP |-> !($past(
        svc_we, back
    ) && ($past(
        svc_waddr, back
    ) == op[STAGES].idx)));
  end

  // Check that only software writes shaping parameters after the walk
  a_shaping_software_only :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      shp_we && !init_busy |-> cfg_wr && (shp_waddr == cfg_wr_idx) && (shp_wdata == cfg_wr_data));

  // Check that a shaping read never meets a write on the single port
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(shp_table_re && shp_we));

  // Check that tokens never exceed the bucket after a refill
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      res_valid && res_shaping.rate != '0 |-> res_state.tokens <= signed'(TOKENS_W'({res_shaping.bucket, 10'b0})));
`endif

endmodule
