[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL gep_pkg.sv gep_usched_place.sv formal_usched_place.sv --top formal_usched_place
prep -top formal_usched_place

[files]
../../rtl/common/gep_pkg.sv
../../rtl/usched/gep_usched_place.sv
formal_usched_place.sv
