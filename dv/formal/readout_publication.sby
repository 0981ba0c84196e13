# Producer rules unbounded, slot rules bounded to 36 cycles, which hold two whole records
#
# producer: one slot per publication in ring order, by k-induction at depth 4, with the ring
# size as the one auxiliary invariant.
# bmc: every assertion of the harness holds in every run of 36 cycles from reset, with free
# captures and first-path results, free AW and W backpressure, and free B order, latency and
# response codes.
# cover: a second publication and a stub published after a good record at step 35, a ring halt
# at 32, and a B response of the second record while the first still has a burst open at 19.
#
# The harness has two payload entries, two header buffers and four wait entries, the smallest
# store the readout takes, so at most two records are in flight and their bursts and B
# responses can still finish in any order. A record is one payload beat and a three-beat
# header, the shortest there is. Left to simulation: the burst ID coming round past 16 with
# bursts outstanding and the ring wrapping past its last slot (readout tests
# slow_responses_wrap_ids, ring_full_discards and ring_wraps_address_space).
#
# The second record is published at step 35 at the earliest, so 36 cycles are the least that
# hold both records whole. The bound is costly: the last four steps take about 1, 3, 5 and 8
# minutes of solver time, and 34 cycles took 9.5 minutes against 20 for 36 on the loaded
# machine. The slot rules did not close without a bound. PDR on a cone with the W channel and
# the first-path answers cut free gave no answer in 17 minutes, nor did interpolation in ten,
# and k-induction at depth 12 fails its step from a state where the harness's bus shadow and the
# tracker disagree (a slot is published whose header has no OKAY response in the shadow).
# Closing them needs invariants that tie every open burst to its entry, its place in the done
# and AW queues and its ID.
#
# The cover task runs without AW and W backpressure, which only removes stalls. The producer and
# cover tasks map the model to single bits and keep only the cone of the properties, because
# smtbmc would otherwise carry every payload and header word (about 10,600 state bits against
# about 800). Words past a RAM's depth then read as free values, which no pointer reaches.
[tasks]
producer
bmc
cover

[options]
producer: mode prove
producer: depth 4
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 38

[engines]
producer: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
producer: read_slang -G SLOT_RULES=0 --top tbs_readout_publication_formal tbs_pkg.sv tbs_ram_1r1w.sv tbs_fifo.sv tbs_readout_pkg.sv tbs_readout_answers.sv tbs_readout_intake.sv tbs_readout_tracker.sv tbs_readout_writer.sv tbs_readout.sv tbs_readout_publication_formal.sv
bmc: read_slang --top tbs_readout_publication_formal tbs_pkg.sv tbs_ram_1r1w.sv tbs_fifo.sv tbs_readout_pkg.sv tbs_readout_answers.sv tbs_readout_intake.sv tbs_readout_tracker.sv tbs_readout_writer.sv tbs_readout.sv tbs_readout_publication_formal.sv
cover: read_slang -G BACKPRESSURE=0 --top tbs_readout_publication_formal tbs_pkg.sv tbs_ram_1r1w.sv tbs_fifo.sv tbs_readout_pkg.sv tbs_readout_answers.sv tbs_readout_intake.sv tbs_readout_tracker.sv tbs_readout_writer.sv tbs_readout.sv tbs_readout_publication_formal.sv
prep -top tbs_readout_publication_formal
~bmc: memory_map
~bmc: opt -fast
~bmc: techmap
~bmc: opt -fast
~bmc: select -set cone t:$check %ci*
~bmc: delete t:* @cone %d
~bmc: opt_clean -purge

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
