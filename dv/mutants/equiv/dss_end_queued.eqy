[gold]
read_slang -DSYNTHESIS --top gep_dss gep_ram_1r1w_box.sv gep_ram_sp_box.sv gold/gep_pkg.sv gold/gep_dss_pkg.sv gold/gep_dss_svc.sv gold/gep_dss_list.sv gold/gep_dss_tx.sv gold/gep_dss_ann.sv gold/gep_dss_visit.sv gold/gep_dss.sv
prep -top gep_dss
flatten
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --top gep_dss gep_ram_1r1w_box.sv gep_ram_sp_box.sv gate/gep_pkg.sv gate/gep_dss_pkg.sv gate/gep_dss_svc.sv gate/gep_dss_list.sv gate/gep_dss_tx.sv gate/gep_dss_ann.sv gate/gep_dss_visit.sv gate/gep_dss.sv
prep -top gep_dss
flatten
memory_map
opt_clean

[script]
async2sync

[match gep_dss]
gold-nomatch u_visit.end_queued
gold-nomatch u_visit.start_req_ok
gold-nomatch u_visit.start_req
gold-nomatch start_req
gold-nomatch u_svc.start_req
gold-nomatch end_req
gold-nomatch u_visit.end_req
gold-nomatch u_svc.end_req
gold-nomatch start_grant
gold-nomatch u_visit.start_grant
gold-nomatch u_svc.start_grant

[strategy sat]
use sat
depth 2
