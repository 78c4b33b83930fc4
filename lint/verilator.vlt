`verilator_config

// Unused outputs of shared units are left open on purpose in each build,
// because the OLT build has no ONU link state and the ONU build has no allocator.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/olt/gep_olt.sv"
lint_off -rule PINCONNECTEMPTY -file "*/rtl/onu/gep_onu.sv"
