// firstpath checkers
tbs_firstpath_checker.sv
tbs_firstpath_scan_checker.sv
tbs_firstpath_context_checker.sv
tbs_firstpath_bind.sv
