# Bounded to 30 cycles, which reaches a first publication (cycle 28), a stub and a halt
#
# bmc: every assertion of the harness holds in every run of 30 cycles from reset, with free AW
# and W backpressure and free B order, latency and response codes.
# cover: a publication, a stub publication, a ring halt, and a B response of the second record
# while the first record still has a burst open are each reached within the bound.
# abc pdr did not converge on this harness in 15 minutes, so the proof stays bounded.
# abc bmc3 finds a failure fast but its trace cannot be converted here; for a trace, rerun the
# bmc task with smtbmc yices, which is far slower on a passing run.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 30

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
