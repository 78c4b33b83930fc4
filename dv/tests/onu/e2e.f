../../../rtl/common/gep_pkg.sv
../../../rtl/common/gep_sync.sv
../../../rtl/common/gep_rst_sync.sv
../../../rtl/common/gep_ram_sp.sv
../../../rtl/common/gep_ram_1r1w.sv
../../../rtl/rs/gep_crc8.sv
../../../rtl/rs/gep_rs.sv
../../../rtl/mac/gep_crc32.sv
../../../rtl/mac/gep_mac_tx.sv
../../../rtl/mac/gep_mac_rx.sv
../../../rtl/mac/gep_mac.sv
../../../rtl/dsq/gep_dsq_pkg.sv
../../../rtl/dsq/gep_dsq_ingress.sv
../../../rtl/dsq/gep_dsq_reader.sv
../../../rtl/dsq/gep_dsq_free.sv
../../../rtl/dsq/gep_dsq_count.sv
../../../rtl/dsq/gep_dsq.sv
../../../rtl/dss/gep_dss_pkg.sv
../../../rtl/dss/gep_dss_svc.sv
../../../rtl/dss/gep_dss_list.sv
../../../rtl/dss/gep_dss_tx.sv
../../../rtl/dss/gep_dss.sv
../../../rtl/mpcp/gep_mpcp_pkg.sv
../../../rtl/mpcp/gep_mpcp_fifo.sv
../../../rtl/mpcp/gep_mpcp_cnt.sv
../../../rtl/mpcp/gep_mpcp_time.sv
../../../rtl/mpcp/gep_mpcp_parse.sv
../../../rtl/mpcp/gep_mpcp_ring.sv
../../../rtl/mpcp/gep_mpcp_src.sv
../../../rtl/mpcp/gep_mpcp_link.sv
../../../rtl/mpcp/gep_mpcp_reg.sv
../../../rtl/mpcp/gep_mpcp_build.sv
../../../rtl/mpcp/gep_mpcp_onu.sv
../../../rtl/mpcp/gep_mpcp.sv
../../../rtl/dba/gep_msg_fifo.sv
../../../rtl/dba/gep_dba_grant.sv
../../../rtl/dba/gep_dba.sv
../../../rtl/usched/gep_usched_place.sv
../../../rtl/usched/gep_usched_strobe.sv
../../../rtl/usched/gep_usched.sv
../../../rtl/usmon/gep_usmon.sv
../../../rtl/usq/gep_usq_store.sv
../../../rtl/usq/gep_usq_cut.sv
../../../rtl/usq/gep_usq.sv
../../../rtl/host/gep_host_pkg.sv
../../../rtl/host/gep_host_fifo.sv
../../../rtl/host/gep_host_apb.sv
../../../rtl/host/gep_host_bridge.sv
../../../rtl/host/gep_host_cfgbus.sv
../../../rtl/host/gep_host_counters.sv
../../../rtl/host/gep_host_rxq.sv
../../../rtl/host/gep_host_txq.sv
../../../rtl/host/gep_host_mdio.sv
../../../rtl/host/gep_host_regs.sv
../../../rtl/host/gep_host.sv
../../../rtl/olt/gep_olt.sv
../../../rtl/ogate/gep_ogate_delay.sv
../../../rtl/ogate/gep_ogate.sv
../../../rtl/orpt/gep_orpt_report.sv
../../../rtl/orpt/gep_orpt_tx.sv
../../../rtl/orpt/gep_orpt.sv
../../../rtl/onu/gep_onu.sv
../../../rtl/macros/fakeram7_256x32.sv
../../../rtl/macros/fakeram7_2048x39.sv
../../../rtl/macros/fakeregfile_64x64.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../tb/tb_e2e.sv
