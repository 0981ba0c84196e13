# Elastic buffer of the resampler at four chips and N = 4, bounded to 16 cycles: the buffer
# fills from reset in three cycles and every chip, slip record and capture end leaves within
# nine, so each one that enters in the first seven cycles is followed to its end. At N = 4 a
# whole capture can slip within six cycles, so the spare end entry is inside the bound.
[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top tbs_resampler_elastic_formal tbs_pkg.sv tbs_resampler_pkg.sv tbs_resampler_elastic.sv tbs_resampler_elastic_formal.sv
prep -flatten -top tbs_resampler_elastic_formal

[files]
../../rtl/tbs_pkg.sv
../../rtl/tbs_resampler_pkg.sv
../../rtl/tbs_resampler_elastic.sv
tbs_resampler_elastic_formal.sv
