# Bounded to 34 cycles, which no longer hold two whole records: see the last paragraph
#
# bmc: every assertion of the harness holds in every run of 34 cycles from reset, with free
# captures and first-path results, free AW and W backpressure, and free B order, latency and
# response codes.
# cover: a ring halt and a B response of the second record while the first still has a burst
# open are reached within the bound (the halt at cycle 31, the B response at 19).
#
# The harness has two payload entries, two header buffers and four wait entries, so at most two
# records are ever in flight on the bus. Left to simulation: the burst ID coming round past 16
# with bursts outstanding and the ring wrapping past its last slot (readout tests
# slow_responses_wrap_ids, ring_full_discards and ring_wraps_address_space).
# abc pdr did not converge on this harness in 45 minutes, and k-induction (smtbmc, depth 20)
# passed its base case but had not finished the induction step after 15 minutes, so the proof
# stays bounded.
#
# Since the readout keeps waiting records apart from the bus side and registers its B inputs,
# the first publication comes later and the second is not reached within 34 cycles, so the two
# cover points of a second publication fail and the bound covers one whole record only. The bmc
# task still passes at 34 cycles (six minutes of solver time); a cover run to 42 cycles had not
# reached step 32 after 17 minutes, so a deeper bound needs a smaller harness.
# known issue (cover): a second publication is not reached within the 34-cycle bound
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 34
cover: mode cover
cover: depth 34

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top tbs_readout_publication_formal tbs_pkg.sv tbs_ram_1r1w.sv tbs_fifo.sv tbs_readout_pkg.sv tbs_readout_answers.sv tbs_readout_intake.sv tbs_readout_tracker.sv tbs_readout_writer.sv tbs_readout.sv tbs_readout_publication_formal.sv
prep -top tbs_readout_publication_formal

[files]
../../rtl/tbs_pkg.sv
../../rtl/tbs_ram_1r1w.sv
../../rtl/tbs_fifo.sv
../../rtl/tbs_readout_pkg.sv
../../rtl/tbs_readout_answers.sv
../../rtl/tbs_readout_intake.sv
../../rtl/tbs_readout_tracker.sv
../../rtl/tbs_readout_writer.sv
../../rtl/tbs_readout.sv
tbs_readout_publication_formal.sv
