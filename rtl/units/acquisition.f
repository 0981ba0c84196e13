// acquisition
../tbs_acquisition_multiply.sv
../tbs_acquisition_replica.sv
../tbs_acquisition_lanes.sv
../tbs_acquisition_energy.sv
../tbs_acquisition.sv
