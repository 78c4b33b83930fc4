`verilator_config

// Unused outputs of shared units are left open on purpose in each build,
// because the OLT build has no ONU link state and the ONU build has no allocator.
lint_off -rule PINCONNECTEMPTY -file "*olt/gep_olt.sv"
lint_off -rule PINCONNECTEMPTY -file "*onu/gep_onu.sv"

// MACRO only matters when the wrappers are built with the macros for synthesis.
lint_off -rule UNUSEDPARAM -file "*common/gep_ram_sp.sv" -match "*MACRO*"
lint_off -rule UNUSEDPARAM -file "*common/gep_ram_1r1w.sv" -match "*MACRO*"

// The package holds constants of both builds, and each build uses only some.
lint_off -rule UNUSEDPARAM -file "*common/gep_pkg.sv"

// Assertions disable on the reset that also clears flops asynchronously; the
// disable is not a synchronous use of the reset in the logic.
lint_off -rule SYNCASYNCNET
