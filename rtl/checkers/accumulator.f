// accumulator checkers
tbs_accumulator_checker.sv
tbs_accumulator_bind.sv
