# Synthesis of one top at the slow corner, driven by tools/tools.mk

proc filelist_sources {path} {
  set sources {}
  set folder [file dirname [file normalize $path]]
  set stream [open $path]
  set words {}
  foreach line [split [read $stream] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}[string trim $line]
  }
  close $stream
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-F" || $word eq "-f"} {
      incr index
      lappend sources {*}[filelist_sources [file join $folder [lindex $words $index]]]
    } elseif {[string index $word 0] ne "-" && [string index $word 0] ne "+"} {
      lappend sources [file normalize [file join $folder $word]]
    }
  }
  return $sources
}

set top $::env(TBS_TOP)
set out $::env(TBS_OUT)
set_thread_count $::env(TBS_THREADS)

# Libraries: standard cells first, since the first sets the time unit, macros last
foreach library $::env(TBS_LIBS) {
  read_liberty $library
}

set_design_rules -same_polarity

# Units that are proven part by part
# Their parts keep the ports of the RTL and nothing crosses their borders, so each part's
# netlist can be proven against its own RTL. Where TBS_KEEP_REGISTERS is 1, equal and constant
# registers also stay apart, so with -same_polarity every register of the netlist has exactly
# one partner in the RTL, under the RTL's name. The first-path estimator goes without, because
# the constant registers it keeps block the pruning of the logic behind them and cost it a
# fifth more area.
if {[info exists ::env(TBS_KEEP_MODULES)] && $::env(TBS_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -ports {*}$::env(TBS_KEEP_MODULES)
  if {$::env(TBS_KEEP_REGISTERS)} {
    set_keep_registers
  }
}

set parameters {}
if {[info exists ::env(TBS_PARAMETERS)]} {
  foreach assignment $::env(TBS_PARAMETERS) {
    lappend parameters -parameter $assignment
  }
}
read_rtl -top $top {*}$parameters {*}[filelist_sources $::env(TBS_FILELIST)]
link_design $top
read_sdc $::env(TBS_SDC)

# Margin for the unplaced netlist
# gatesyn spends on area whatever time its layout estimate leaves, and that estimate counts the
# buffers, sizing and repair that layout will add. Aimed at the full period, the unplaced
# netlist then misses it on wide nets (left unbuffered) and long carry chains, by up to about
# 10% of the period. We aim at 90% of the period and buffer nets above 16 readers here, so the
# unplaced timing is met with that margin. The clock itself stays at the period of the SDC.
set_layout_estimate -figures {aim 0.9}
set_max_fanout 16 [current_design]

# Hold is left to the layout, where the clock tree exists
synthesize -stages $out/stages
write_verilog $out/$top.v
write_register_record -stored $out/registers.tsv

puts "==== area"
report_design_area
report_cell_usage
puts "==== setup"
report_wns -max
report_tns -max
report_checks -path_delay max -path_count 10 -format full
puts "==== end"
