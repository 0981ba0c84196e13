// Shared wrappers
../tbs_ram_1r1w.sv
../tbs_sync.sv
../tbs_reset_sync.sv
../tbs_fifo.sv
