// resampler checkers
tbs_resampler_checker.sv
tbs_resampler_pattern_checker.sv
tbs_resampler_bind.sv
