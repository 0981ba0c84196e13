// compressor checkers
tbs_compressor_checker.sv
tbs_compressor_bind.sv
