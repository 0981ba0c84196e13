# Buffer ownership and per-bin order of the accumulator at four pairs a bank, by k-induction,
# against the post-correlator as built (see the assumptions in tbs_accumulator_ownership_props.sv)
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top tbs_accumulator_ownership_formal tbs_pkg.sv fakeregfile_128x64.sv tbs_ram_1r1w.sv tbs_accumulator_bank.sv tbs_accumulator_rmw.sv tbs_accumulator_ownership.sv tbs_accumulator.sv tbs_accumulator_ownership_props.sv tbs_accumulator_ownership_bind.sv tbs_accumulator_ownership_formal.sv
prep -top tbs_accumulator_ownership_formal

[files]
../../rtl/tbs_pkg.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/tbs_ram_1r1w.sv
../../rtl/tbs_accumulator_bank.sv
../../rtl/tbs_accumulator_rmw.sv
../../rtl/tbs_accumulator_ownership.sv
../../rtl/tbs_accumulator.sv
tbs_accumulator_ownership_props.sv
tbs_accumulator_ownership_bind.sv
tbs_accumulator_ownership_formal.sv
