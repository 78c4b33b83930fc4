[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 42
cover: mode cover
cover: depth 42
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS gep_pkg.sv gep_sync.sv gep_rst_sync.sv gep_async_fifo.sv formal_async_fifo.sv --top formal_async_fifo
prep -top formal_async_fifo

[files]
../../rtl/common/gep_pkg.sv
../../rtl/common/gep_sync.sv
../../rtl/common/gep_rst_sync.sv
../../rtl/common/gep_async_fifo.sv
formal_async_fifo.sv
