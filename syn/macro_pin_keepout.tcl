# M5 keep-out over the pin column of every macro

# The register files' M4 pins end 24 nm short of their own wide M4 supply stripes. A V4 via on
# a pin has an M4 pad 46 nm long, and unless the via sits well outside the macro the router's
# checker finds the pad too close to a stripe. M5 is blocked from the pin edge inwards, so the
# router runs each pin out on M4 and takes its via up outside the macro. Where an M5 supply
# strap already covers part of the column, the keep-out stops short of it, because the strap
# blocks vias there itself and a keep-out over it would read as a short to the checker.
set keepout_depth_um 0.1
set keepout_end_um 0.1

set block [ord::get_db_block]
set keepout_layer [[ord::get_db_tech] findLayer M5]
set depth [ord::microns_to_dbu $keepout_depth_um]
set end_extension [ord::microns_to_dbu $keepout_end_um]

# M5 supply straps
set straps {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {![$box isVia] && [$box getTechLayer] eq $keepout_layer} {
        set spacing [$keepout_layer getSpacing [$box getDX] [$box getDY]]
        lappend straps [list [expr {[$box xMin] - $spacing}] [$box yMin] \
          [expr {[$box xMax] + $spacing}] [$box yMax]]
      }
    }
  }
}

set keepout_count 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Pin column
  set pin_boxes {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {SIGNAL CLOCK}} {
      lappend pin_boxes [$iterm getBBox]
    }
  }
  if {[llength $pin_boxes] == 0} {
    continue
  }
  set column_x_min [tcl::mathfunc::min {*}[lmap box $pin_boxes {$box xMin}]]
  set column_x_max [tcl::mathfunc::max {*}[lmap box $pin_boxes {$box xMax}]]
  set keepout_y_min [expr {[tcl::mathfunc::min {*}[lmap box $pin_boxes {$box yMin}]] - $end_extension}]
  set keepout_y_max [expr {[tcl::mathfunc::max {*}[lmap box $pin_boxes {$box yMax}]] + $end_extension}]

  # The keep-out starts at the macro edge that the pins sit on and runs inwards
  set inst_box [$inst getBBox]
  if {$column_x_min - [$inst_box xMin] <= [$inst_box xMax] - $column_x_max} {
    set spans [list [list [$inst_box xMin] [expr {[$inst_box xMin] + $depth}]]]
  } else {
    set spans [list [list [expr {[$inst_box xMax] - $depth}] [$inst_box xMax]]]
  }

  # Gaps left by the straps that cross the whole keep-out
  foreach strap $straps {
    lassign $strap strap_x_min strap_y_min strap_x_max strap_y_max
    if {$strap_y_min > $keepout_y_min || $strap_y_max < $keepout_y_max} {
      continue
    }
    set remaining {}
    foreach span $spans {
      lassign $span span_x_min span_x_max
      if {$strap_x_min > $span_x_min} {
        lappend remaining [list $span_x_min [expr {min($span_x_max, $strap_x_min)}]]
      }
      if {$strap_x_max < $span_x_max} {
        lappend remaining [list [expr {max($span_x_min, $strap_x_max)}] $span_x_max]
      }
    }
    set spans $remaining
  }

  foreach span $spans {
    lassign $span span_x_min span_x_max
    odb::dbObstruction_create $block $keepout_layer $span_x_min $keepout_y_min $span_x_max $keepout_y_max
    incr keepout_count
  }
}

puts "M5 keep-outs over macro pin columns: $keepout_count"
