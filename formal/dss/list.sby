[tasks]
bmc
load
cover

[options]
bmc: mode bmc
bmc: depth 16
load: mode bmc
load: depth 12
cover: mode cover
cover: depth 18

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D SYNTHESIS -D CREEP_ONLY gep_pkg.sv gep_ram_1r1w.sv gep_dss_pkg.sv gep_dss_list.sv formal_dss_list.sv --top formal_dss_list
load: read_slang -D SYNTHESIS gep_pkg.sv gep_ram_1r1w.sv gep_dss_pkg.sv gep_dss_list.sv formal_dss_list.sv --top formal_dss_list
cover: read_slang -D SYNTHESIS gep_pkg.sv gep_ram_1r1w.sv gep_dss_pkg.sv gep_dss_list.sv formal_dss_list.sv --top formal_dss_list
prep -top formal_dss_list

[files]
../../rtl/common/gep_pkg.sv
../../rtl/common/gep_ram_1r1w.sv
../../rtl/dss/gep_dss_pkg.sv
../../rtl/dss/gep_dss_list.sv
formal_dss_list.sv
