// postcorr checkers
tbs_postcorr_checker.sv
tbs_postcorr_sums_checker.sv
tbs_postcorr_drain_checker.sv
tbs_postcorr_bind.sv
