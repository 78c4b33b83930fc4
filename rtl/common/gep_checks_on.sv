// Assertion enable

`ifndef SYNTHESIS

// Simulation only. Flops start random, so a unit's assertions are enabled
// from the first clock edge that sees its reset asserted.
module gep_checks_on (
    input  logic clk,
    input  logic rst_n,
    output bit   on
);

  initial on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) on <= 1'b1;
  end

endmodule

`endif
