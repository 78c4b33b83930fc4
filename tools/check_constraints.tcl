# Constraint check of a synthesized netlist with laypnr's check_setup

set netlist $::env(CHECK_NETLIST)
set top $::env(CHECK_TOP)
set sdc $::env(CHECK_SDC)
set report $::env(CHECK_REPORT)
if {[info exists ::env(FLOW_HOME)]} {
  set platform $::env(FLOW_HOME)/platforms/asap7
} else {
  set platform /opt/orfs/flow/platforms/asap7
}
puts "\[synth\] checking the constraints of $netlist against $sdc"

# Read the RVT cells of the slow corner and every macro, as synthesis does
set macros {}
foreach path [lsort [glob rtl/macros/*.sv]] {
  lappend macros [file rootname [file tail $path]]
}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty $lib
  }
}
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_verilog $netlist
link_design $top

# Read the constraints as synthesis read them
set before_placement 1
read_sdc $sdc

# Run every check, among them unconstrained endpoints and ports without a
# minimum or maximum delay. The report is empty when every check passes.
check_setup -verbose > $report
set handle [open $report]
set lines [string trim [read $handle]]
close $handle
if {$lines ne ""} {
  puts $lines
  puts "\[synth\] FAIL: constraint check, see $report"
  exit 1
}
puts "\[synth\] constraint check passed"
