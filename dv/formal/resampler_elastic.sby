# Elastic buffer of the resampler at four chips and N = 4
#
# prove: PDR proves without a bound that no two chips of one bank leave in a cycle, that no
# chip is duplicated, reordered or invented, that spare end entries are empty, and that every
# capture end leaves within nine cycles and none is invented.
# ages: the chips' departure bound (a kept chip outside a logged slip unit leaves within nine
# cycles) is bounded to 16 cycles, because PDR ran past 40 minutes on it without an answer and
# k-induction does not close. The buffer fills from reset in three cycles and every chip leaves
# within nine, so each chip that enters in the first seven cycles is followed to its departure.
# At N = 4 a whole capture can slip within six cycles.
# cover: a slip record, a spare end entry, a logged chip beside one that left, A and B leaving
# in one cycle and a capture end that waited.
[tasks]
prove
ages
cover

[options]
prove: mode prove
ages: mode bmc
ages: depth 16
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
ages: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D NO_DEPARTURE_BOUND --top tbs_resampler_elastic_formal tbs_pkg.sv tbs_resampler_pkg.sv tbs_resampler_elastic.sv tbs_resampler_elastic_formal.sv
ages: read_slang --top tbs_resampler_elastic_formal tbs_pkg.sv tbs_resampler_pkg.sv tbs_resampler_elastic.sv tbs_resampler_elastic_formal.sv
cover: read_slang --top tbs_resampler_elastic_formal tbs_pkg.sv tbs_resampler_pkg.sv tbs_resampler_elastic.sv tbs_resampler_elastic_formal.sv
prep -flatten -top tbs_resampler_elastic_formal

[files]
../../rtl/tbs_pkg.sv
../../rtl/tbs_resampler_pkg.sv
../../rtl/tbs_resampler_elastic.sv
tbs_resampler_elastic_formal.sv
