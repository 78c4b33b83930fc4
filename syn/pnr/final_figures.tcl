# Final layout figures for the report check

set figures_path $::env(REPORTS_DIR)/6_figures.rpt
set handle [open $figures_path w]

# Write the time unit, every clock with its period and source, every port
# that drives a clock tree and the register clock pins that no clock reaches
puts $handle "== clocks"
puts $handle "time_unit [sta::unit_scale time]"
foreach clock [all_clocks] {
  puts $handle "clock [get_name $clock] [get_property $clock period]"
  foreach source [get_property $clock sources] {
    puts $handle "clock_source [get_name $clock] [get_full_name $source]"
  }
}
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[[$bterm getNet] getSigType] eq "CLOCK"} {
    puts $handle "clock_port [$bterm getName]"
  }
}
set unclocked 0
foreach pin [all_registers -clock_pins] {
  if {[llength [get_property $pin clocks]] == 0} {
    incr unclocked
  }
}
puts $handle "unclocked_clock_pins $unclocked"

# Count the signal nets that join two pins or more and have no wire
set nets_to_route 0
set nets_without_wire 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets_to_route
  if {[$net getWire] eq "NULL"} {
    incr nets_without_wire
  }
}
puts $handle "== nets"
puts $handle "nets_to_route $nets_to_route"
puts $handle "nets_without_wire $nets_without_wire"

# Count the macros and the standard cells, fill and taps left out
set physical_only [dict create]
foreach name [find_physical_only_masters] {
  dict set physical_only $name 1
}
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![dict exists $physical_only [$master getName]]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
puts $handle "== cells"
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle [format "cell_area_um2 %.1f" [expr {$cell_area / $dbu / $dbu}]]
puts $handle [format "macro_area_um2 %.1f" [expr {$macro_area / $dbu / $dbu}]]
close $handle

# Append the worst slack of every path group, setup at the slow corner and
# hold at the fast one
foreach {title delay corner} {setup max WC hold min BC} {
  set handle [open $figures_path a]
  puts $handle "== $title $corner"
  close $handle
  report_checks -path_delay $delay -corner $corner -format slack_only >> $figures_path
}

# Append the warnings of every constraint check, among them unconstrained
# endpoints and ports without a minimum or maximum delay, none when all pass
set handle [open $figures_path a]
puts $handle "== constraints"
close $handle
check_setup -verbose >> $figures_path

puts "\[pnr\] final figures in $figures_path"
