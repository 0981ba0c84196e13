// ingress checkers
tbs_beat_checker.sv
tbs_ingress_checker.sv
tbs_ingress_bind.sv
