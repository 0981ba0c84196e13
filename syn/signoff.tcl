# Sign-off figures of the final layout, one section per topic, read by the layout check.
# Sourced after the final report, with the extracted parasitics already loaded.

set signoff_path [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_path w]
set block [ord::get_db_block]
set microns_per_unit [expr {1.0 / [$block getDefUnits]}]

# Slack at each corner, in ps
foreach corner_name $::env(CORNERS) {
  set scene [sta::find_scene $corner_name]
  puts $signoff "== corner $corner_name"
  foreach {label min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $signoff [format "%s_wns_ps %.1f" $label $worst]
    puts $signoff [format "%s_tns_ps %.1f" $label $total]
  }
}

# Cells and area, physical-only cells left out
set physical_only [find_physical_only_masters]
set cell_count 0
set macro_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cell_count
  if {[$master isBlock]} {
    incr macro_count
  }
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight] * $microns_per_unit * $microns_per_unit}]
}
set core_area [expr {[[$block getCoreArea] area] * $microns_per_unit * $microns_per_unit}]
puts $signoff "== design"
puts $signoff "cells $cell_count"
puts $signoff "macros $macro_count"
puts $signoff [format "cell_area_um2 %.1f" $cell_area]
puts $signoff [format "core_area_um2 %.1f" $core_area]
puts $signoff [format "utilization_percent %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Routing: every signal net with two or more pins must carry wire
set net_count 0
set unrouted_count 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] eq "NULL"} {
    incr unrouted_count
  }
}
puts $signoff "== routing"
puts $signoff "nets $net_count"
puts $signoff "unrouted_nets $unrouted_count"

# Power at the slow corner, in mW
set power [sta::design_power [sta::find_scene [lindex $::env(CORNERS) 0]]]
puts $signoff "== power [lindex $::env(CORNERS) 0]"
puts $signoff [format "internal_mw %.3f" [expr {[lindex $power 0] * 1e3}]]
puts $signoff [format "switching_mw %.3f" [expr {[lindex $power 1] * 1e3}]]
puts $signoff [format "leakage_mw %.3f" [expr {[lindex $power 2] * 1e3}]]
puts $signoff [format "total_mw %.3f" [expr {[lindex $power 3] * 1e3}]]
puts $signoff "== end"
close $signoff
puts "sign-off figures in $signoff_path"
