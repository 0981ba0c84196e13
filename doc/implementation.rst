Tabernas-UWB implementation
===========================

The block is far over 40,000 cells, so we lay it out unit by unit. ``make pnr`` synthesizes
each unit alone at the slow corner, takes the netlist through the stock OpenROAD flow on ASAP7
with the router, checks the layout and proves the routed netlist equal to the unit's RTL. Every
unit shares one flow configuration (``syn/config.mk``, keyed on ``DESIGN_NAME`` where a unit
needs its own floorplan) and one constraint file (``syn/constraints.sdc``). The whole block is
synthesized and timed as one netlist by ``make synth``, and that netlist is the one the
gate-level tests run on (``make gate``).

A release runs ``make synth`` and then ``make pnr``. ``make pnr`` first compares
``PNR_DESIGNS`` with the units that ``tbs_top`` instantiates (every ``tbs_<name> u_<name>``
except the reset synchronizer) and stops at once if one is left out. It then runs
``make pnr-<unit>`` for every unit with ``make -k``, so a unit that fails does not keep the
others from running, and under ``make -jN`` the units run in parallel. The gate-level tests
come last, on the netlist of ``make synth``, and fail with "no netlist of tbs_top" if there is
none. Finally a table gives each unit's layout result, setup slack at WC, hold slack at BC and
equivalence result, and the gate-level result. A unit without a layout summary or an
equivalence result is listed as failed. ``make pnr`` fails if any row does.

An equivalence result counts only when the unit's proof exited with success, and for a unit
proven part by part every step of its ``summary.json`` must have passed. A single unit still
runs alone as ``make pnr-<unit>``.

Constraints
-----------

There is one clock, ``clk``, at 360 MHz (2,777 ps). Setup carries 50 ps of uncertainty for
jitter and margin and hold carries 10 ps. A unit laid out alone cannot see its neighbours, so
its ports get a share of the period for the logic on the other side.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - port
     - maximum delay
     - minimum delay
     - share of the period outside
   * - input (default)
     - 833 ps
     - 40 ps
     - 30%
   * - input driven straight from a neighbour's register (``registered_input_ports``)
     - 417 ps
     - 40 ps
     - 15%
   * - output
     - 833 ps
     - -30 ps
     - 30%

The minimum delays are the fastest clock-to-output of a peer (inputs) and a peer's hold time
(outputs), so every port is timed for hold as well as setup. ``registered_input_ports`` is
filled by the designers, and each entry must name a port that the top drives from a register
of the neighbouring unit with no logic in between. At the top these names match nothing, so
whole-block synthesis times every path between units through both units' logic.

Inputs are driven by a ``BUFx2`` and outputs carry 2 fF. ``rst_n`` of a unit comes from the
reset synchronizer at the top, so inside a unit it keeps its input delays and its recovery and
removal checks. In ``tbs_top`` ``rst_n`` and ``trigger_in`` are false paths into their
synchronizers. The trigger's synchronizer sits in the control unit, so ``trigger_in`` is a false
path there as well. The rule is keyed on the design's name rather than on its ports, because the
control unit has a ``trigger_in`` port of its own.

Synthesis
---------

Synthesis aims at 90% of the period and buffers every net of more than 16 readers. Left to
itself, the synthesis tool spends on area whatever time its own estimate of the layout leaves,
and that estimate already counts the buffers and repair that layout adds. Aimed at the full
period, the unplaced netlist misses it by up to a tenth, on long carry chains and on wide nets
that have no buffers yet. Both settings belong to synthesis alone. The constraints, and the
clock that every report times against, are the ones above.

Corners
-------

Setup is signed off at the slow corner (WC, SS, 0.63 V, 100 C) and hold at the fast corner
(BC, FF, 0.77 V, 25 C). Both checks are also run at the other corner, and a negative slack of
either kind at either corner fails the layout. The flow repairs hold itself, after the clock
tree and again on the global routes, against both corners at once. Hold is never fixed in the
RTL.

