// derotator checkers
tbs_derotator_checker.sv
tbs_derotator_bind.sv
