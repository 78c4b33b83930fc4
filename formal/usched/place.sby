[tasks]
single
rates

[options]
mode bmc
single: depth 10
rates: depth 8

[engines]
smtbmc yices

[script]
single: read_slang -D SYNTHESIS -D FORMAL gep_pkg.sv gep_usched_place.sv formal_usched_place.sv --top formal_usched_place
rates: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_RATES gep_pkg.sv gep_usched_place.sv formal_usched_place.sv --top formal_usched_place
prep -top formal_usched_place

[files]
../../rtl/common/gep_pkg.sv
../../rtl/usched/gep_usched_place.sv
formal_usched_place.sv
