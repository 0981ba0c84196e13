// control checkers
tbs_control_checker.sv
tbs_control_counter_checker.sv
tbs_control_bind.sv
