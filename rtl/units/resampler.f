// resampler
../tbs_resampler_pkg.sv
../tbs_resampler_nco.sv
../tbs_resampler_fir.sv
../tbs_resampler_product.sv
../tbs_resampler_horner.sv
../tbs_resampler_farrow.sv
../tbs_resampler_slots.sv
../tbs_resampler_pattern.sv
../tbs_resampler_numberer.sv
../tbs_resampler_elastic.sv
../tbs_resampler.sv
