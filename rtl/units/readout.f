// readout
../tbs_readout_pkg.sv
../tbs_readout_answers.sv
../tbs_readout_intake.sv
../tbs_readout_tracker.sv
../tbs_readout_writer.sv
../tbs_readout.sv
