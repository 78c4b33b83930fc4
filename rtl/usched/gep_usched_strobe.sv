// Burst-start strobe

module gep_usched_strobe
  import gep_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input gep_now_t now,
    input gep_len_t burst_lead, // clock cycles

    // Window starts in ring order
    input logic            wr_valid,
    input logic      [7:0] wr_slot,
    input gep_time_t       wr_time,
    input logic      [7:0] ring_tail,

    output logic burst_start
);

  localparam int unsigned DIFF_W = 24;
  localparam int unsigned CYC_W = DIFF_W + 4;

  // Keep window starts by ring slot
  logic      [7:0] next_slot;
  logic            rd_en;
  gep_time_t       rd_time;

  gep_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(TIME_W),
      .MACRO(1'b1)
  ) u_start_ram (
      .clk  (clk),
      .re   (rd_en),
      .raddr(next_slot),
      .rdata(rd_time),
      .we   (wr_valid),
      .waddr(wr_slot),
      .wdata(wr_time)
  );

  // Fetch the next window start
  logic      fetch_wait;
  logic      fetch_land;
  logic      armed;
  gep_time_t start_time;
  logic      fire;

  assign rd_en = !armed && !fetch_wait && !fetch_land && (next_slot != ring_tail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_wait <= 1'b0;
      fetch_land <= 1'b0;
      armed      <= 1'b0;
      next_slot  <= '0;
    end else begin
      fetch_wait <= rd_en;
      fetch_land <= fetch_wait;
      if (fetch_land) armed <= 1'b1;
      else if (fire) armed <= 1'b0;
      if (fire) next_slot <= next_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_wait) start_time <= rd_time;
  end

  // Count clock cycles to the window start in two stages
  logic                     diff_valid;
  gep_time_t                diff_full;
  logic signed [DIFF_W-1:0] diff_tq;
  gep_phase_t               diff_phase;
  logic                     cyc_valid;
  logic signed [ CYC_W-1:0] cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid <= 1'b0;
      cyc_valid  <= 1'b0;
    end else begin
      diff_valid <= armed && !fire;
      cyc_valid  <= diff_valid && !fire;
    end
  end

  always_ff @(posedge clk) begin
    diff_full  <= start_time - now.tq;
    diff_phase <= now.phase;
  end

  // Clamp the distance so that the times-five fits. The clamp sits in the
  // second stage to leave the first with the subtraction from local time only.
  always_comb begin
    if (!diff_full[TIME_W-1] && (diff_full[TIME_W-2:DIFF_W-1] != '0)) begin
      diff_tq = {1'b0, {(DIFF_W - 1) {1'b1}}};
    end else if (diff_full[TIME_W-1] && (diff_full[TIME_W-2:DIFF_W-1] != '1)) begin
      diff_tq = {1'b1, {(DIFF_W - 1) {1'b0}}};
    end else begin
      diff_tq = diff_full[DIFF_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    cycles <= (CYC_W'(diff_tq) <<< 2) + CYC_W'(diff_tq) - CYC_W'(diff_phase);
  end

  // Fire three cycles early, because the count is two cycles old and the
  // strobe register adds one.
  logic signed [CYC_W-1:0] fire_at;

  assign fire_at = CYC_W'(burst_lead) + CYC_W'(3);
  assign fire = cyc_valid && (cycles <= fire_at);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) burst_start <= 1'b0;
    else burst_start <= fire;
  end

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_strobe_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) burst_start |=> !burst_start);
`endif

endmodule
