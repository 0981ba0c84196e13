// keystream
../tbs_keystream_sbox_pkg.sv
../tbs_keystream_aes.sv
../tbs_keystream_bank.sv
../tbs_keystream.sv
