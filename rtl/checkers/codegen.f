// codegen checkers
tbs_codegen_checker.sv
tbs_codegen_bind.sv
