// ONU transmit delay line and data detector

module gep_ogate_delay
  import gep_pkg::*;
#(
    parameter int unsigned MAX_DELAY = 160
) (
    input logic clk,
    input logic rst_n,

    input logic [7:0] delay,
    input logic [7:0] idle_run,

    input  gep_xgmii_t rs_tx,
    output gep_xgmii_t xgmii_tx,
    output logic       detect
);

  localparam int unsigned LINE_DEPTH = 256;
  localparam int unsigned LINE_AW = 8;
  localparam int unsigned WORD_W = $bits(gep_xgmii_t);
  localparam int unsigned QUIET_W = 10;
  localparam int unsigned RAM_MIN_DELAY = 3;

  // Write every word into the line

  logic       [LINE_AW-1:0] write_ptr;
  logic       [LINE_AW-1:0] read_ptr;
  gep_xgmii_t               ram_rdata;
  gep_xgmii_t               ram_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_ptr <= '0;
    else write_ptr <= write_ptr + 1'b1;
  end

  // Read two clocks ahead of the output to cover the RAM and its register
  assign read_ptr = write_ptr + LINE_AW'(2) - delay;

  gep_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(WORD_W),
      .MACRO(1'b0)
  ) u_line (
      .clk  (clk),
      .re   (1'b1),
      .raddr(read_ptr),
      .rdata(ram_rdata),
      .we   (1'b1),
      .waddr(write_ptr),
      .wdata(rs_tx)
  );

  always_ff @(posedge clk) begin
    ram_word <= ram_rdata;
  end

  // Short delays in flops

  gep_xgmii_t stage1;
  gep_xgmii_t stage2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1 <= XGMII_IDLE_WORD;
      stage2 <= XGMII_IDLE_WORD;
    end else begin
      stage1 <= rs_tx;
      stage2 <= stage1;
    end
  end

  // Pass only words that entered at the current length

  logic [7:0] delay_q;
  logic [7:0] filled;
  logic       line_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
      filled  <= '0;
    end else begin
      delay_q <= delay;
      if (delay != delay_q) filled <= 8'd1;
      else if (filled != 8'hff) filled <= filled + 1'b1;
    end
  end

  assign line_valid = (delay != delay_q) ? (delay == 8'd0) : (filled >= delay);

  always_comb begin
    if (!line_valid) xgmii_tx = XGMII_IDLE_WORD;
    else if (delay == 8'd0) xgmii_tx = rs_tx;
    else if (delay == 8'd1) xgmii_tx = stage1;
    else if (delay == 8'd2) xgmii_tx = stage2;
    else xgmii_tx = ram_word;
  end

  // Count clocks since the last non-idle word entered

  logic               busy_word;
  logic [QUIET_W-1:0] quiet;

  assign busy_word = rs_tx != XGMII_IDLE_WORD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= '1;
    else if (busy_word) quiet <= '0;
    else if (quiet != '1) quiet <= quiet + 1'b1;
  end

  // Light the laser for the word entering now and for the idle run after it leaves
  assign detect = busy_word ||
                  (((QUIET_W + 1)'(quiet) + (QUIET_W + 1)'(2)) <=
                   ((QUIET_W + 1)'(delay) + (QUIET_W + 1)'(idle_run)));

`ifndef SYNTHESIS
  // Check from the first reset on
  bit checks_on;

  gep_checks_on u_checks_on (
      .clk  (clk),
      .rst_n(rst_n),
      .on   (checks_on)
  );

  a_delay_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) delay <= 8'(MAX_DELAY));

  a_ram_path_long_enough :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    line_valid && (delay >= 8'(RAM_MIN_DELAY)) |-> (write_ptr - read_ptr) >= LINE_AW'(1));
`endif

endmodule