Behind the clock tree the flow's repair stops once its new buffers reach a fifth of the cells.
That is too few for a unit with wide input buses. An input bit that reaches a register through
little logic arrives 40 ps after the clock edge at the port, while the tree reaches the register
130 ps to 270 ps later at BC (210 ps to 445 ps at WC), so each such bit needs a chain of hold
buffers. In the readout the capped repair leaves misses of up to 379 ps at WC, more than the
repair on the global routes can close within its own cap. Wherever misses remain behind the
clock tree, ``syn/hold_repair.tcl`` therefore runs the repair again without the cap, at the
flow's margin. A unit whose first repair closes hold is not touched by it.

Every unit shares one floorplan setting, a core at 35% utilization, with its pins on every
second track of the die edge. The control unit is the exception for pins. It hands each of the
eight contexts' whole capture set to the back end, the scrambler fields included, which is 8,076
pins, more than every second track of its edge holds (5,628 positions), so ``syn/config.mk``
places its pins on every track instead.

Sign-off checks
---------------

At the end of the flow ``syn/signoff.tcl`` writes ``6_signoff.rpt`` in the unit's report
folder. It holds setup and hold worst and total slack for each corner, cells without fillers,
taps and decaps, cell area against core area, the signal nets and how many have no wire, and
power at the slow corner from the extracted parasitics. The layout check then fails the unit
on any of the following:

* a negative setup or hold slack at WC or BC,
* a router DRC violation in the router's metrics or its DRC report, or one that the router
  found but left out of its count (``detailedroute__route__drc_errors_not_counted``),
* an antenna violation on a net or pin after detailed routing, or an antenna report that is
  not empty although both counts are zero,
* a max slew or max capacitance violation in the final report, whose counts must match the
  flow's final metrics,
* a signal net of two or more pins without wire,
* a port of the final netlist without both a minimum and a maximum delay in the final SDC, or
  with a minimum not below its maximum,
* a figure that is not finite or is larger than 1e20 in size, which is what the timer gives
  for a design with no constrained path,
* a key given twice in one section of the sign-off report, or a metric that the check reads
  given twice with different values,
* a missing report, section or metric, or a line of the sign-off report it cannot read.

The flow writes some metrics once per corner, so a metric that repeats with one value is
accepted. Max fanout violations are counted in ``layout_summary.txt`` but never fail a unit,
because neither the requirements nor the platform set a fanout limit.

Equivalence
-----------

The routed netlist (``6_final.v``) of each unit is proven equal to the unit's RTL by the
equivalence checker, with the register-file macros compared at their pins. The run starts from
two clocks of ``rst_n``, and only a proof counts, so an undecided run fails like a
counterexample. ``make equiv-<unit>`` repeats the proof of a unit that is already laid out.

Nine units are proven whole in one run. The compressor, the post-correlator, the first-path
estimator and the readout give no answer within an hour that way (the readout's flat netlist
stopped undecided after 3,121 s with 1,267 registers unmatched), and in the post-correlator 990
registers of the netlist find no partner in the RTL. The keystream generator was proven whole
in earlier releases, but on the current flow its flat run found no relation between the
registers within its share of the hour (2,829 s). Flat synthesis joins equal registers (824 in the
post-correlator), drops constant ones and optimizes across the submodules, so the checker has
to find the state mapping of a large unit by itself. We therefore prove these five units part
by part. Their layout is synthesized with the unit's main submodules kept as hierarchy, with the
ports of the RTL and no logic moved across them. ``make synth-<unit>`` stays flat, because the
synthesis table gives its figures. The proof then takes three kinds of run, each with a wall
limit of its own (``EQUIV_BUDGET``, 1,800 s, and ``EQUIV_RUN_BUDGET``, 5,400 s, for the whole
unit):

