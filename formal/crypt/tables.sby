[tasks]
prove
cancel
cover

[options]
prove: mode bmc
prove: depth 20
cancel: mode bmc
cancel: depth 18
cover: mode cover
cover: depth 16

[engines]
prove: abc bmc3
cancel: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL gep_pkg.sv gep_fifo.sv gep_ram_sp.sv gep_crypt_pkg.sv gep_crypt_olt_ann.sv gep_crypt_olt_decode.sv gep_crypt_olt_tables.sv formal_crypt_tables.sv --top formal_crypt_tables
~prove: read_slang -D SYNTHESIS -D FORMAL -D CANCEL gep_pkg.sv gep_fifo.sv gep_ram_sp.sv gep_crypt_pkg.sv gep_crypt_olt_ann.sv gep_crypt_olt_decode.sv gep_crypt_olt_tables.sv formal_crypt_tables.sv --top formal_crypt_tables
prep -top formal_crypt_tables

[files]
../../rtl/common/gep_pkg.sv
../../rtl/common/gep_fifo.sv
../../rtl/common/gep_ram_sp.sv
../../rtl/crypt/gep_crypt_pkg.sv
../../rtl/crypt/gep_crypt_olt_ann.sv
../../rtl/crypt/gep_crypt_olt_decode.sv
../../rtl/crypt/gep_crypt_olt_tables.sv
formal_crypt_tables.sv
