// codegen
../tbs_codegen_engine.sv
../tbs_codegen.sv
