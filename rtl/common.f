common/gep_pkg.sv
common/gep_sync.sv
common/gep_rst_sync.sv
common/gep_ram_sp.sv
common/gep_ram_1r1w.sv
common/gep_checks_on.sv
common/gep_fifo.sv
common/gep_cfg_answer.sv
common/gep_async_fifo.sv
