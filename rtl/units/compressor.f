// compressor
../tbs_compressor_pkg.sv
../tbs_compressor_round.sv
../tbs_compressor_stats.sv
../tbs_compressor_front.sv
../tbs_compressor_packer.sv
../tbs_compressor.sv
