// postcorr
../tbs_postcorr_pkg.sv
../tbs_postcorr_mac.sv
../tbs_postcorr_lane.sv
../tbs_postcorr_lane_array.sv
../tbs_postcorr_chip_fifo.sv
../tbs_postcorr_codeload.sv
../tbs_postcorr_sequencer.sv
../tbs_postcorr_dc.sv
../tbs_postcorr_holding.sv
../tbs_postcorr_drain.sv
../tbs_postcorr.sv
