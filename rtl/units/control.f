// control
../tbs_control_pkg.sv
../tbs_control_counter.sv
../tbs_control_axil.sv
../tbs_control_commit.sv
../tbs_control_scramble.sv
../tbs_control_missrun.sv
../tbs_control_views.sv
../tbs_control_regs.sv
../tbs_control_sequencer.sv
../tbs_control_contexts.sv
../tbs_control_time.sv
../tbs_control.sv
