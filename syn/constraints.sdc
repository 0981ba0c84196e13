# Timing constraints of tbs_top. ASAP7 works in picoseconds.

# Clock: 360 MHz
set clock_period 2777
create_clock -name clk -period $clock_period [get_ports clk]
# Jitter and margin against setup, skew margin alone against hold
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets
# The AXI peers and the converter launch and capture on clk. We give each side 30% of the
# period and take the peer's fastest clock-to-output (inputs) and its hold time (outputs) as
# the minimum delays.
set input_max_delay [expr {0.3 * $clock_period}]
set input_min_delay 40
set output_max_delay [expr {0.3 * $clock_period}]
set output_min_delay -30

set clock_ports [get_ports clk]
set data_inputs [delete_from_list [all_inputs] $clock_ports]

set_input_delay -clock clk -max $input_max_delay $data_inputs
set_input_delay -clock clk -min $input_min_delay $data_inputs
set_output_delay -clock clk -max $output_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]

# Unit inputs driven straight from a neighbour's register
# A unit laid out alone keeps 30% of the period on each port. Where the top drives an input
# straight from a register of the neighbouring unit, that neighbour spends only its
# clock-to-output delay and the wire, so the input may take 85% of the period and we budget
# 15% outside. Each entry below names its port and the register that drives it. The names
# exist only on a unit's own top, so in the whole-block synthesis the list matches nothing and
# every path between units is timed through both units' logic.
#   control_run_cfg: the run registers in force (force_*_q and stat_window_q of tbs_control_regs)
#   control_loop_cfg: the loop registers in force (force_loop_q of tbs_control_regs)
#   control_tracking_enable, control_ingress_run_start, control_resampler_capture_enable,
#   control_resampler_abort: registers of the same names in tbs_control_sequencer
#   control_resampler_end_request: lock_lost_q of tbs_control_sequencer
#   control_resampler_tag, control_resampler_tag_valid: registers of the same names in
#   tbs_control_contexts
# tbs_readout: control_ctx_cfg and control_ctx_status come from the context table's cfg_q and
# status_q, control_readout_ring and control_readout_ring_init from the ring registers
# (ring_force_*_q, ring_consumer_q, ring_init_q), compressor_readout_valid and
# compressor_readout_beat from the packer's out_valid_q and out_beat_q, and
# firstpath_readout_valid and firstpath_readout_toa from the estimator's output registers.
set registered_input_ports {
  control_run_cfg
  control_loop_cfg
  control_tracking_enable
  control_ingress_run_start
  control_resampler_capture_enable
  control_resampler_abort
  control_resampler_end_request
  control_resampler_tag
  control_resampler_tag_valid
  control_ctx_cfg*
  control_ctx_status*
  control_readout_ring*
  compressor_readout_valid
  compressor_readout_beat*
  firstpath_readout_valid
  firstpath_readout_toa*
}

# Code generator. Its neighbours also have ports of these names, as outputs or where other
# logic drives them, so the entries are taken only where the code generator's own take port
# shows that it is the top.
if {[llength [get_ports -quiet postcorr_codegen_main_take]] > 0} {
  # restart_q and slot_q of the correlator's code loader
  lappend registered_input_ports postcorr_codegen_main_restart postcorr_codegen_main_slot*
  lappend registered_input_ports postcorr_codegen_shadow_restart postcorr_codegen_shadow_slot*
  # restart_q of the acquisition unit
  lappend registered_input_ports acquisition_codegen_restart
  # the run in force, the force_*_q registers of the control registers
  lappend registered_input_ports control_run_cfg*
}
set registered_input_max_delay [expr {0.15 * $clock_period}]
foreach port_pattern $registered_input_ports {
  set matched_ports [get_ports -quiet $port_pattern]
  if {[llength $matched_ports] > 0} {
    set_input_delay -clock clk -max $registered_input_max_delay $matched_ports
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Asynchronous inputs
# At the top, rst_n only reaches the asynchronous clear of the reset synchronizer and trigger_in
# only the first flop of its two-flop synchronizer. Neither has a timing relation to clk, so both
# are false paths, and the reset that the synchronizer releases is timed like any other signal.
# A unit laid out alone takes its reset from that synchronizer, so there rst_n keeps its input
# delays and its recovery and removal checks. The trigger synchronizer sits in the control unit,
# which has a trigger_in port of its own, so the rule is keyed on the design's name.
# Synthesis gives the current design as an object and the router as a bare name.
set design_name [current_design]
if {![string is wordchar -strict $design_name]} {
  set design_name [get_name $design_name]
}
if {$design_name eq "tbs_top"} {
  set_false_path -from [get_ports {rst_n trigger_in}]
} elseif {$design_name eq "tbs_control"} {
  set_false_path -from [get_ports trigger_in]
}
