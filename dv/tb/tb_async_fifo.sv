// Asynchronous FIFO testbench wrapper

module tb_async_fifo
  import gep_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    // Write side
    input  logic        wr_clk,
    input  logic        wr_rst_n,
    input  logic        wr_en,
    input  logic [31:0] wr_data,
    input  logic [ 3:0] wr_ctrl,
    output logic        wr_full,
    output logic        wr_drop,

    // Read side
    input  logic        rd_clk,
    input  logic        rd_rst_n,
    output logic        rd_valid,
    output logic [31:0] rd_data,
    output logic [ 3:0] rd_ctrl,
    input  logic        rd_pop
);

  gep_xgmii_t wr_word;
  gep_xgmii_t rd_word;

  assign wr_word.data = wr_data;
  assign wr_word.ctrl = wr_ctrl;
  assign rd_data      = rd_word.data;
  assign rd_ctrl      = rd_word.ctrl;

  gep_async_fifo #(
      .data_t(gep_xgmii_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en   (wr_en),
      .wr_data (wr_word),
      .wr_full (wr_full),
      .wr_drop (wr_drop),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_data (rd_word),
      .rd_pop  (rd_pop)
  );

endmodule
