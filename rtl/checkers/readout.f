// readout checkers
tbs_readout_checker.sv
tbs_readout_page_checker.sv
tbs_readout_plan_checker.sv
tbs_readout_bind.sv
