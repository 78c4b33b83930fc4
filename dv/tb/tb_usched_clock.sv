// Testbench local time

module tb_usched_clock
  import gep_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          hold,
    input  logic          load_valid,
    input  gep_time_t     load_tq,
    input  gep_phase_t    load_phase,
    input  gep_time_set_t set,
    output gep_now_t      now,
    output logic          loaded
);

  // Flag the first clock of a loaded time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded <= 1'b0;
    else loaded <= load_valid || set.valid;
  end

  // Count TQ of five clocks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else if (load_valid) begin
      now.tq    <= load_tq;
      now.phase <= load_phase;
    end else if (set.valid) begin
      now.tq    <= set.tq;
      now.phase <= set.phase;
    end else if (hold) begin
      now <= now;
    end else if (now.phase == 3'd4) begin
      now.tq    <= now.tq + 1'b1;
      now.phase <= '0;
    end else begin
      now.phase <= now.phase + 1'b1;
    end
  end

endmodule
