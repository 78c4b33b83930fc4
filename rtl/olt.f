-F common.f
rs/gep_crc8.sv
rs/gep_rs_gmii.sv
rs/gep_rs_rx_select.sv
rs/gep_rs.sv
mac/gep_crc32.sv
mac/gep_mac_tx.sv
mac/gep_mac_rx.sv
mac/gep_mac.sv
dsq/gep_dsq_pkg.sv
dsq/gep_dsq_ingress.sv
dsq/gep_dsq_reader.sv
dsq/gep_dsq_free.sv
dsq/gep_dsq_count.sv
dsq/gep_dsq_queue.sv
dsq/gep_dsq.sv
dss/gep_dss_pkg.sv
dss/gep_dss_svc.sv
dss/gep_dss_list.sv
dss/gep_dss_tx.sv
dss/gep_dss_ann.sv
dss/gep_dss_visit.sv
dss/gep_dss.sv
mpcp/gep_mpcp_pkg.sv
mpcp/gep_mpcp_cnt.sv
mpcp/gep_mpcp_time.sv
mpcp/gep_mpcp_parse.sv
mpcp/gep_mpcp_ring.sv
mpcp/gep_mpcp_src.sv
mpcp/gep_mpcp_link.sv
mpcp/gep_mpcp_reg.sv
mpcp/gep_mpcp_build.sv
mpcp/gep_mpcp_onu.sv
mpcp/gep_mpcp.sv
dba/gep_dba_pkg.sv
dba/gep_dba_grant.sv
dba/gep_dba_refill.sv
dba/gep_dba_regs.sv
dba/gep_dba.sv
usched/gep_usched_delay.sv
usched/gep_usched_place.sv
usched/gep_usched_strobe.sv
usched/gep_usched.sv
usmon/gep_usmon.sv
usq/gep_usq_store.sv
usq/gep_usq_cut.sv
usq/gep_usq.sv
host/gep_host_pkg.sv
host/gep_host_apb.sv
host/gep_host_bridge.sv
host/gep_host_cfgbus.sv
host/gep_host_counters.sv
host/gep_host_rxq.sv
host/gep_host_txq.sv
host/gep_host_mdio.sv
host/gep_host_regs.sv
host/gep_host.sv
crypt/gep_crypt_pkg.sv
crypt/gep_crypt_round.sv
crypt/gep_crypt_engine.sv
crypt/gep_crypt_ks.sv
crypt/gep_crypt_olt_ann.sv
crypt/gep_crypt_olt_decode.sv
crypt/gep_crypt_olt_tables.sv
crypt/gep_crypt_frame.sv
crypt/gep_crypt_olt_tx.sv
crypt/gep_crypt_onu.sv
crypt/gep_crypt.sv
olt/gep_olt.sv
