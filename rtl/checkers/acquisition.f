// acquisition checkers
tbs_acquisition_checker.sv
tbs_acquisition_energy_checker.sv
tbs_acquisition_bind.sv
