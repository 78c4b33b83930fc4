[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS gep_pkg.sv gep_sync.sv gep_rst_sync.sv gep_async_fifo.sv gep_rs_gmii.sv gep_rs_rx_select.sv formal_rs_select.sv --top formal_rs_select
cutpoint formal_rs_select/u_select.g_gmii.gmii_side_rst_n formal_rs_select/u_select.g_gmii.fifo_valid formal_rs_select/u_select.g_gmii.fifo_word
prep -top formal_rs_select

[files]
../../rtl/common/gep_pkg.sv
../../rtl/common/gep_sync.sv
../../rtl/common/gep_rst_sync.sv
../../rtl/common/gep_async_fifo.sv
../../rtl/rs/gep_rs_gmii.sv
../../rtl/rs/gep_rs_rx_select.sv
formal_rs_select.sv
