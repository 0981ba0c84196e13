// derotator
../tbs_derotator.sv
