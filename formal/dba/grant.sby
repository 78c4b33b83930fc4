[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gep_pkg.sv gep_dba_grant.sv formal_dba_grant.sv --top formal_dba_grant
prep -top formal_dba_grant

[files]
../../rtl/common/gep_pkg.sv
../../rtl/dba/gep_dba_grant.sv
formal_dba_grant.sv
