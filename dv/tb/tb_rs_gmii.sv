// GMII receive packer testbench wrapper

module tb_rs_gmii
  import gep_pkg::*;
(
    input logic gmii_rx_clk,
    input logic gmii_rx_rst_n,

    // GMII receive
    input logic [7:0] gmii_rxd,
    input logic       gmii_rx_dv,
    input logic       gmii_rx_er,

    // FIFO write side
    output logic        word_valid,
    output logic [31:0] word_data,
    output logic [ 3:0] word_ctrl,
    output logic [ 2:0] word_false_carrier
);

  gep_xgmii_t word;

  assign word_data = word.data;
  assign word_ctrl = word.ctrl;

  gep_rs_gmii u_packer (
      .gmii_rx_clk       (gmii_rx_clk),
      .gmii_rx_rst_n     (gmii_rx_rst_n),
      .gmii_rxd          (gmii_rxd),
      .gmii_rx_dv        (gmii_rx_dv),
      .gmii_rx_er        (gmii_rx_er),
      .word_valid        (word_valid),
      .word              (word),
      .word_false_carrier(word_false_carrier)
  );

endmodule
