[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gep_pkg.sv gep_dss_tx.sv gep_dss_ann.sv formal_dss_ann.sv --top formal_dss_ann
prep -top formal_dss_ann

[files]
../../rtl/common/gep_pkg.sv
../../rtl/dss/gep_dss_tx.sv
../../rtl/dss/gep_dss_ann.sv
formal_dss_ann.sv
