-F common.f
rs/gep_crc8.sv
rs/gep_rs_gmii.sv
rs/gep_rs_rx_select.sv
rs/gep_rs.sv
mac/gep_crc32.sv
mac/gep_mac_tx.sv
mac/gep_mac_rx.sv
mac/gep_mac.sv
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
ogate/gep_ogate_delay.sv
ogate/gep_ogate.sv
orpt/gep_orpt_report.sv
orpt/gep_orpt_tx.sv
orpt/gep_orpt.sv
onu/gep_onu.sv
