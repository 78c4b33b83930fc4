[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 26

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS gep_pkg.sv gep_ram_1r1w.sv gep_ram_sp.sv gep_dss_pkg.sv gep_dss_svc.sv formal_dss_svc.sv --top formal_dss_svc
prep -top formal_dss_svc

[files]
../../rtl/common/gep_pkg.sv
../../rtl/common/gep_ram_1r1w.sv
../../rtl/common/gep_ram_sp.sv
../../rtl/dss/gep_dss_pkg.sv
../../rtl/dss/gep_dss_svc.sv
formal_dss_svc.sv
