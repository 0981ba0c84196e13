// livecorr
../tbs_livecorr_lane.sv
../tbs_livecorr_front.sv
../tbs_livecorr.sv
