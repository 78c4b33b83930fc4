# Synthesis of one build at the slow corner: gatesyn tools/synth.tcl VARIANT LLIDS OUTDIR

lassign $argv variant llids outdir
if {[info exists ::env(FLOW_HOME)]} {
  set flow $::env(FLOW_HOME)
} else {
  set flow /opt/orfs/flow
}
set lib_dir $flow/platforms/asap7/lib/NLDM
set top gep_$variant

# Expand a file list, nested lists relative to their own folder
proc read_filelist {path} {
  set dir [file dirname $path]
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq ""} continue
    if {[string match "-F *" $line] || [string match "-f *" $line]} {
      lappend files {*}[read_filelist [file join $dir [string trim [string range $line 3 end]]]]
    } else {
      lappend files [file join $dir $line]
    }
  }
  close $handle
  return $files
}

# Read the slow-corner cells, macros last
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
set macro_libs {}
foreach macro {fakeram7_256x32 fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64} {
  lappend macro_libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs {*}$macro_libs

# Read the design with the macros as black boxes
read_slang -top $top -D GEP_MACROS=1 -D SYNTHESIS=1 -G LLIDS=$llids [read_filelist rtl/$variant.f]
link_design $top
read_sdc syn/constraints.sdc

synthesize -effort medium -goal balanced

# Report timing and area
set report [open $outdir/report.txt w]
puts $report "build $variant llids $llids"
close $report
report_wns -max
report_wns -min
report_design_area
report_cell_usage
report_memories
write_verilog $outdir/$top.v
