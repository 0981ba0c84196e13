# Hold repair behind the clock tree, without the cap on new buffers

# The flow's repair stops once its new buffers reach a fifth of the cells and leaves the rest
# of the misses. An input bit that reaches a register through little logic comes 40 ps after
# the clock edge at the port, while the tree reaches the register 130 ps to 270 ps later at BC
# (210 ps to 445 ps at WC), so a unit with wide input buses needs more buffers than that. Where
# misses remain, we run the repair again at the flow's margin with no cap. It sees every
# corner, and the repair on the global routes then only mends what the wires change.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}

set worst_hold [worst_slack -min]
puts [format "hold slack after the clock tree's repair: %.1f" $worst_hold]
if {$worst_hold < $hold_margin} {
  repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100 -verbose
  detailed_placement
  check_placement -verbose
  puts [format "hold slack after the uncapped repair: %.1f" [worst_slack -min]]
}
