[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gep_pkg.sv gep_dss_pkg.sv gep_dss_visit.sv formal_dss_visit.sv --top formal_dss_visit
prep -top formal_dss_visit

[files]
../../rtl/common/gep_pkg.sv
../../rtl/dss/gep_dss_pkg.sv
../../rtl/dss/gep_dss_visit.sv
formal_dss_visit.sv
