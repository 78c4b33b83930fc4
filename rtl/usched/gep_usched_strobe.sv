// Window-start strobe

module gep_usched_strobe
  import gep_pkg::*;
#(
    parameter int unsigned TARGET_W = 18
) (
    input logic                               clk,
    input logic                               rst_n,
    input gep_now_t                           now,
    input logic     [RATES-1:0][TARGET_W-1:0] target, // signed clocks ahead of A, per rate

    // Window starts in ring order from the shared start table
    output logic        rd_req,
    output logic [ 7:0] rd_slot,
    input  logic        rd_grant,
    input  logic [31:0] rd_data,   // rate in bit 31, A modulo 2^31 below
    input  logic [ 7:0] ring_tail,

    output logic      pulse,
    output gep_rate_e pulse_rate
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_AW = 2;
  localparam int unsigned START_W = TIME_W - 1;
  localparam int unsigned DIFF_W = 24;
  localparam int unsigned CYC_W = DIFF_W + 4;

  // Fetch window starts ahead of the strobe
  //
  // Reads are pipelined into a short queue, so a run of overdue windows is
  // fed from flops and never waits for the shared read port.
  logic [         7:0] next_slot;
  logic                fetch_wait;
  logic [QUEUE_AW:0]   queue_count;
  logic [QUEUE_AW-1:0] queue_rd;
  logic [QUEUE_AW-1:0] queue_wr;
  logic [        31:0] queue_word [QUEUE];
  logic                queue_pop;
  logic [ENTRIES-1:0]  entry_armed;
  logic [ENTRIES-1:0]  entry_fire;
  logic                fill_sel;
  logic                head_sel;
  logic                fire_any;

  assign rd_slot = next_slot;
  assign rd_req = (next_slot != ring_tail) &&
                  (queue_count + (QUEUE_AW + 1)'(fetch_wait) < (QUEUE_AW + 1)'(QUEUE));

  // Load the next entry from the queue when it is free or fires now
  assign queue_pop = (queue_count != '0) && (!entry_armed[fill_sel] || entry_fire[fill_sel]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_wait  <= 1'b0;
      next_slot   <= '0;
      queue_count <= '0;
      queue_rd    <= '0;
      queue_wr    <= '0;
      fill_sel    <= 1'b0;
      head_sel    <= 1'b0;
    end else begin
      fetch_wait <= rd_req && rd_grant;
      if (rd_req && rd_grant) next_slot <= next_slot + 1'b1;
      if (fetch_wait) queue_wr <= queue_wr + 1'b1;
      if (queue_pop) queue_rd <= queue_rd + 1'b1;
      queue_count <= queue_count + (QUEUE_AW + 1)'(fetch_wait) - (QUEUE_AW + 1)'(queue_pop);
      if (queue_pop) fill_sel <= !fill_sel;
      if (fire_any) head_sel <= !head_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_wait) queue_word[queue_wr] <= rd_data;
  end

  // Register the firing points with the pipeline allowance
  //
  // Fire three cycles early, because the count is two cycles old and the
  // pulse register adds one.
  logic signed [RATES-1:0][CYC_W-1:0] fire_at;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fire_at <= '0;
    else
      for (int rate = 0; rate < RATES; rate++) begin
        fire_at[rate] <= CYC_W'($signed(target[rate])) + CYC_W'(3);
      end
  end

  gep_phase_t diff_phase;

  always_ff @(posedge clk) begin
    diff_phase <= now.phase;
  end

  // Count clock cycles to each queued window start in two stages
  logic      [ENTRIES-1:0] entry_due;
  gep_rate_e [ENTRIES-1:0] entry_rate;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic                      fetch_land;
    logic                      fire;
    logic                      armed;
    logic        [START_W-1:0] start_time;
    gep_rate_e                 rate;
    logic                      diff_valid;
    logic        [START_W-1:0] diff_full;
    logic signed [ DIFF_W-1:0] diff_tq;
    logic                      cyc_valid;
    logic signed [  CYC_W-1:0] cycles;

    assign fetch_land = queue_pop && (fill_sel == entry[0]);
    assign fire = entry_due[entry] && (head_sel == entry[0]);
    assign entry_armed[entry] = armed;
    assign entry_fire[entry] = fire;
    assign entry_rate[entry] = rate;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed      <= 1'b0;
        diff_valid <= 1'b0;
        cyc_valid  <= 1'b0;
      end else begin
        if (fetch_land) armed <= 1'b1;
        else if (fire) armed <= 1'b0;
        diff_valid <= armed && !fire;
        cyc_valid  <= diff_valid && !fire;
      end
    end

    always_ff @(posedge clk) begin
      if (fetch_land) begin
        start_time <= queue_word[queue_rd][START_W-1:0];
        rate       <= gep_rate_e'(queue_word[queue_rd][START_W]);
      end
    end

    // Take the distance modulo 2^31, which the timeline never runs ahead by
    always_ff @(posedge clk) begin
      diff_full <= start_time - now.tq[START_W-1:0];
    end

    // Clamp the distance so that the times-five fits. The clamp sits in the
    // second stage to leave the first with the subtraction from local time only.
    always_comb begin
      if (!diff_full[START_W-1] && (diff_full[START_W-2:DIFF_W-1] != '0)) begin
        diff_tq = {1'b0, {(DIFF_W - 1) {1'b1}}};
      end else if (diff_full[START_W-1] && (diff_full[START_W-2:DIFF_W-1] != '1)) begin
        diff_tq = {1'b1, {(DIFF_W - 1) {1'b0}}};
      end else begin
        diff_tq = diff_full[DIFF_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      cycles <= (CYC_W'(diff_tq) <<< 2) + CYC_W'(diff_tq) - CYC_W'(diff_phase);
    end

    assign entry_due[entry] = cyc_valid && (cycles <= $signed(fire_at[rate]));
  end

  // Pulse for the oldest window only, so pulses keep ring order
  assign fire_any = entry_due[head_sel];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse      <= 1'b0;
      pulse_rate <= RATE_10G;
    end else begin
      pulse <= fire_any;
      if (fire_any) pulse_rate <= entry_rate[head_sel];
    end
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    queue_pop |-> !entry_armed[fill_sel] || entry_fire[fill_sel]);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fetch_wait |-> queue_count < (QUEUE_AW + 1)'(QUEUE) || queue_pop);

  a_fire_armed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fire_any |-> entry_armed[head_sel]);
`endif

endmodule
