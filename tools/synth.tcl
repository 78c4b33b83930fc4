# Slow-corner synthesis of a build or of one unit

lassign $argv top llids outdir threads sdc_override
if {[info exists ::env(FLOW_HOME)]} {
  set flow $::env(FLOW_HOME)
} else {
  set flow /opt/orfs/flow
}
set lib_dir $flow/platforms/asap7/lib/NLDM
set unit [string range $top 4 end]
set build [expr {$unit in {olt onu}}]
if {$threads ne ""} {
  set_thread_count $threads
}
puts "\[synth\] $top in $outdir"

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

# Read the build that holds the unit, with default parameters for a unit
if {$build} {
  set params [list -G LLIDS=$llids]
  set sdc syn/constraints.sdc
  set sources [read_filelist rtl/$unit.f]
} else {
  set params {}
  set sdc syn/unit.sdc
  set sources [read_filelist rtl/olt.f]
  if {[lsearch -glob $sources "*/$top.sv"] < 0} {
    set sources [read_filelist rtl/onu.f]
  }
}

# Read the slow-corner cells, macros last
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
set macro_libs {}
foreach path [lsort [glob rtl/macros/*.sv]] {
  lappend macro_libs $lib_dir/[file rootname [file tail $path]].lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs {*}$macro_libs

# Read the design with the macros as black boxes, and keep every module as a
# group of cells so that the area can be told by instance
read_slang -top $top -D GEP_MACROS=1 -D SYNTHESIS=1 {*}$params $sources
set_keep_hierarchy -all -across
link_design $top

# Time data pins only, because reset nets stay unbuffered until placement
set before_placement 1
if {$sdc_override ne ""} {
  set sdc $sdc_override
}
read_sdc $sdc

puts "\[synth\] synthesizing $top with [llength $sources] files and $sdc"
synthesize -effort medium -goal balanced

# Sum cell area apart from the macros
set cell_area 0.0
set macro_area 0.0
set cell_count 0
set macro_count 0
set macro_pins {}
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    set macro_area [expr {$macro_area + [get_property $cell area]}]
    incr macro_count
    lappend macro_pins {*}[get_pins -of_objects $cell]
  } else {
    set cell_area [expr {$cell_area + [get_property $cell area]}]
    incr cell_count
  }
}
set register_count [llength [all_registers -cells]]

# Sum the areas under every instance
set tree [dict create]
foreach cell [get_cells *] {
  set path [split [get_full_name $cell] /]
  set macro [get_property $cell is_macro]
  set area [get_property $cell area]
  for {set level 1} {$level < [llength $path]} {incr level} {
    set inst [join [lrange $path 0 [expr {$level - 1}]] /]
    if {![dict exists $tree $inst]} {
      dict set tree $inst {0.0 0 0.0}
    }
    lassign [dict get $tree $inst] inst_cells inst_macros inst_macro_area
    if {$macro} {
      incr inst_macros
      set inst_macro_area [expr {$inst_macro_area + $area}]
    } else {
      set inst_cells [expr {$inst_cells + $area}]
    }
    dict set tree $inst [list $inst_cells $inst_macros $inst_macro_area]
  }
}

# Keep the readable reports beside the summary
puts "\[synth\] writing reports"
report_results > $outdir/results.txt
report_estimate -path_count 4 > $outdir/estimate.txt
report_checks -path_count 1 > $outdir/worst_path.txt
report_checks -path_count 1000 -format end > $outdir/endpoints.txt
report_cell_usage > $outdir/cells.txt
report_memories > $outdir/memories.txt
write_verilog $outdir/$top.v

set handle [open $outdir/hierarchy.txt w]
puts $handle [format "%-60s %12s %6s %12s" instance cell_um2 macros macro_um2]
puts $handle [format "%-60s %12.2f %6d %12.2f" $top $cell_area $macro_count $macro_area]
foreach inst [lsort [dict keys $tree]] {
  lassign [dict get $tree $inst] inst_cells inst_macros inst_macro_area
  puts $handle [format "%-60s %12.2f %6d %12.2f" $inst $inst_cells $inst_macros $inst_macro_area]
}
close $handle

# Time the paths between registers and macros apart from the port budgets
set starts [concat [all_registers -clock_pins] $macro_pins]
set ends [concat [all_registers -data_pins] $macro_pins]
report_checks -from $starts -to $ends -path_count 200 -format end > $outdir/internal.txt

# Find the worst path in the layout estimate and the ideal-clock reports
proc worst_path {files internal} {
  set worst {1e30 none none}
  foreach path $files {
    set handle [open $path]
    set text [read $handle]
    close $handle
    set paths {}
    foreach {- from to slack} [regexp -all -inline {Path from (\S+) to (\S+): [^\n]*slack (-?[0-9.]+)} $text] {
      lappend paths $slack $from $to
    }
    foreach {- to slack from} [regexp -all -inline {Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $text] {
      lappend paths $slack $from $to
    }
    foreach {slack from to} $paths {
      set port [expr {[string first / $from] < 0 || [string first / $to] < 0}]
      if {$slack < [lindex $worst 0] && !($internal && $port)} {
        set worst [list $slack $from $to]
      }
    }
  }
  if {[lindex $worst 0] < 1e29} {
    lset worst 0 [format %.1f [lindex $worst 0]]
  } else {
    lset worst 0 untimed
  }
  return $worst
}
# Time the paths asked for in PATHS, pairs of start cells and an end pin
if {[info exists ::env(PATHS)]} {
  set handle [open $outdir/paths.txt w]
  close $handle
  foreach {from_cells to_pin} $::env(PATHS) {
    set starts [get_cells -quiet $from_cells]
    set handle [open $outdir/paths.txt a]
    puts $handle "From $from_cells ([llength $starts] cells) to $to_pin"
    close $handle
    report_checks -from $starts -to [get_pins $to_pin] -path_count 1 -format end >> $outdir/paths.txt
  }
}

# Find the worst ideal-clock endpoint under every instance of the top
set unit_worst [dict create]
foreach pin [concat [all_registers -data_pins] $macro_pins] {
  if {[get_property $pin direction] ne "input"} continue
  set path [split [get_full_name $pin] /]
  set inst [expr {[llength $path] > 2 ? [lindex $path 0] : $top}]
  set slack [get_property $pin slack_max]
  if {![dict exists $unit_worst $inst] || $slack < [lindex [dict get $unit_worst $inst] 0]} {
    dict set unit_worst $inst [list $slack $pin]
  }
}
set handle [open $outdir/units.txt w]
puts $handle [format "%-24s %10s  %s" instance slack_ps path]
foreach inst [lsort [dict keys $unit_worst]] {
  lassign [dict get $unit_worst $inst] slack pin
  if {$slack > 1e29} {
    puts $handle [format "%-24s %10s  %s" $inst untimed [get_full_name $pin]]
    continue
  }
  report_checks -to $pin -path_count 1 -format end > $outdir/units.tmp
  set text_handle [open $outdir/units.tmp]
  set text [read $text_handle]
  close $text_handle
  file delete $outdir/units.tmp
  if {[regexp {Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $text - to - from]} {
    puts $handle [format "%-24s %10.1f  %s -> %s" $inst $slack $from $to]
  } else {
    puts $handle [format "%-24s %10.1f  %s" $inst $slack [get_full_name $pin]]
  }
}
close $handle

# Time the clock crossings of a build against their maximum delay
if {$build} {
  set crossings {pclk clk clk pclk}
  if {[llength [get_clocks -quiet gmii_rx_clk]] > 0} {
    lappend crossings gmii_rx_clk clk clk gmii_rx_clk
  }
  set handle [open $outdir/crossing.txt w]
  close $handle
  foreach {from to} $crossings {
    report_checks -from [get_clocks $from] -to [get_clocks $to] -path_count 1 >> $outdir/crossing.txt
  }
}

lassign [worst_path [list $outdir/estimate.txt $outdir/endpoints.txt] 0] setup path_from path_to
lassign [worst_path [list $outdir/estimate.txt $outdir/internal.txt] 1] internal internal_from internal_to

# Write one figure a line for scripts
set report [open $outdir/report.txt w]
puts $report "top $top"
puts $report "llids [expr {$build ? $llids : {default}}]"
puts $report "setup_wns_ps $setup"
puts $report "setup_tns_ps [format %.1f [total_negative_slack -max]]"
puts $report "worst_from $path_from"
puts $report "worst_to $path_to"
puts $report "internal_wns_ps $internal"
puts $report "internal_from $internal_from"
puts $report "internal_to $internal_to"
puts $report "hold_wns_ps untimed"
puts $report "cell_area_um2 [format %.2f $cell_area]"
puts $report "macro_area_um2 [format %.2f $macro_area]"
puts $report "cells $cell_count"
puts $report "registers $register_count"
puts $report "macros $macro_count"
close $report
puts "\[synth\] setup $setup ps, cells [format %.2f $cell_area] um2, $macro_count macros"
