// ingress checkers
tbs_ingress_checker.sv
tbs_ingress_bind.sv
