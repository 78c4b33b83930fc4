[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gep_pkg.sv gep_dss_tx.sv formal_dss_tx.sv --top formal_dss_tx
prep -top formal_dss_tx

[files]
../../rtl/common/gep_pkg.sv
../../rtl/dss/gep_dss_tx.sv
formal_dss_tx.sv
