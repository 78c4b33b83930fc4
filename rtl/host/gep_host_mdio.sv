// Clause 45 MDIO master

module gep_host_mdio
  import gep_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    go,
    input  logic [             1:0] op,
    input  logic [             4:0] prtad,
    input  logic [             4:0] devad,
    input  logic [            15:0] wdata,
    input  logic [MDC_PERIOD_W-1:0] period,
    output logic                    busy,
    output logic [            15:0] rdata,
    output logic                    done,

    output logic mdc,
    input  logic mdio_i,
    output logic mdio_o,
    output logic mdio_oe
);

  localparam int unsigned FRAME_BITS = 64;
  localparam logic [5:0] TA_BIT = 6'd46;
  localparam logic [5:0] DATA_BIT = 6'd48;
  localparam logic [5:0] LAST_BIT = 6'd63;

  logic [  FRAME_BITS-1:0] shift;
  logic [             5:0] bit_index;
  logic [MDC_PERIOD_W-1:0] phase;
  logic [MDC_PERIOD_W-1:0] frame_period;
  logic [MDC_PERIOD_W-1:0] low_length;
  logic                    is_read;
  logic                    mdio_sync;
  logic                    bit_end;

  gep_sync #(
      .WIDTH(1)
  ) u_mdio_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (mdio_i),
      .q    (mdio_sync)
  );

  assign low_length = frame_period >> 1;
  assign bit_end    = (phase == frame_period - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      done         <= 1'b0;
      shift        <= '0;
      bit_index    <= '0;
      phase        <= '0;
      frame_period <= MDC_MIN_PERIOD;
      is_read      <= 1'b0;
      rdata        <= '0;
      mdc          <= 1'b0;
      mdio_o       <= 1'b0;
      mdio_oe      <= 1'b0;
    end else begin
      done <= 1'b0;
      if (!busy) begin
        mdc     <= 1'b0;
        mdio_oe <= 1'b0;

        // Load preamble, ST, OP, PRTAD, DEVAD, turnaround and data
        if (go) begin
          busy         <= 1'b1;
          shift        <= {32'hffff_ffff, 2'b00, op, prtad, devad, 2'b10, wdata};
          bit_index    <= '0;
          phase        <= '0;
          frame_period <= (period < MDC_MIN_PERIOD) ? MDC_MIN_PERIOD : period;
          is_read      <= op[1];
        end
      end else begin
        // Drive each bit from the falling edge of MDC
        mdc <= (phase >= low_length);
        if (phase == '0) begin
          mdio_o  <= shift[FRAME_BITS-1];
          mdio_oe <= !(is_read && bit_index >= TA_BIT);
        end

        // Sample read data in the last cycle before MDC rises
        if (phase == low_length && is_read && bit_index >= DATA_BIT) begin
          rdata <= {rdata[14:0], mdio_sync};
        end

        phase <= bit_end ? '0 : phase + 1'b1;
        if (bit_end) begin
          shift     <= shift << 1;
          bit_index <= bit_index + 1'b1;
          if (bit_index == LAST_BIT) begin
            busy <= 1'b0;
            done <= 1'b1;
          end
        end
      end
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

  a_period_clamped :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) busy |-> frame_period >= MDC_MIN_PERIOD);
  a_go_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) go |-> !busy);
  a_idle_released :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !busy && !$past(
      busy
  ) |-> !mdio_oe);
`endif

endmodule
