// Shared wrapper checkers
tbs_ram_1r1w_checker.sv
tbs_fifo_checker.sv
tbs_reset_sync_checker.sv
tbs_sync_checker.sv
tbs_common_bind.sv
