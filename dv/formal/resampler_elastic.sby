# Elastic buffer of the resampler at four chips and N = 4
#
# prove: k-induction proves without a bound that no two chips of one bank leave in a cycle,
# that no chip is duplicated, reordered or invented, that spare end entries are empty, and that
# every capture end leaves within eleven cycles of its offer and none is invented. The
# harness's invariants make every property inductive at depth four.
# ages: k-induction for a kept chip outside a logged slip unit leaving within eleven cycles and
# for the slip log never overflowing, with every property of prove. Its base case passes to
# depth eight and its induction step does not close yet, because the slip log's bound under
# the judged admission has no inductive invariant.
# cover: a slip record, a spare end entry, a logged chip beside one that left, A and B leaving
# in one cycle and a capture end that waited.
#
# prove took 83 to 124 s and cover 70 s on a loaded machine, ages 3 to 6 min to its failed
# step. The limits leave several times that, because the CI machine runs the proofs beside the
# tests.
# time limit: 900 s
[tasks]
prove
ages
cover

[options]
prove: mode prove
prove: depth 4
ages: mode prove
ages: depth 8
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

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
