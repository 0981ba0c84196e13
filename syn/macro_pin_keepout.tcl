# M5 keep-out over the pin column of every macro

# The register files' M4 pins end 24 nm short of their own wide M4 supply stripes. A V4 via on
# a pin has an M4 pad 46 nm long, so unless the via sits well outside the macro its pad reaches
# past the pin towards a stripe and breaks the M4 spacing and end-of-line rules. M5 is blocked
# from the pin edge inwards, so the router runs each pin out on M4 and takes its via up
# outside the macro.
set keepout_depth_um 0.1
set keepout_end_um 0.1

set block [ord::get_db_block]
set keepout_layer [[ord::get_db_tech] findLayer M5]
set depth [ord::microns_to_dbu $keepout_depth_um]
set end_extension [ord::microns_to_dbu $keepout_end_um]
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
  set column_y_min [tcl::mathfunc::min {*}[lmap box $pin_boxes {$box yMin}]]
  set column_y_max [tcl::mathfunc::max {*}[lmap box $pin_boxes {$box yMax}]]

  # The keep-out starts at the macro edge that the pins sit on and runs inwards
  set inst_box [$inst getBBox]
  if {$column_x_min - [$inst_box xMin] <= [$inst_box xMax] - $column_x_max} {
    set keepout_x_min [$inst_box xMin]
    set keepout_x_max [expr {[$inst_box xMin] + $depth}]
  } else {
    set keepout_x_min [expr {[$inst_box xMax] - $depth}]
    set keepout_x_max [$inst_box xMax]
  }
  odb::dbObstruction_create $block $keepout_layer $keepout_x_min \
    [expr {$column_y_min - $end_extension}] $keepout_x_max [expr {$column_y_max + $end_extension}]
  incr keepout_count
}

puts "M5 keep-outs over macro pin columns: $keepout_count"
