// MPCP local time

module gep_mpcp_time
  import gep_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  gep_time_set_t time_set,
    output gep_now_t      now,
    output logic          now_loaded,  // now holds a loaded value, not a count
    output logic          tq_tick      // phase 4, tq moves on next cycle
);

  localparam gep_phase_t LastPhase = gep_phase_t'(CLOCKS_PER_TQ - 1);

  assign tq_tick = (now.phase == LastPhase);

  // Flag the cycle after a load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_loaded <= 1'b0;
    end else begin
      now_loaded <= time_set.valid;
    end
  end

  // Count phase and TQ, or load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else if (time_set.valid) begin
      now.tq    <= time_set.tq;
      now.phase <= (time_set.phase > LastPhase) ? '0 : time_set.phase;
    end else if (tq_tick) begin
      now.tq    <= now.tq + 1'b1;
      now.phase <= '0;
    end else begin
      now.phase <= now.phase + 1'b1;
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

  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) now.phase <= LastPhase);
  a_tq_step :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !time_set.valid && tq_tick |=> now.tq == $past(
      now.tq
  ) + 1 && now.phase == '0);
`endif

endmodule
