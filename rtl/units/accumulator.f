// accumulator
../tbs_accumulator_bank.sv
../tbs_accumulator_rmw.sv
../tbs_accumulator_ownership.sv
../tbs_accumulator.sv
