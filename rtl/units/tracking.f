// tracking
../tbs_tracking_pkg.sv
../tbs_tracking_cordic_pkg.sv
../tbs_tracking_fingers.sv
../tbs_tracking_cordic.sv
../tbs_tracking_vectors.sv
../tbs_tracking_loops.sv
../tbs_tracking.sv
