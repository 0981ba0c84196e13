// ingress
../tbs_ingress.sv