* Each kept part's netlist against the part's RTL. A part with parameters is built once for
  each set of them, so the estimator's context is proven twice, once with ``CTX_ID`` 0 and
  once with 1.
* The unit's top against its RTL, with the proven parts as black boxes that are compared at
  their pins.
* The routed netlist, which the layout flattens, against the synthesized netlist, register by
  register. The layout only buffers, resizes and adds the clock tree, so every register keeps
  its name and this run takes seconds.

Together these show that the routed netlist can stand in for the RTL. The checker's claim is
one-way and starts from reset: whatever state the netlist powers up in, after two clocks of
``rst_n`` it behaves as the RTL does from some power-up state of its own. The runs can fail. With one AND gate
of the compressor's statistics changed to an OR in a copy of its synthesized netlist, the
statistics run and the run against the routed netlist both end not equivalent (exit 1), and the
other parts still pass. Every part takes the unit's own ``rst_n``, so a reset of the unit is a
reset of each part. In the compressor, the post-correlator and the readout synthesis also keeps
equal and constant registers apart, so every register of the netlist has exactly one partner in the RTL
under the RTL's name. In a flat synthesis of the estimator this raises the area from 59,115 um2
to 71,104 um2, so there synthesis may still join or drop registers, and the checker proves those
from reset.

Where the RTL leaves a value open, the netlist may give any value there. That is a read past
the last entry of a flop RAM whose depth is not a power of two (the compressor's nine-entry pair
queue, the post-correlator's ten-entry holding queue, the estimator's 160-entry order queue and
six-entry queues in the readout's intake and tracker), which the pointers never reach from reset. The summary of each run
(``build/equiv/<unit>/summary.txt``) marks such parts as ``x open``.

The references of the estimator's scan, snapshot and context once held open values too, none of
which a run could reach. A register that two or more branches load, and that holds otherwise,
was read as a choice between those loads with an open default, which only the hold ever
covered. That was so for the scan's circle position, the snapshot's replay and fold steps, and
the context's state registers and removal images. Each now takes one value under one enable,
the context's through a next-state block. The scan's window start, 9 - pick + climb, lies
between 2 and 12, but the reference read the line past its end for starts of 13 to 15. The
window is now picked by comparing the pick and the climb with each of their values, so every
read of the line has a constant index. The references of the estimator's parts now hold no
open value, so their netlists must agree with them on every value.

Keeping the parts costs area, because synthesis can no longer prune or share logic across
their borders or join registers. The compressor grows from 6,707 um2 flat to 6,999 um2, the
post-correlator from 37,215 um2 to 37,747 um2, the estimator from 59,908 um2 to 74,995 um2 and
the readout from 9,961 um2 to 10,077 um2 (``make synth-<unit>`` against the synthesis of
``make pnr-<unit>``). The keystream generator's kept netlist comes out slightly smaller than its
flat one (2,234 um2 against 2,315 um2). Before placement the kept netlists miss the clock by
173 ps, 325 ps, 429 ps, 158 ps and 164 ps, and every layout meets it at both corners.
Leaving the four snapshots in the top's proof saved less than 900 um2 when we tried it, so they
stay apart.

The estimator's multiplier array is proven in five parts: its issue stage (the grant, the
coefficient lookup and the issue registers), the 35 lanes (one module), path removal, amplitude
scaling and the array itself with those as boxes. Proven in one piece with only its lanes as
boxes, the array gave no answer in 30 minutes in every release since 1.1. Cut into stages, each proved
within about five minutes except the amplitude's product of the 35-lane total by the
reciprocal's three constant 16-bit chunks, which gave no answer in ten minutes even alone
(1,512 cells). We therefore write each chunk's product as the sum of the total shifted to
each set bit of the chunk. That is the same arithmetic, synthesis builds it in slightly fewer
cells (1,438), and the checker proves this form alone in 152 s. The removal and scaling stages alone,
with the product in this form, still left the rest of the array undecided after 13 minutes, so
the issue stage became a part as well. Synthesized alone with these parts kept, the array's
top then proved in 44 s and the issue stage in 148 s. In the estimator's own synthesis for
layout every part proves, the scaling in 59 s, but the array's top over them still gives no
answer within its 1,800 s, with four compare points left open. The parts of the estimator were
proven on the synthesis of one layout run, and the routed netlist of the layout in the table
below against the synthesis of its own run, which is the same file byte for byte. The
keystream generator keeps its AES engine (``tbs_keystream_aes``) as its one part.

