// Port trace monitor, bound into tbs_top
tbs_port_trace.sv
