# Bounded to 34 cycles, which hold two whole records: the second is published at cycle 31 at the earliest
#
# bmc: every assertion of the harness holds in every run of 34 cycles from reset, with free
# captures and first-path results, free AW and W backpressure, and free B order, latency and
# response codes.
# cover: a second publication, a stub published as the second record after a good first one, a
# ring halt, and a B response of the second record while the first still has a burst open are
# each reached within the bound (the last at cycle 19, the halt at 28, both publications at 31).
#
# The record table has two entries, so at most two records are ever in flight. With three cycles
# to spare after the earliest second publication, the bound checks every order in which the two
# records' bursts and B responses can finish, with either record failing its payload or its
# header, in every run that completes them. Later records meet in the same ways with the table
# pointers, burst IDs and ring slots shifted. Left to simulation: the burst ID coming round past
# 16 with bursts outstanding and the ring wrapping past its last slot (readout tests
# slow_responses_wrap_ids, ring_full_discards and ring_wraps_address_space).
# abc pdr did not converge on this harness in 45 minutes, and k-induction (smtbmc, depth 20)
# passed its base case but had not finished the induction step after 15 minutes, so the proof
# stays bounded.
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
read_slang --top tbs_readout_publication_formal tbs_pkg.sv tbs_ram_1r1w.sv tbs_fifo.sv tbs_readout_pkg.sv tbs_readout_intake.sv tbs_readout_tracker.sv tbs_readout_writer.sv tbs_readout.sv tbs_readout_publication_formal.sv
prep -top tbs_readout_publication_formal

[files]
../../rtl/tbs_pkg.sv
../../rtl/tbs_ram_1r1w.sv
../../rtl/tbs_fifo.sv
../../rtl/tbs_readout_pkg.sv
../../rtl/tbs_readout_intake.sv
../../rtl/tbs_readout_tracker.sv
../../rtl/tbs_readout_writer.sv
../../rtl/tbs_readout.sv
tbs_readout_publication_formal.sv