.. list-table::
   :header-rows: 1
   :widths: 16 38 16 30

   * - unit
     - parts proven alone
     - netlist proven
     - result (``make pnr-<unit>``)
   * - ``tbs_compressor``
     - front, statistics, rounding (eight instances, one module), packer
     - routed
     - every run exit 0, 100 s in all (statistics 81 s). Layout of 54,811 cells, setup
       slack 429.8 ps at WC, hold slack 14.9 ps at BC, no router DRC
   * - ``tbs_postcorr``
     - sequencer, code loader, lane array (128 lanes), DC lane, holding buffer
     - routed
     - every run exit 0, 310 s in all (lane array 188 s, routed netlist 52 s). Layout of
       290,391 cells, setup slack 250.9 ps at WC, hold slack 9.9 ps at BC, no router DRC
   * - ``tbs_firstpath``
     - intake, snapshot (four instances, one module), context (two variants), multiplier
       array with its issue stage, lanes, removal and scaling as boxes, issue stage, array lane
       (35 instances, one module), removal, scaling, scan
     - routed, but for the array's own top
     - top 37 s (x open), intake 1,498 s, snapshot 16 s, contexts 14 s each, array issue
       stage 46 s, removal 11 s, scaling 59 s, array lane 2 s, scan 116 s and routed netlist
       38 s, each exit 0. The array over its proven parts gives no answer (1,795 s, four
       compare points open). Layout of 774,336 cells, setup slack 283.2 ps at WC, hold slack
       14.1 ps at BC, no router DRC, 12 slew violations
   * - ``tbs_readout``
     - intake, tracker, writer (the payload FIFO and the register-file wrappers stay in the
       top)
     - routed
     - every run exit 0, 30 s in all (intake and tracker 9 s each). Layout of 51,845 cells,
       setup slack 599.5 ps at WC, hold slack 5.1 ps at BC, no router DRC
   * - ``tbs_keystream``
     - AES engine
     - routed
     - every run exit 0, 22 s in all (top 12 s, AES engine 7 s, routed netlist 2 s). Layout
       of 24,025 cells, setup slack 323.8 ps at WC, hold slack 23.1 ps at BC, no router DRC

Macros
------

The accumulator holds 32 and the readout 21 ``fakeregfile_128x64`` register files (one read
and one write port, 8.36 um by 33.6 um). Each has 210 signal pins on M4, 24 nm squares at a
pitch of 0.144 um along one long edge. Its own M4 supply stripes are 96 nm wide, 0.384 um
apart, and start 24 nm inside the pin column. The flow's macro placer puts the macros with a
halo of 2 um, and their supply comes from the platform's macro grid, which ties their M4
stripes to the M5 straps.

A stripe that wide needs 72 nm of space on M4, so the pins already sit closer to the stripes
than the rules allow. The router's checker does not count that, but it does count any metal
the router adds there. A V4 via has an M4 pad 46 nm long, and the router likes to drop one on
the pin from the nearest M5 track. Every via on a track less than 11 nm outside the macro
brings spacing, end-of-line or short faults against the nearest stripe, and on a track inside
the macro the pad reaches past the pin itself. Without a remedy the fault count therefore
depends on where the placer happens to put each macro against the M5 tracks. In one routing
iteration of the readout, the six macros whose nearest outside track was 23 nm to 46 nm from
the pin centres had two faults or fewer each, while eleven of the other thirteen had 32 to 443
each.

