// Black box of the single-port RAM wrapper for equivalence runs

(* blackbox *)
module gep_ram_sp #(
    parameter int unsigned DEPTH   = 256,
    parameter int unsigned WIDTH   = 32,
    parameter bit          MACRO   = 1'b1,
    parameter int unsigned LATENCY = 1
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);
endmodule
