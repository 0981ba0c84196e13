// tracking checkers
tbs_tracking_checker.sv
tbs_tracking_bind.sv
