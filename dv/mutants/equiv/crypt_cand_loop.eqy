[gold]
read_slang -DSYNTHESIS --top gep_crypt_ks gold/gep_pkg.sv gold/gep_crypt_pkg.sv gold/gep_crypt_round.sv gold/gep_crypt_engine.sv gold/gep_crypt_ks.sv
prep -top gep_crypt_ks
memory_map
flatten
opt_clean

[gate]
read_slang -DSYNTHESIS --top gep_crypt_ks gate/gep_pkg.sv gate/gep_crypt_pkg.sv gate/gep_crypt_round.sv gate/gep_crypt_engine.sv gate/gep_crypt_ks.sv
prep -top gep_crypt_ks
memory_map
flatten
opt_clean

[script]
async2sync

[strategy sat]
use sat
depth 2
