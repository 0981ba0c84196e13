# tbs_fifo on flops, four words deep: count and order proven by induction
# sliced: the same with the output stage in two slices, each with its own read flag and pop
[tasks]
plain
sliced

[options]
mode prove
depth 12

[engines]
abc pdr

[script]
plain: read_slang --top tbs_fifo_formal tbs_fifo_formal.sv tbs_fifo.sv tbs_ram_1r1w.sv
sliced: read_slang --top tbs_fifo_formal -G SLICES=2 tbs_fifo_formal.sv tbs_fifo.sv tbs_ram_1r1w.sv
prep -top tbs_fifo_formal

[files]
tbs_fifo_formal.sv
../../rtl/tbs_fifo.sv
../../rtl/tbs_ram_1r1w.sv
