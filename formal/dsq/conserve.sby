[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 23

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gep_pkg.sv gep_ram_sp.sv gep_ram_1r1w.sv gep_dsq_pkg.sv gep_dsq_free.sv gep_dsq_ingress.sv gep_dsq_reader.sv gep_dsq_count.sv gep_dsq.sv formal_dsq.sv --top formal_dsq
prep -top formal_dsq

[files]
../../rtl/common/gep_pkg.sv
../../rtl/common/gep_ram_sp.sv
../../rtl/common/gep_ram_1r1w.sv
../../rtl/dsq/gep_dsq_pkg.sv
../../rtl/dsq/gep_dsq_free.sv
../../rtl/dsq/gep_dsq_ingress.sv
../../rtl/dsq/gep_dsq_reader.sv
../../rtl/dsq/gep_dsq_count.sv
../../rtl/dsq/gep_dsq.sv
formal_dsq.sv
