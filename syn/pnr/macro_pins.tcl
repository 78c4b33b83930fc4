# Via keepout at the macro pins

# The register file macros have their signal pins as 0.024 um stubs on M4 at
# one edge, with the macro's own wide M4 supply rails 0.024 um and its M4
# obstruction 0.076 um further in. A via dropped onto such a pin has an M4
# landing that reaches past the stub into the macro, within the wide-metal,
# end-of-line and corner spacing of those shapes. M5 is blocked over the pin
# edge of every macro, so the router reaches each pin by an M4 wire from
# outside instead.
set keepout_layer_name M5
set keepout_depth 0.1

# Keep clear of the straps that cross a pin edge, which block it already
set keepout_strap_spacing 0.072

# Cut one box out of a list of boxes
proc subtract_box {boxes cut} {
  lassign $cut cut_x0 cut_y0 cut_x1 cut_y1
  set result {}
  foreach box $boxes {
    lassign $box x0 y0 x1 y1
    if {$cut_x1 <= $x0 || $cut_x0 >= $x1 || $cut_y1 <= $y0 || $cut_y0 >= $y1} {
      lappend result $box
      continue
    }
    if {$cut_y0 > $y0} {
      lappend result [list $x0 $y0 $x1 $cut_y0]
    }
    if {$cut_y1 < $y1} {
      lappend result [list $x0 $cut_y1 $x1 $y1]
    }
    set mid_y0 [expr {max($y0, $cut_y0)}]
    set mid_y1 [expr {min($y1, $cut_y1)}]
    if {$cut_x0 > $x0} {
      lappend result [list $x0 $mid_y0 $cut_x0 $mid_y1]
    }
    if {$cut_x1 < $x1} {
      lappend result [list $cut_x1 $mid_y0 $x1 $mid_y1]
    }
  }
  return $result
}

proc block_macro_pin_edges {layer_name depth_um spacing_um} {
  set block [ord::get_db_block]
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set dbu [$block getDbUnitsPerMicron]
  set depth [expr {round($depth_um * $dbu)}]
  set spacing [expr {round($spacing_um * $dbu)}]
  set min_width [$layer getWidth]

  # Collect the power straps on the layer, grown by the wide-metal spacing
  set straps {}
  foreach net [$block getNets] {
    foreach swire [$net getSWires] {
      foreach wire [$swire getWires] {
        if {![$wire isVia] && [$wire getTechLayer] == $layer} {
          lappend straps [list \
            [expr {[$wire xMin] - $spacing}] [expr {[$wire yMin] - $spacing}] \
            [expr {[$wire xMax] + $spacing}] [expr {[$wire yMax] + $spacing}]]
        }
      }
    }
  }

  set count 0
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }

    # Find the edge that holds the signal pins
    set inst_box [$inst getBBox]
    set pins_x0 ""
    set pins_x1 ""
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
        continue
      }
      set pin_box [$iterm getBBox]
      if {$pins_x0 eq "" || [$pin_box xMin] < $pins_x0} {
        set pins_x0 [$pin_box xMin]
      }
      if {$pins_x1 eq "" || [$pin_box xMax] > $pins_x1} {
        set pins_x1 [$pin_box xMax]
      }
    }
    if {$pins_x0 == [$inst_box xMin]} {
      set strip [list $pins_x0 [$inst_box yMin] [expr {$pins_x0 + $depth}] [$inst_box yMax]]
    } elseif {$pins_x1 == [$inst_box xMax]} {
      set strip [list [expr {$pins_x1 - $depth}] [$inst_box yMin] $pins_x1 [$inst_box yMax]]
    } else {
      puts "\[pnr\] [$inst getName] has no pin edge, left without keepout"
      continue
    }

    # Block what the straps leave open
    set pieces [list $strip]
    foreach strap $straps {
      set pieces [subtract_box $pieces $strap]
    }
    foreach piece $pieces {
      lassign $piece x0 y0 x1 y1
      if {$x1 - $x0 >= $min_width && $y1 - $y0 >= $min_width} {
        odb::dbObstruction_create $block $layer {*}$piece
        incr count
      }
    }
  }
  puts "\[pnr\] $count $layer_name keepouts at macro pin edges"
}

block_macro_pin_edges $keepout_layer_name $keepout_depth $keepout_strap_spacing
