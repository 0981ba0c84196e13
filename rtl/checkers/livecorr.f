// livecorr checkers
tbs_livecorr_checker.sv
tbs_livecorr_bind.sv