Wider halos and a sparser core do not help, because the faults sit on the pins themselves. Nor
does asking the router to keep vias inside M4 pins (``VIA_IN_PIN_MIN_LAYER`` and
``VIA_IN_PIN_MAX_LAYER`` at M4), which leaves the readout's fault counts unchanged in each of
its first five iterations. What clears them is an M5 keep-out over every pin column. Before
global routing, ``syn/macro_pin_keepout.tcl`` adds an M5 routing obstruction from each macro's
pin edge 0.1 um inwards, running 0.1 um past the first and last pin. No via can then land on a
pin, so the router runs each pin out on M4 along its own track and goes up outside the macro,
where the pad is clear of the stripes. Where an M5 supply strap already crosses the column, the
keep-out stops short of it, since the strap keeps vias off those pins itself and a keep-out
drawn over it would show up as a short in a full DRC check. The keep-out costs two M5 tracks
along each pin edge and leaves M5 over the rest of the macro free. It acts on every macro of
every unit, and units without macros are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - floorplan (``make layout-<unit>``)
     - ``tbs_accumulator``
     - ``tbs_readout``
   * - 2 um halo, core at 35%
     - 6,140 router faults, flow stopped at extraction
     - 314 router faults, every one at a pin edge (four macros)
   * - 8 um halo beside the pin edges, 4 um above and below
     - 5,418 router faults (5,351 within 0.6 um of a pin edge) and unrouted nets, with the
       core at 12%
     - 630 router faults (four macros)
   * - 2 um halo, core at 35%, M5 keep-out over the pin columns
     - no router fault, every net routed, setup slack 594 ps at WC, hold slack 24.3 ps at BC
     - no router fault, every net routed, setup slack 954 ps at WC, hold slack 4.7 ps at BC
       (19 macros)

The first two readout rows come from a readout with four register files. With the 19 that the
readout had later, the first row's settings leave 1,857 router faults after eight
iterations, every one within 0.6 um of a pin edge, and that run was stopped there. The last
row's layouts were made from an earlier version of the RTL, and a full DRC check of each with
the router's own checker found no violation.

On the RTL as it stands, with synthesis aimed at 90% of the period, ``make pnr-tbs_accumulator``
and ``make pnr-tbs_readout`` route both units with no router fault and prove both routed
netlists equal to their RTL. The accumulator passes the layout check with 748 ps of setup slack
at WC and 13.3 ps of hold slack at BC, the readout with 600 ps of setup slack at WC and 5.1 ps
of hold slack at BC. The full DRC check has not been run on these layouts.

Gate-level tests
----------------

``make gate`` runs two cocotb entries on the synthesized whole block, with the PDK's
behavioural cell models, the project's own macro model (``rtl/macros/``) and no specify blocks.
Every register and memory starts unknown.

* ``gate_reset_from_unknown`` drives nothing for 3 ns and checks that the outputs are still
  unknown, then holds ``rst_n`` low for 8 cycles with the clock running. From the first edge
  after release, for 1,200 cycles, every AXI valid, ready and response and ``irq`` must be
  known, the write master must stay idle and ``irq`` low. STATUS must then read READY and
  IDLE, IRQ_STATUS zero and ID its reset value, each with every bit known.
* ``gate_bring_up`` is the top-level ``BringUp`` test unchanged: a raw shared-reference capture
  of a 15-chip m-sequence through a two-path channel, checked bit for bit against the model.

On the final RTL the netlist has 1,289,848 cells. Both entries pass. The simulator took up to
14.3 GB (18.3 GB on an earlier netlist of about 1,075,000 cells) and, with four threads
(``TBS_SIM_THREADS=4``) on a machine shared with a proof, simulated 3,394 ns of
``gate_reset_from_unknown`` in 768 s and 4,688 ns of ``gate_bring_up`` in 1,188 s, about 33
minutes in all, run one at a time.
