// keystream checkers
tbs_keystream_checker.sv
tbs_keystream_bank_checker.sv
tbs_keystream_bind.sv
