# Producer and slot rules unbounded, by k-induction
#
# producer: one slot per publication in ring order, by k-induction at depth 4, with the ring
# size as the one auxiliary invariant.
# slots: every assertion of the harness, the slot rules included, by k-induction at depth 2,
# with free captures and first-path results, free AW and W backpressure, and free B order,
# latency (from the cycle after a burst completes) and response codes.
# cover: a second publication and a stub published after a good record at step 34, a ring halt
# at 31, and a B response of the second record while the first still has a burst open at 19.
#
# The harness has two payload entries, two header buffers and four wait entries, the smallest
# store the readout takes, and a ring of four slots, so up to three records are in flight and
# their bursts and B responses can still finish in any order. A record is one payload beat and a
# three-beat header, the shortest there is. The slot rules close only with the harness's
# invariants, which tie every record in flight to its slot in ring order, every burst to its
# record, its place in the AW queue or the writer's AW registers, its ID and the bus shadow, and
# the W side of every burst to the shadow's bursts waiting for data (dv/formal/README.rst). The
# ID count of 16 is the package's, so the ID wrap is inside the proof. Only the ring's wrap past the top of the address space is left to simulation
# (readout test ring_wraps_address_space).
#
# Every task maps the model to single bits and keeps only the cone of its properties, because
# smtbmc would otherwise carry every payload and header word. Words past a RAM's depth then
# read as free values, which no pointer reaches. The cover task leaves out the invariants.
#
# time limit: 1800 s
[tasks]
producer
slots
cover

[options]
producer: mode prove
producer: depth 4
slots: mode prove
slots: depth 2
cover: mode cover
cover: depth 38

[engines]
producer: smtbmc yices
slots: smtbmc bitwuzla
cover: smtbmc yices

[script]
producer: read_slang -G SLOT_RULES=0 --top tbs_readout_publication_formal tbs_pkg.sv tbs_ram_1r1w.sv tbs_fifo.sv tbs_readout_pkg.sv tbs_readout_answers.sv tbs_readout_intake.sv tbs_readout_tracker.sv tbs_readout_writer.sv tbs_readout.sv tbs_fifo_view_formal.sv tbs_readout_publication_formal.sv
slots: read_slang --top tbs_readout_publication_formal tbs_pkg.sv tbs_ram_1r1w.sv tbs_fifo.sv tbs_readout_pkg.sv tbs_readout_answers.sv tbs_readout_intake.sv tbs_readout_tracker.sv tbs_readout_writer.sv tbs_readout.sv tbs_fifo_view_formal.sv tbs_readout_publication_formal.sv
cover: read_slang -G BACKPRESSURE=0 -G INVARIANTS=0 --top tbs_readout_publication_formal tbs_pkg.sv tbs_ram_1r1w.sv tbs_fifo.sv tbs_readout_pkg.sv tbs_readout_answers.sv tbs_readout_intake.sv tbs_readout_tracker.sv tbs_readout_writer.sv tbs_readout.sv tbs_fifo_view_formal.sv tbs_readout_publication_formal.sv
prep -top tbs_readout_publication_formal
memory_map
opt -fast
techmap
opt -fast
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean -purge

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
tbs_fifo_view_formal.sv
tbs_readout_publication_formal.sv
