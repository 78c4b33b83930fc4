[options]
mode bmc
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL gep_pkg.sv gep_usched_delay.sv formal_usched_delay.sv --top formal_usched_delay
prep -top formal_usched_delay

[files]
../../rtl/common/gep_pkg.sv
../../rtl/usched/gep_usched_delay.sv
formal_usched_delay.sv
