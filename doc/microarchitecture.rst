Tabernas-UWB microarchitecture
==============================

The block is a chain of units on one clock. Their boundaries, the nets between them and the
shared types are fixed in ``rtl/tbs_top.sv`` and ``rtl/tbs_pkg.sv``, and both sides of each
internal interface must keep the rules given below. Every stream handshake is valid/ready. A
transfer happens in a cycle with both high, and valid, once high, stays high with its payload
unchanged until the transfer.

Sample chain
------------

``sample_beat_t`` carries one cycle of four chip samples from the ingress through the
derotator to the resampler. ``valid`` is the converter's ``adc_valid``, delayed. The
ingress sets ``run_start`` on the first valid beat after ``control_ingress_run_start`` and
stamps every beat with ``time_stamp``, the timestamp counter value of the cycle in which its
samples were at the port. ``clip_count`` accumulates the clipped rail values of every stage
so far. There is no backpressure anywhere in this chain.

The derotator restarts its lane phases on a ``run_start`` beat. The resampler restarts its
timing NCO and chip counter on the same beat, latching step, phase, N and the bin offset. A
run start that finds a capture open closes it and reports it as aborted.

``tracking_derotator_freq`` is a signed correction in ``CARRIER_FREQ`` units, held from an
update on, and ``tracking_derotator_phase`` is added once to the first valid beat after an
update. ``tracking_resampler_rate`` and ``tracking_resampler_phase`` are signed, in units of
2^-32 sample. The rate is held and added to the step, and the phase is added once. The resampler
clears its corrections at a run start, and the derotator leaves that to the loop.

Acquisition and tracking
------------------------

``control_loop_cfg`` (``loop_cfg_t``) carries the committed acquisition and loop settings.
Like ``control_run_cfg`` it is loaded when a run starts and holds for the whole run, so a
run-level commit takes effect only when RESTART starts the run again.

``control_acquisition_enable`` is high while a tracking run is in ACQUIRE, PULL_IN, RUN,
STOPPING or RESTART. ``control_tracking_enable`` is high in PULL_IN and RUN, and in STOPPING or
RESTART when the run came there from PULL_IN or RUN, so a capture that completes during RESTART
is still tracked. A RESTART from ACQUIRE keeps the loops off. A commit a few cycles into ACQUIRE
would otherwise start them on chips of the previous run, still aligned to its lock and ahead of
the run-start beat, and the fingers would begin a period there. Control raises the
acquisition enable no later than the ``control_ingress_run_start`` pulse that begins ACQUIRE, so
the run-start beat always finds acquisition enabled. Acquisition reads ``ingress_derotator_beat``
and starts a search on a run-start beat that it sees while enabled. When its enable falls it
returns to idle at once.

``acquisition_control_lock`` is a level, high from the declaration of code lock until the loss
count drops it or the enable falls. In the cycle it rises, ``acquisition_resampler_align`` carries
the alignment for one cycle. The resampler applies it, as it does a phase correction, to the
first valid beat on ``derotator_resampler_beat`` in the cycle of the pulse or later: the
instants of that beat and of every later one move ``half_sample`` samples, and the chips of that
beat and of every later one get the bin delta and ``aligned`` on ``resampler_tracking_chip``. A
run-start beat drops a pending alignment. Chips numbered before the aligned beat keep their old
bins, which is harmless because no capture is open before RUN.

``resampler_tracking_chip[0..2]`` are the chips of one Farrow output beat, lane 0 the oldest,
taken after the numberer and ahead of the elastic buffer, valid on lanes 0 .. n-1 only. Every
chip of the run appears there, inside captures or not. There is no backpressure. Each chip's
``capture`` field names the capture that holds it, with ``valid`` set only inside a capture that
took a context. A chip reaches this port in the same cycle as the numberer's start or end report
of a capture it opens or closes reaches control.

``tracking_acquisition_prompt`` is valid for one cycle per code period with the period's prompt
power and the ``capture`` field of the period's last chip. It leaves 9 cycles after that chip
reaches the tracking unit while the replica stream is valid, later by the cycles the fingers'
chip FIFO waits for it.

``acquisition_control_period`` carries one decision per period tested in lock whose last chip
lies in a capture: the capture's tag, whether the period missed, and the low 8 bits of the run
period of its last chip (``run_period_low``, which the resampler puts on every tracking chip and
the prompt power carries along). It is valid for one cycle, exactly 11 cycles after the
prompt, and the period that declares a loss is the last one before ``acquisition_control_lock``
falls. Control registers it and counts it into the context of that
tag (see the specification, Missed periods). ``tracking_control_carrier_lock`` and
``tracking_control_code_lock`` are the lock monitor's flags, and the sequencer moves from
PULL_IN to RUN in the first cycle both are high. ``acquisition_control_status`` and
``tracking_control_status`` feed the status registers.

Acquisition answers every prompt power with a verdict on ``acquisition_tracking_verdict_valid``,
``acquisition_tracking_verdict_miss`` and ``acquisition_tracking_verdict_period``, in the cycle
its decision would leave (11 cycles after the prompt), whether or not the period was tested.
The miss bit is set only for a tested period that missed, and the period is the prompt's
``run_period_low``. The verdict line is flushed by a run start or a falling enable, never by a
loss, so the loops keep getting verdicts through STOPPING and RESTART. The tracking unit keeps
each queued period's ``run_period_low`` and finds its verdict by it. The low bits differ across
the eight-entry queue, and a verdict that finds no queued period is dropped. While
``control_capture_cfg.scramble.enable`` is set, the head of the queue joins an update block only
once its verdict is in, and a withheld period leaves the queue unsummed. In the FLL stage a
verdict comes a few cycles ahead of its period's CORDIC result, which the checker asserts.
Both units read the pattern from ``control_capture_cfg``, the set in force, and acquisition
also takes ``P_S`` and the commit's ``P_S * N`` from it.

On ``control_ingress_run_start`` in tracking mode the tracking unit clears its state and sends
one update with zero frequency, rate and phase corrections, which reaches the derotator before
the run-start beat does. Loop updates are single-cycle pulses on ``tracking_derotator_update``
and ``tracking_resampler_update`` with the new values on the same cycle. An FLL update leaves
about 30 cycles after the last chip of its period reaches the tracking unit, and a PLL or DLL
update 36 to 42 cycles after the last chip of its block, or 16 more while a pattern is
committed, because the block then waits for its last period's verdict. At N = 15 that is
several periods, which the gain choice must allow for.

Acquisition owns the acquisition engine of the code generator and tracking the tracking engine.
Both use slot 0 of ``control_run_cfg``. Each restarts its engine when its enable rises or a
run-start pulse arrives, and waits for the engine's ``valid`` before it pairs chips.

Chip numberer and control
-------------------------

``control_resampler_capture_enable`` is high while the sequencer wants captures.
``control_resampler_run_open`` is high from a run's begin until the run can take no more captures,
which is at STOP, ABORT, a run-level commit, a lost lock or the run's end. The numberer arms the
run when its run-start beat arrives while the run is open, and disarms it as soon as the run
closes. Captures start only in an armed run, so chips of an old run still in the chain never open
a capture. A counted run whose enable falls at its count and rises again for a capture the
accumulator dropped stays armed and takes that capture. The numberer reports each run-start beat
on ``resampler_control_run_started`` a cycle after it, and the sequencer holds the next run in
PENDING until the last run's beat has been reported. A beat therefore never arrives in a later
run, and a run that closed before its beat arrived leaves nothing armed. The wait is seen only
when ``adc_valid`` has been low since the last run began. A capture can start only on a chip with
bin 0, and only while enable is high. On the ``run_start``
beat with enable high, capture 0 starts on chip 0. At every later period boundary the running
capture either continues, ends (P periods done, or ``control_resampler_end_request`` high) or
gives way to the next one, which starts on the same boundary when enable is still high.

At a capture start the resampler takes ``control_resampler_tag`` if
``control_resampler_tag_valid`` is high and signals ``resampler_control_start`` with that
tag and the timestamp. Control loads the start's capture set into context ``tag`` in that
cycle and offers a new tag from the next cycle. That set is ``control_capture_cfg`` except
just after the end of a scrambler hold (see Scrambled slots in the numberer). The resampler
latches P from the same set at the start. If ``tag_valid`` is low the capture is dropped: the
resampler raises ``resampler_control_dropped`` (its tag field is unused) and discards that
capture's chips for P periods.

The resampler decides a start in cycle d from the enable and the offered tag of that
cycle and reports it in cycle d + 2 at the latest. Control keeps the offered tag and the
enable stable for those cycles, or accepts a report of a tag it offered up to two cycles
earlier. Two starts or drops are at least five cycles apart. A capture starts only on a bin-0
chip, and two bin-0 chips of a run lie at least 15 chips apart, which at the smallest supported
step of 1.5 samples is 22.5 samples and so more than five beats of four.

``resampler_control_end`` is raised when the capture's last chip has been numbered, with
the number of complete periods. ``control_resampler_abort`` ends the capture the resampler
has open at once, whatever control believes is running. The resampler reports the tag it
closed on ``resampler_control_aborted`` within four cycles, never before that capture's
start report, and reports nothing when no capture was open. Chips already numbered for it
still flow, and the accumulator discards them because control then sends
``control_accumulator_abort`` with the reported tag. No end mark is sent for an aborted
capture. The resampler is the authority on which capture an abort closed, so an abort that
lands on a capture boundary can never close one capture in control and another in the
chain.

``readout_control_busy`` is high while the readout holds any record it has not yet
published or discarded, including records whose context it has already released and records
that wait for first-path answers. A capture the readout discarded at the ring does not make it
busy, even while its answers are still to come.

``STATUS.READOUT_BUSY``, which refuses RING_INIT, is high while ``readout_control_busy`` is high
or a context whose capture has ended, and was not dropped, is still allocated. A capture that is
still accumulating therefore leaves it low. The readout raises its busy flag only in the cycle
after a record's first payload beat, while the RING_INIT pulse reaches it in the cycle after the
write, so control counts a record as in flight from the end of its capture. That keeps a first
beat and an accepted RING_INIT from ever meeting.

Control keeps the record size, in 16-byte beats, of the committed set and of the capture set in
force. The shadow set's size takes two flop stages after a shadow write, which the three cycles
between register writes cover, and an accepted COMMIT copies it. The size in force follows every
load of the set in force in the same cycle, and a capture start stores it in the capture's
context. COMMIT compares the new set's size with the stride in force, or with the new stride when
the same write carries RING_INIT. It needs no look at the live contexts, because it leaves the
stride as it is, and a RING_INIT in the same write checks them.

A RING_INIT must hold the committed record and the record of every live context. Comparing
eight stored sizes in the cycle of the write would put a three-level tree of 14-bit compares in
front of the write decode, so a tree with a register after its first level keeps the maximum over
the allocated contexts, two cycles behind the table. The size of a start is held apart for the
two cycles after it, and a start in the cycle of the write is compared with the size in force,
so every context that is live in that cycle counts. Two starts are at least five cycles apart,
so one held size is enough. A context that has just been freed counts for two more cycles, when
its record is in flight anyway. The control checker works out every context's record size from
its configuration and asserts that it matches the stored size at the load, that no context is
loaded with a record above the stride in force once a commit has reached the set in force, and
that no accepted RING_INIT leaves a live context's record above the new stride.

A RING_INIT that travels with a COMMIT must also hold the shadow set's record, so the shadow size
is compared with the new stride apart from the field checks. The committed size in that check is
still the one from before the write, because a capture start in the same cycle takes that set and
it stays committed when the COMMIT fails. A refused RING_INIT refuses the whole write, and the
COMMIT in it counts as refused and sets ``COMMIT_ERROR``. The checker needs no extra property
for the combined write, because a capture that takes the old set is checked against the stride in
force at its load.

``resampler_control_slip``, ``_gap`` and ``_clip`` report events against the capture that
owns them. Control adds them into the context's status. Slip and gap events may occur in
the same cycle as a start or an end of another capture.

A period decision is counted into its context one cycle after it arrives, so it is in the status
22 cycles after the last chip of its period reached the tracking unit, which for a capture's
last period with D = 0 is 22 cycles after the end report. The readout copies the status on the
capture's last payload beat, which needs the capture's chips to pass the elastic buffer and the
accumulator and the correlator to finish its last pass. In the limit test at N = 15 that copy
comes at the earliest 42 cycles after the end report for K = 1 and 69 cycles after it for K = 4.
The control checker asserts both sides in every test: a decision for an ended capture arrives
within 32 cycles of its end report, a context is released no sooner than 34 cycles after it, and
no decision names a context in its release cycle or the cycle before, which is the copy cycle.
The 10 cycles between 22 and 32 allow for the fingers' FIFO waiting on the replica.

Control counts every dropped capture in the record of the next capture to start after it. The
numberer's drops and aborts are seen in capture order, and they go into a count of drops since the
last start, which the next start copies into its context. The accumulator sees a capture only once
its first chip has passed the elastic buffer, which can hold 32 chips (16 cycles), and the live
correlator reports its drop after the capture's end, so at N = 19, P = 2 with a slipping buffer the
next capture has often started when the drop arrives. Control therefore keeps, for each context,
the tag of the capture that started after it. A drop, with the count that the dropped capture
carried, is added to that follower's context a cycle later, or goes into the count since the last
start when no capture has started since. A start in the cycle of the drop counts as the follower.
When the follower has itself been dropped by then (a scrambled capture's late result-bank drop
after the accumulator dropped the periodic capture behind it), the count moves on to the
follower's own follower a cycle later, and when it has been aborted it goes to the next start.
The accumulator and the live correlator each have their own hand register, and two hands into one
context add together. The checker asserts that a hand never has to move on in the cycle of a new
drop from its own source. Every hand lands long before the readout copies the follower's header,
because the follower's chips pass the accumulator only after those of the dropped capture, and the
checker asserts that no hand reaches a context in its copy cycle or later.

A context is freed when the readout releases it, when an abort report names it, or, for a capture
the accumulator dropped, 40 cycles after the numberer ended it. The wait keeps the tag from being
offered to a new capture while a decision of the dropped one may still be on its way. An abort is
followed by IDLE and the 32 quiet cycles of PENDING, so an aborted capture's late decisions find
its context free and are ignored.

Control counters
----------------

Every wide counter of the control unit is a ``tbs_control_counter``: the counts of started and
dropped captures, slips and published and discarded records, and the 57-bit cycle count behind the
timestamp. The counter is cut into 16-bit segments, and only the lowest one adds the step (one,
or up to two drops a cycle). An upper segment steps when a carry leaves the lowest segment and
every segment between is all ones. It then takes its increment from flops that follow it every
cycle, and the all-ones flags also sit in flops. No carry chain is therefore longer than 16 bits,
and the counter meets the clock even when synthesis builds it from the smallest gates.

The count is exact in every cycle, with no carry left pending, so a register read or a timestamp
taken in the cycle of a carry is right. The flops of an upper segment lag it by a cycle just after
it steps. That is harmless because it can only step again after the lowest segment has wrapped
once more, at least 21,845 cycles later at the largest step of three. The lowest segment's
all-ones flag is worked out from the stored count and the step, so it is never stale. The
counter's checker compares the count with the sum of its steps in every cycle and asserts that no
segment steps from a stale flop.

A context's clip count adds in its low 16 bits in the same way and saturates at 2^32 - 1. The
trigger timestamp takes the two synchronizer cycles off the low 16 bits of the cycle count and
borrows from a copy of the upper bits kept from before the last carry.

Elastic buffer to accumulator
-----------------------------

``resampler_accumulator_valid[1:0]`` qualifies ``resampler_accumulator_chip[1:0]``. Chip 0 is
older than chip 1, valid[1] is never high without valid[0], and the two are consecutive
admitted chips of the stream, so they never fall on the same bank. There is no ready: the
accumulator takes up to two chips every cycle. ``capture_start`` is set on the first chip of
a capture, ``capture_end`` on its last, ``period_start`` on the first chip of each period.
Chips outside any capture never enter the elastic buffer, so they never reach the
accumulator. An end mark may sit on a zero-valued chip (see the specification, Elastic buffer
and slips). Slip events of a capture can follow its end event by a few cycles, because the
slip log drains one entry a cycle.

The buffer takes its admission decision through registers, in four steps. The intake
registers the numberer's lanes together with the lanes that start a unit and, for each lane,
the entries that the kept units of its cycle need up to and including it, with the six
reserve entries and the spare added. None of this depends on the free count. In the next
cycle each lane's unit is judged by one compare of the registered free count against its
registered need, and the verdicts are registered. Admission then walks the three lanes with
those verdicts, moves the pointers and the count, logs the slips and moves the
marks. The admitted chips wait one more cycle in a stage that keeps every lane's chip as it
came and builds the slots, and the departure reads them from there until they land in one of
the 39 entries. A chip therefore reaches the accumulator port four cycles after the numberer
offers it, at the earliest, two cycles later than when admission read the free count
directly. The free count the judgement reads does not yet hold the units judged in the
cycle before, and the six reserve entries stand for them.

Accumulator and post-correlator
-------------------------------

The accumulator owns two buffers. Each has four banks (on-time even, on-time odd, mid-chip
even, mid-chip odd) of 512 words of ``bin_t`` (52 bits), word i of an even bank holding bin
2i and of an odd bank bin 2i+1, and two wrap registers that hold bin N-1 for odd N. Each
bank is four ``tbs_ram_1r1w`` of 128 x 52 bits, which map onto fakeregfile_128x64 macros.

Every read of a bank is decided a cycle before it reaches the macros, and each of the 32
macros has its own registered copy of the read address and read enable, so the row decode
and the choice between requests sit in front of those registers and not in front of the
macro pins. An accumulation read is steered to its lane in
the chip's input stage (s0), and a post-correlator request is taken straight from the port.
The request register picks the post-correlator's address when that request is for the
bank's buffer. This is exact because accumulation and the post-correlator never read one
buffer in the same cycle (see the rules below). The read port's latency is unchanged.

A buffer is ACCUMULATE (clean and idle, or accumulating) or CORRELATE (queued, correlating
or clearing). When the last chip of a capture has entered the read-modify-write pipeline,
the buffer becomes CORRELATE, and from the next cycle a job is offered on
``accumulator_postcorr_job_*`` with its tag. The capture's last writes may still be in flight
then. An aborted capture's buffer also becomes CORRELATE and its job has ``clear_only`` set.
A capture start that finds no clean buffer is dropped (``accumulator_control_dropped``).
``accumulator_control_clean`` is high while a clean ACCUMULATE buffer exists.

The post-correlator reads a CORRELATE buffer through the read port. A request
(``postcorr_accumulator_read_valid``, ``_buffer``, ``_pair``) asks for pair i, which is bins
2i and 2i+1 of the on-time and mid-chip banks. The data returns exactly
``ACC_READ_LATENCY`` cycles later on ``accumulator_postcorr_read_*`` with
``accumulator_postcorr_read_valid``, element 0 being bin 2i and element 1 bin 2i+1. For odd N
the pair (N-1)/2 returns bin N-1 from the wrap register in element 0 and zero in
element 1. One request can be made every cycle. ``_clear`` asks the accumulator to write zero
to every bin the request reads, after reading it, so the correlator's last pass leaves the
buffer clean. ``postcorr_accumulator_release_*`` is raised once, at least one cycle after the
last clear request of the job, and the buffer returns to ACCUMULATE. It already counts as clean
in the release cycle, so a capture whose first chip reaches the accumulator in that cycle gets
it. A clear-only job is served by the post-correlator with one clearing read of each pair 0 to
(N-1)/2 of the aborted capture's N, which covers every bin the capture can have written and,
for odd N, the wrap register. It produces no taps. N comes from the capture's context, which
the abort has already freed. The job is normally looked up a few cycles after the abort, and
no capture can load the context before a new run begins, at least 32 cycles later. Behind a
scrambled result's drain the job can wait far longer, and a new run may then take the context
first, but a new N needs a run change, which waits until no buffer is correlating, so that
capture has the same N. The checkers assert the timing and that the lookup gets the aborted
capture's N. A clear-only job therefore holds the
post-correlator for ceil(N/2) cycles, no longer than one pass of one code, and the aborted
buffer is clean long before a run of the same N, started at once, needs it.

Both per-bin orders follow from two rules that the post-correlator keeps:

* its first read request of a job comes at least two cycles after it took the job, and
* it makes no read request of a buffer in the cycle in which it releases that buffer.

A chip's sum is written three cycles after the chip entered the pipeline, so the last write of
a capture has landed by the time the earliest read reaches the banks, one cycle after its
request. A clearing read writes its zero in the cycle after its request, which is at the latest
the release cycle, and the first chip of a capture started in the release cycle reads its word
a cycle later. It therefore finds the word cleared and never meets that read on a bank port.
The rules hold for any order of reads, and they are the only assumptions about read timing in
the formal proof of the accumulator.

The table follows one capture from the cycle h in which its last chip sits in the
accumulator's input register, with the post-correlator idle and the job's first code window
already filled (see below). R is the number of read requests of the job, K x ceil(N/2) x
ceil(N/128) for a correlation job and ceil(N/2) for a clear-only job.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - cycle
     - event
   * - h
     - Hand-over. The buffer becomes CORRELATE.
   * - h + 1
     - Job offered and taken.
   * - h + 2, h + 3
     - The job's tag, buffer and fields are registered and looked up in the context.
   * - h + 5
     - First read request. The capture's last write landed two cycles earlier.
   * - h + 4 + R
     - Last read request, clearing.
   * - h + 5 + R
     - Release. The buffer is clean.

The next capture that needs the buffer is two captures later, and its first chip arrives in
cycle h + L + 1 for captures of L = P x N / 2 cycles. With D = R + 5 + E, where E is the
number of cycles lost at code switches, the slack is L + 1 - D cycles, and a slip shortens a
capture by one cycle. At the gap-free limit P = 2K x ceil(N/128), and for N of 128 or less, L
is K x N and R is K x ceil(N/2), so the slack is K x floor(N/2) - 4 - E. At N = 15 and K = 1
the capture lasts 15 cycles, R is 8 and the slack is 3 cycles.

Code switches cost cycles only at small N. Let T be the cycles from an engine's restart to its
first chips (at most 4 for a memory code that restarts alone, 1 for an LFSR code),
F = ceil((N+2)/3) the fill and P = ceil(N/2) the pass. Code 1 of a job that took a fill of code
0 over is loaded only when the job is taken, and its first request comes 6 + T + F cycles
after that, against 4 + P for a back-to-back start, so it waits W1 = max(0, 2 + T + F - P)
cycles. The engine for code k + 1, for k of 1 or more, is restarted ceil(N/3) cycles after code
k - 1's first request, when it has queued the last chip of code k - 1. This is before the swap
to code k, and the switch from code k to code k + 1 waits S = max(0, 2 + ceil(N/3) + T + F - 2P)
cycles. So E = W1 + (K - 2) x S for K of 2 or more. With T = 4 the worst case is four memory
codes:

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 26 26

   * - N
     - W1
     - S
     - slack at K = 2
     - slack at K = 4
   * - 15
     - 4
     - 1
     - 6
     - 18
   * - 16
     - 4
     - 2
     - 8
     - 20
   * - 17, 18
     - 4
     - 1
     - 8, 10
     - 22, 26
   * - 19
     - 3
     - 0
     - 11
     - 29
   * - 20
     - 4
     - 1
     - 12
     - 30
   * - 21 to 30
     - 2 or 3
     - 0
     - 13 or more
     - 33 or more
   * - 31 to 38
     - 0 to 2
     - 0
     - 25 or more
     - 55 or more
   * - 39 and up
     - 0
     - 0
     - 34 or more
     - 72 or more

The gap-free limit therefore holds with room to spare. An LFSR code has T = 1, so its waits
are 3 cycles shorter. The limit tests with four memory codes (``top_limit_15_memory``,
``top_limit_31_memory`` and ``top_limit_127_memory``) run 150 to 200 captures at the limit under
backpressure and drop none.

Code windows are filled by two engines of the code generator that take turns. The engine that
filled the shadow window for code k goes on feeding code k's chips through its own 16-chip
queue for all of the code's passes, while the other engine fills the window for code k + 1. An
engine is restarted for its next code as soon as it has put the last chip of its previous code
into its queue and that code has been swapped in, which comes before the code's last pass ends.
So at most two loads are outstanding, even when the holding bank holds the lanes at N of 16 or
less and an engine could queue a whole code before its swap. So at a swap to code k, only the
engine that fed code k - 1 restarts, for code k + 1, and it has done so before the swap. It
starts the fill at the swap, or when its first chips come if that is later (the switch costs
above). A restart is also held until the other engine shows its first chips, so the
correlator's engines always restart alone and the 4-cycle bound of a lone restart holds. Only
the acquisition and tracking engines can restart beside them, and they do so only when a run
starts. That can meet a correlation only when a tracking run starts while captures from before
it (an earlier run, or the same run before a lost lock) are still being correlated. One switch
can then take up to 8 cycles longer, but the new run accumulates nothing until it has locked,
so no capture is lost.

The post-correlator can start a job soon after taking it only if its shadow window already
holds code 0, because filling it takes ceil((N+2)/3) cycles after the engine's first chips.
Once every code of the queued jobs has been loaded, the loader therefore fills code 0 of the
next job ahead of time, with slot 0 and N taken from ``control_run_cfg``, and the fill may
wait through idle time. The next correlation job takes the fill over if its N matches. The
fill is thrown away when N or slot 0 in ``control_run_cfg`` changes, when a code-memory write
(``control_codegen_mem_write``) could have changed a memory slot's chips, and when a
correlation job arrives that cannot take it. Run settings and the write strobe are registered
on the way in and act two cycles later, and a fill started in that gap is thrown away too, so
a fill never uses old chips. A fill thrown away before it has finished leaves its engine's queue
alone, because that queue may still feed the engine's previous code.

Each of the four sums of a lane (on-time and mid-chip, I and Q) adds its two products in one
update through a carry-save row and three 12-bit adders. The carry out of the low and the middle
part is registered and enters the next part at the following update, so the decoded chip copy
drives at most a 12-bit ripple in its cycle. The sum register is therefore short of up to two
owed carries, of weight 2^12 and 2^24, and the owed carries travel with the sum. At the end of a
pass the lane's holding register takes the three parts and both carries in one cycle, and the
holding bank's add stage adds the carries together with the floor term, so every tap leaves
exact and no extra cycle is spent at a pass end. A restart drops the carries owed to the old
sum, and a cycle without an update keeps them. The DC lanes add their owed carries when they
copy their sums aside for the floor removal.

Code streams
------------

Each of the four stream engines of the code generator gives a sequential run of one slot's
chips. ``<user>_codegen_restart`` with ``_slot`` restarts the engine at chip 0 of that slot.
``codegen_<user>_chip[0..2]`` are the next three chips, chip 0 first, valid while
``codegen_<user>_valid`` is high. ``<user>_codegen_take`` (0..3) consumes that many chips in
the cycle, and the following cycle shows the next ones. Take must be 0 while valid is low.
The period is the run's N: after chip N-1 comes chip 0 again. An LFSR slot's first
chips are valid the cycle after a restart.

A memory engine prefetches 16-chip words into a 64-chip ring, and it keeps the words holding
the code's first and last chips, so a period wrap costs no read. The code memory is split
into an even-word and an odd-word bank of 32 words each, with a read port per bank, so two
words are read every cycle. Each bank serves one read a cycle, chosen round-robin among the
engines whose next word it holds and a register read. An engine holding fewer than 16 chips
goes first, then a register read that has waited 4 cycles, then the other engines, then a
newer register read. A register read that has waited 24 cycles goes ahead of every engine, so
its data comes back within 25 cycles.

After a restart a memory engine holds its chips back until 16 are buffered, or the whole period
when N is below 16, which takes at most two reads from any base. Its first chips are valid
within 4 cycles when it restarts alone and within 12 when it restarts in a group, so every
consumer waits for valid. A restart is alone when no other memory engine restarts in the same
cycle or is still waiting for its first chips, and none restarts before its own first chips.
Four engines at three chips a cycle need 12 chips a cycle, and the two banks give up to 32, a
little less when a read stops at a period wrap. The kept words matter most at N = 18 from a
base on the last chip of a word. Such a code spans three words, of which only the middle one
is read again in every period, and four engines on it keep one bank busy in about two cycles
of three (0.67 to 0.68 reads a cycle in ``codegen_bandwidth``). Reading all three words every
period would need more reads than the bank has. Once valid, an engine is never starved while
it takes up to three chips a cycle, also in the first period after all four restart together
and with register reads going on. The correlator relies on this, because it
fills a code window at three chips a cycle during the previous code's pass of ceil(N/2) cycles.
At two chips a cycle the fill of N + 2 chips would take a cycle longer than the pass, so every
code switch at N of 128 or less would cost at least one cycle, even with the restart hidden.

Tap stream
----------

``tap_pair_t`` carries taps ``index`` and ``index + 1`` of code ``code`` (on-time and
mid-chip), ``index`` even. For odd N the last transfer of a code has ``upper_valid`` low.
Taps of a code come in order 0..N-1, codes in order 0..K-1, and ``code_last`` and
``capture_last`` mark the last transfer of a code and of the capture. ``floor_applied`` is
high when floor removal was requested for the slot and applied. The post-correlator stalls
only when its holding bank has not drained.

Payload stream
--------------

``payload_beat_t`` carries one 128-bit record beat in the order it sits in the payload, code
after code. ``code_last`` and ``capture_last`` mark the last beat of a code and of the
capture, and the code's ``noise_mean`` and ``peak_power`` (float32) are valid on its last beat.
The readout decides ring space on a capture's first beat and writes the header after its
last. It releases the context (``readout_control_release``) once it has copied the header
fields from ``control_ctx_cfg`` and ``control_ctx_status``.

First-path results
------------------

The compressor sends each code's integer noise mean (``noise_result_t``, the sum of the tap
powers in the noise window shifted right by ``NOISE_LOG2``) to the first-path estimator no
earlier than the cycle after the code's last tap transfer and no later than 64 cycles after it.
The estimator matches a mean to the code with its tag and slot whose last tap transfer came
before it, so the mean must also arrive before the last tap transfer of the next code with the
same tag and slot. A snapshot keeps the first such mean and ignores later ones, so the mean of a
refused code with the tag and slot of a held code, which always comes after the held code's own,
is dropped. The compressor's mean follows the last tap by 7 cycles, and two codes with one tag
are at least a whole capture apart, so this always holds. The estimator answers every code of
every capture with one ``toa_result_t``, in code order. ``computed`` is low when it had no room
for the code (see the specification, First path), when the noise mean did not come or when an
amplitude was out of range. The estimator reads the code length from the context at the code's
first tap. It answers captures the readout discards as well, so the readout matches results to
captures by order and not by tag. Each result goes to the oldest capture still missing results,
and the results of codes the readout has given up are dropped by count. The readout releases the
context on the capture's last payload beat and holds the header until all K results have arrived
or the capture is given up. The estimator must therefore take every context setting it needs
before that beat, and it must answer every code exactly once, because one missing or extra
result would shift every later match.

Inside the compressor
---------------------

The compressor lays each transfer of the tap stream out as four lanes in tap order. In chip
spacing these are R[t] and R[t+1] with lanes 2 and 3 empty, and in half-chip spacing R[t], M[t],
R[t+1] and M[t+1]. The spacing is read from the context of the transfer's tag as it enters, and
the format at the exponent search. A tap past the code's end (``upper_valid`` low) enters as zero, so it
needs no exponent, and it packs as zero in every format. The mid-chip taps of a chip-spacing
capture are never read.

Each value is compared with the 24 bounds at which its mantissa, rounded once to nearest even,
still fits 13 bits. The OR of these comparisons over a tap, or over a block, is a thermometer
whose length is the exponent, so the exponent always comes from the unrounded values. A block
is eight transfers in chip spacing and four in half-chip spacing, and a block-float transfer
waits in a delay line until the last transfer of its block has passed the search. The first
two lanes wait in a line of nine entries. Lanes 2 and 3 are used in half-chip spacing only, so
they wait in a line of five entries of their own, which is enough for a block of four. Each
mantissa is then rounded once, in two stages, by a shift that keeps the guard and sticky bits
and then the increment. Because the exponent makes the result fit, the increment never carries
out of the mantissa.

The packer makes one beat a cycle at most. The table gives its rates with the readout always
ready.

.. list-table::
   :header-rows: 1

   * - format
     - chip spacing
     - half-chip spacing
   * - raw
     - 9 beats per 8 transfers
     - 9 beats per 4 transfers
   * - per-tap float
     - 1 beat per 2 transfers
     - 1 beat per transfer
   * - block float
     - 4 beats per 8 transfers
     - 4 beats per 4 transfers

A raw transfer is 9 slices of 16 bits in chip spacing and 18 in half-chip spacing. The hold
register keeps up to 18 slices and is zero above its fill. A transfer, or a zero pad that
completes a code's last group of 16 taps, is taken only while the hold keeps at most one beat,
and a beat leaves in every cycle in which the hold and the taken transfer make one. Raw output
therefore runs at one beat a cycle and holds the tap stream back through
``compressor_postcorr_ready`` (for 5 cycles in 9 in half-chip spacing). Every group fills
exactly 9 beats, so a beat never carries taps of two codes. Block floats are assembled in a
16-tap register and leave as four beats from an emit register while the next block assembles,
so both float formats take a transfer every cycle in either spacing, with two exceptions. A
block's last transfer is taken only as the previous block's last beat leaves, so a block of
fewer than four transfers (the last block of a code such as N = 17) stops the back for up to
three cycles. And where half-chip transfers follow chip-spacing block floats, the five entries
of lanes 2 and 3 can fill while their oldest transfer still waits behind up to four chip
transfers in the main line. In both cases the delay line fills and ``compressor_postcorr_ready``
falls for a few cycles.

The statistics watch the on-time taps at the input handshake and never stall it, so a code's
noise mean, peak and first-path noise result are the same in both spacings and come at the
same latency. A scrambled capture takes its noise window from the context's
``scramble.noise_start`` and ``scramble.noise_log2``. Its match flag is found beside the float32
results: four 18 x 16 products of the integer mean and ``scramble.match_factor`` in the
leading-one stage, and in the float stage one three-input sum that takes them from the peak
power shifted left by 8, whose sign gives the flag. The even products do not overlap each other,
nor do the odd ones, so each pair enters the sum as one word. The comparison is exact on the
72-bit powers. The flag waits in the results queue
with the code's float32 mean and peak. The float32 results wait in a queue of four codes until the code's last beat is
made, and the input is held while four codes have ended and not yet been packed. Raw output is
the only reason the compressor holds the tap stream back on its own. Otherwise it does so only
after the readout has refused a beat, until the backlog has drained, and the checker asserts
this.

Inside the readout
------------------

A record passes through three kinds of entry, always in capture order. A payload entry (16 of
them) is taken on the first beat together with the ring slot and is held until every payload
burst has its B response. The record's slot address, K and payload error then move into the
done queue. A wait entry (128 of them, in the intake) is taken on the first beat too and keeps
the context's header fields, each code's statistics and TOA, and a computed bit per code. Once
the capture's last beat is in and its answers are in (or it was given up), the intake builds
the header into one of 16 header buffers, one beat a cycle, and gives the wait entry back. The
header scheduler pairs the oldest built header with the head of the done queue, so a header
always follows every B response of its own payload, and header entries retire strictly in
order after their own B responses. A record in the done queue still holds either a wait entry
or a header buffer, so the queue (144 entries) never fills.

The record's size follows its own format and tap spacing. For each of the eight contexts the
intake keeps the payload beat count (9 x ceil(T/16), ceil(T/4) or 4 x ceil(T/16) beats a code,
times K, where T is N, or 2N in half-chip spacing), formed in two registered steps from the
context, so the count goes to the tracker with the slot request on the first beat. The largest
record, raw in half-chip spacing at N = 1024 and K = 4, has 4,608 payload beats and 73,824
bytes, so the count and the burst scheduler's beats-left register have 13 bits. Slot addresses add the 24-bit stride to the low 24 address bits, which holds every
stride the specification allows. The spacing goes into the wait entry on the last beat like the
format and lands in bit 57 of header beat 0. A stub keeps it, because the stub rewrite changes
only the flags and the code words.

A record larger than the stride in force is refused on its first beat like one that finds the
ring full. The intake keeps, for each of the eight contexts, the record size in beats (formed
from the context in two registered steps) and a registered flag that it fits the stride of the
last RING_INIT, so the slot decision only picks a flag by tag. The flags take a new stride in
the RING_INIT cycle itself and follow a context change three cycles later. Control loads a
context at its capture start, long before its first beat, and the checker asserts the three
cycles.

The intake takes one beat a cycle whenever the payload FIFO has room, across capture boundaries
as well. A first beat waits only for a payload entry, a wait entry, the end of a RING_INIT
cycle, or the three cycles after reset in which the size flags settle. In half-chip spacing the
compressor sends a float payload at one beat a cycle for the whole of a code's correlation, and
raw payloads come as fast, so while W is refused the FIFO fills and the readout holds the
stream. The hold reaches the holding bank and slows the correlator, and it must end within the
correlator's margin at the gap-free limit. The unit tests run the half-chip shapes of the
specification's gap-free table (N = 15 to 1023, K = 1 and 4, all but N = 1023 with K = 4) at
their limit and W share. They check that no beat is held while the FIFO has room, that W never
idles with a beat queued, and that every record is taken within its capture's time. At N = 1023
and K = 1 the stream is held for about three quarters of the run. The rule entries
(``readout_rule_*``) run every row of the budget table below and N = 15 to 34 with K = 1 to 4
in every format and both spacings at P_min, with W refused in one stretch and B at 4, 32 or 64
cycles. They count the ready W cycles that carry nothing while a payload beat has been in the
readout for four cycles or more, or while a header could go (six cycles after its build and
nine after the last B response of its own and every earlier record's payload). Those must be
none, except inside a payload burst planned on its first beat and up to two cycles after a
header piece of one or two beats, because the header scheduler takes three cycles from one
header burst to the next. The long entries run 1,000 to 6,000 captures into a ring of the
specification's size and check that the delay from a capture's end to its publication does
not grow.

We count held wait entries, and when 120 or more are held, the builder is idle and the oldest
held capture is closed and still misses results, that capture is given up. Its unanswered codes
are added to a skip count, and that many results are dropped from the head of the result queue
before the next one is matched. The store of header fields, statistics and TOAs sits behind
the RAM wrapper (12 register-file macros in all), and the done queue and the closed-capture
queue take three more.

Each burst is planned once and handed out twice. When the tracker plans a burst it pushes the
burst's descriptor to the writer's W side and its address into a six-entry AW queue in the same
cycle, without waiting for an ID. Only the AW queue's head waits for the next ID to be free and
for fewer than 16 bursts to be outstanding. W can therefore play planned bursts while an older
burst still holds the next ID. The AW queue and the writer's two AW registers hold at most six
bursts together, which is how far W leads AW, and with awready high the queue alone holds all
six.

At the specified W share the bus has almost no slack. Raw output at N = 15, K = 4 (case A in
the table below) has 180 ready cycles in every 256 for 179.2 beats, and block float at N = 16,
K = 1 (case B) has exactly 112 for 112. Every ready cycle in which W carries nothing while a
beat could legally go is lost for good, and the backlog of unsent headers, the wait for
publication and the ring slots held then grow until a capture is dropped. AXI4 W data cannot
interleave, so W must never wait inside a burst for payload still to come while a header could
go. The tracker plans bursts by the following rules:

* A payload burst is planned at its full length (16 beats, the room to the 4 KB boundary or the
  beats left, whichever is least) once all its beats are in the FIFO. The tracker counts the
  unclaimed beats and keeps a flag, formed from the count's next state, that they cover the
  next full burst, so the plan reads a register and waits for no compare.
* A record that arrives while the burst scheduler is idle takes its first burst from values
  formed ahead for the next slot, one set for each header size (three to six beats), so its
  first beat reaches W four cycles after it reaches the readout, like any other beat.
* When the writer holds at most one planned burst (the lull) and no full payload burst is
  ready, a header goes once every payload burst of its record has its B response. Where a 4 KB
  boundary cuts a header in two, the second part goes right behind the first whatever the
  lull, and the writer counts the two parts as one planned burst. The lull is a register,
  formed from the next counts.
* At the lull with neither a full burst nor a header ready, a short burst takes exactly the
  beats in the FIFO. It ends before the full burst would, so inside the page and the record,
  and the next length is formed from registers in the same cycle. Short bursts are planned only
  while fewer than 16 bursts are planned and not yet answered. Past that, the full burst is
  planned on its first beat and W plays the rest as they arrive, which is the one case in
  which W waits for payload. The count of unclaimed beats then goes negative by up to a burst
  less one beat.
* A header that has waited 256 cycles goes first. While eight or more header buffers hold
  unsent headers, a header goes first at the lull. If the full payload burst is then shorter
  than eight beats, full payload bursts also wait for the lull, and there headers and payload
  bursts take turns.

The limit on short bursts and the turns are both there for the burst IDs. An ID is free again
two cycles after its B response, and W leads AW by at most six bursts, so a burst can start on
W only about 71 cycles after the burst 22 places before it ended: 64 cycles to the B response,
then the B register, the ID table, the AW queue's head, the AW register, the lead and the three
cycles from plan to W. Any 22 bursts in a row must therefore carry about 71 beats, 3.3 on
average. Short bursts of one or two beats would break that, hence the limit. Case B's bursts
are 4 payload beats and 3 header beats. If a refusal ends with nine full payload bursts
planned, the headers follow them in a run, and in the second half of the ready stretch W plays
three beats for every ID that comes back, one every four cycles. Taking turns keeps the average
at 3.5 throughout, and sends at most one header ahead of a full payload burst. Bursts of eight
beats or more never bind the IDs, so they are still planned as soon as they are full. Late
first-path answers can leave a backlog of headers, and holding long payload bursts back for it
would leave payload in the FIFO when a refusal starts, which then holds the correlator (block
float in half-chip spacing at N = 15, K = 3 with answers about 1,000 cycles late drops a
capture that way).

The budget at the limit, for W refused in one stretch of ``(1 - f) x 256`` cycles and B at 64
cycles, is in the table below. Payload comes at the compressor's pace: raw a beat a cycle, per-tap
float in chip spacing a beat every other cycle, block float in chip spacing four beats back to back
for every 16 taps, and every float a beat a cycle in half-chip spacing. The FIFO must hold the
payload that arrives while W is refused on top of what is still queued when the refusal starts,
which is at most a part burst that waits behind a header. The IDs need an average burst of at
least 3.3 beats, and the last column gives it for full bursts and headers.

.. list-table:: Readout budget at the gap-free limit
   :header-rows: 1

   * - shape
     - beats a capture
     - W ready of 256
     - payload in one refusal
     - bursts a capture
     - beats a burst
   * - raw, N = 15, K = 4, chip (case A)
     - 36 + 6 in 60 cycles
     - 180
     - 52
     - 3 + 1
     - 10.5
   * - block float, N = 16, K = 1, chip (case B)
     - 4 + 3 in 16 cycles
     - 112
     - 36
     - 1 + 1
     - 3.5
   * - raw, N = 15, K = 1, chip
     - 9 + 3 in 15 cycles
     - 205
     - 33
     - 1 + 1
     - 6
   * - per-tap float, N = 15, K = 1, chip
     - 4 + 3 in 15 cycles
     - 120
     - 37
     - 1 + 1
     - 3.5
   * - per-tap float, N = 15, K = 4, chip
     - 16 + 6 in 60 cycles
     - 94
     - 48
     - 1 + 1
     - 11
   * - raw, N = 15, K = 4, half chip
     - 72 + 6 in 97.5 cycles
     - 205
     - 51
     - 5 + 1
     - 13

The AXI inputs each meet a register first. AW has an output and a skid register, and the AW
queue sees only whether the skid register is empty. The W queue is four flops with a registered
count and read pointer, so ``wready`` only steps the pointer. B responses are registered before
the tracker counts them, which adds one cycle to publication.

Secure ranging units
--------------------

Two units serve scrambled captures (``doc/interface.rst``, Scrambled captures): the keystream
generator ``tbs_keystream`` and the live correlator ``tbs_livecorr``. The pattern lives in the
numberer, which alone decides the kind, the length and the keystream position of every capture.

.. list-table:: Interfaces of scrambled captures
   :header-rows: 1
   :widths: 34 16 50

   * - signal
     - type
     - meaning
   * - ``control_scramble_next``
     - ``scramble_cfg_t``
     - the pattern and counter that the next scrambled capture will use: the pending set during
       the 128-cycle hold after a commit that changed them, else the set in force. Its epoch is
       the one not in force at every such commit and names the set. For
       ``SCRAMBLE_SETTLE_CYCLES`` after a hold ends it stays the set in force, and a commit in
       that time shows when it has passed
   * - ``control_keystream_key``
     - 128 bits
     - the key of that same set. Reaches only the keystream unit
   * - ``control_scramble_load``
     - pulse
     - a commit changed the scrambler fields, in the cycle after the commit or, within
       ``SCRAMBLE_SETTLE_CYCLES`` of a hold's end, once that time has passed.
       ``control_scramble_next`` shows the new set from the same cycle
   * - ``control_keystream_epoch``
     - 1 bit
     - epoch of the capture set in force (``control_capture_cfg.scramble.epoch``); it differs
       from ``control_scramble_next.epoch`` during a hold
   * - ``resampler_keystream_next``
     - ``keystream_next_t``
     - position of the next slot's capture under ``control_scramble_next``; valid within 40
       cycles of a load and updated at every slot start. Between runs it is position 0, the
       first slot of any run, and it stays valid across the run start
   * - ``keystream_livecorr_count``, ``keystream_livecorr_chips``
     - 3 bits, 4 bits
     - 0..4 keystream chips ready, chip i in bit i (0 is +1, 1 is -1), in stream order
   * - ``livecorr_keystream_take``
     - 3 bits
     - chips taken this cycle, at most the count
   * - ``livecorr_keystream_start``
     - pulse
     - the live correlator starts a slot's capture: from the next cycle the keystream gives
       the stream that the position and epoch below name
   * - ``livecorr_keystream_position``, ``livecorr_keystream_epoch``
     - ``KS_POS_W`` bits, 1 bit
     - the capture's keystream position and the epoch of the set it took, from its
       ``resampler_livecorr_start``, valid with the start
   * - ``keystream_control_ready``
     - level
     - the first two blocks for ``resampler_keystream_next`` under ``control_scramble_next``
       are buffered, in a preparing buffer or as the current stream's continuation
   * - ``keystream_control_late``
     - pulse
     - a start found its stream neither prepared nor running on, and the keystream restarted it
       (one cycle after the start). Only the keystream's checker reads it
   * - ``resampler_livecorr_start``
     - ``scrambled_start_t``
     - a scrambled capture started at the numberer, ahead of its first chip, with the position
       and the epoch of the set it took. Goes to the live correlator and the keystream
   * - ``resampler_livecorr_valid``
     - 2 bits
     - like ``resampler_accumulator_valid`` on the same ``chip_t`` pair, for the chips of
       scrambled captures only; the accumulator never sees one
   * - ``resampler_accumulator_valid``
     - 2 bits
     - also reaches the live correlator, which uses only the capture starts it qualifies (see
       Captures cut off without an end)
   * - ``resampler_control_next_kind``
     - ``capture_kind_e``
     - kind of the capture that starts next, so control offers a scrambled capture a context
       without asking for a clean buffer. Between runs it is the kind of the run's first
       capture under ``control_scramble_next``, which the run will load
   * - ``resampler_control_run_period``
     - 48 bits
     - the current run period at the numberer
   * - ``livecorr_postcorr_job_pending``
     - level
     - a scrambled capture with a context has ended, and its job or its drop is still to come.
       Rises in the cycle after the capture's last chip is on ``resampler_livecorr_valid`` and
       falls in the cycle in which the job is offered or the drop is reported
   * - ``livecorr_postcorr_job_valid``, ``postcorr_livecorr_job_ready``, ``livecorr_postcorr_job_tag``
     - handshake
     - the result bank holds a finished capture
   * - ``postcorr_livecorr_read_valid``, ``postcorr_livecorr_read_pair``
     - 1, 5 bits
     - read taps 2p and 2p + 1 of the bank
   * - ``livecorr_postcorr_read_valid``, ``livecorr_postcorr_read_ontime``, ``livecorr_postcorr_read_midchip``
     - 1, ``tap_t [1:0]`` twice
     - the taps, one cycle after the read
   * - ``postcorr_livecorr_release``
     - pulse
     - the bank is free
   * - ``livecorr_control_dropped``
     - ``capture_mark_t``
     - a scrambled capture ended while the bank was full, and is dropped

Inside the live correlator
--------------------------

The live correlator takes the chips of scrambled captures from the elastic buffer's output
pair and works in four steps before the lanes. s0 registers the pair and works out how far each
chip lies from the one before it in the capture: one chip normally, and up to four past a
slipped unit, from the bins, the period-start marks and the code length of the capture. s1
decides which of the new code positions of the cycle are keystream chips. s2 takes those chips
from the keystream port and shifts the code line. s3 registers the result for a fan-out of eight
groups of eight lanes, and each lane registers its own step before the running sum.

The code line holds 64 code chips, s[k - D0] down to s[k - D0 - 63] after chip k. A chip that
lies n chips past the one before moves the line by n, and the n new positions are zeros while
j = k - D0 is negative, keystream chips for 0 <= j < burst_chips and zeros after that. Each chip
of the pair gets its own view of the line, so the view of chip 0 is the old line moved by its
own distance and the view of chip 1 is that view moved by the distance of chip 1. When chip 1
starts a capture, its view starts from an empty line instead. Together with up to four incoming
positions this covers the 66 code chips that two chips of a cycle need, and a slip between the
two chips of a cycle (which puts them three chips apart) as well. The checker asserts that a
chip lies one to four chips past the one before and that the chips of one capture move the line
by at most four in a cycle. Both hold when no two slipped units come closer than two chips,
which the elastic buffer's drift rate guarantees.

Each scrambled start waits in a queue of four entries until the first chip of its capture
reaches s0. ``livecorr_keystream_start`` rises once for each start, with the position and epoch
of that start, in the cycle after the start arrives, or later when the capture before has not yet taken its last keystream chip, and
at the latest in the cycle after the capture's first chip reaches s0. In that last case the
capture's first keystream chip can be taken in the next cycle, which is the first cycle in which
the keystream gives the new stream. Because of the guard
periods the capture before has always taken its last keystream chip long before the next start
arrives. The take of a cycle comes from a register, three cycles after the chips reach the port,
and the checker asserts that it never exceeds ``keystream_livecorr_count``.

At a capture end the lanes move their sums into the result bank in the same cycle as the last
chip's step, and the sum restarts from the part of the cycle that belongs to the next capture.
The bank is taken when the end leaves s3, if it is free and the capture has a context. A capture
that finds the bank full pulses ``livecorr_control_dropped`` one cycle later, and one without a
context neither writes nor drops. The job rises three cycles after the bank is taken, when the
lanes have written it, and the bank is free again in the cycle after
``postcorr_livecorr_release``.

The post-correlator needs to know about the job much earlier than that (see Drain of the result
bank), so ``livecorr_postcorr_job_pending`` is set by a flop straight from the chip port. With
the capture's last chip on ``resampler_livecorr_valid`` in cycle t, the timing is:

.. list-table:: Capture end in the live correlator
   :header-rows: 1
   :widths: 20 80

   * - cycle
     - event
   * - t
     - last chip on the port, with ``capture_end``
   * - t + 1
     - pending rises, the chip is at s0
   * - t + 4
     - the end leaves s3, and the bank is taken or the capture dropped
   * - t + 5
     - a dropped capture pulses ``livecorr_control_dropped``, and pending falls with it
   * - t + 7
     - the job is offered, and pending falls with it

A capture without a context never raises pending, because its flag is on the chip. A capture
with a context always raises it, even if the bank is full at t + 1, because a release up to
t + 3 still frees the bank in time. The checker asserts that pending rises in the cycle after
every last chip with a context and at no other time, that every job rises in the cycle in which
pending falls, that pending falls only with a job or a drop, and that it lasts at most six
cycles. A read of pair p returns R[2p], R[2p + 1], M[2p] and M[2p + 1]
in the next cycle from a 32-way multiplexer, and reads may come in any order.

Captures cut off without an end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An abort or a run start closes the numberer's open capture at once, and no end mark follows it.
The chips already numbered for that capture still reach us, so a scrambled capture can stay open
in the live correlator with nothing to close it. This is the same with or without a context,
and a capture without a context does not even get an abort report.

Our rule is that an open scrambled capture is abandoned by the next chip that starts a capture
of either kind, on ``resampler_livecorr_valid`` or on ``resampler_accumulator_valid``. The
elastic buffer hands out chips in the order they were numbered, so every chip of the cut capture
comes before that chip and the rule is exact. A new ``resampler_livecorr_start`` closes nothing
by itself, because with A = 0 the next start regularly arrives while the guard chips of the
capture before are still in the elastic buffer. An abandoned capture leaves no trace:

* It has no end, so it takes no bank and raises no job, no drop and no
  ``livecorr_postcorr_job_pending``.
* From the cycle that abandons it, it takes no more keystream chips, and its stream counts as
  finished, so the next start can ask for its own stream.
* Its sums are dropped when the next scrambled capture starts. Every capture start restarts the
  lane sums, from chip 1 alone when chip 1 starts the capture and from both chips when chip 0
  does.

Take an abort in the middle of scrambled capture X, followed by a new run whose first capture is
periodic capture P and whose second is scrambled capture Y. P's first chip reaches the port in
cycle t on the accumulator's valid. X is abandoned at s0 in t + 1 and its stream is finished in
t + 2. A start of Y that is already waiting pulses ``livecorr_keystream_start`` at t + 4, and a
later one in the cycle after it arrives, as usual. Y's first chip then finds its own entry at the
head of the queue and an empty code line. If the new run starts with Y instead, Y's first chip
abandons X itself, and Y's keystream start comes in the cycle after that chip reaches s0, which
is the latest time given above. When Y's first chip sits in chip slot 1 beside X's last chip,
which only a run start can bring about, that last chip takes no keystream chip, because Y's
stream may already be on the port in that cycle. X's first chip never shares a cycle with Y's,
because two starts at the numberer are at least five cycles apart, and the checker asserts that
no cycle holds two capture starts.

A start can also lose its first chip altogether. When the elastic buffer slips the first unit of
a scrambled capture, the start mark moves on to the next admitted chip, and an abort or a run
start in the cycle after the start leaves the capture with no chip at all. Its start would then
wait at the head of the queue and be handed to the first chip of the next capture, so we retire
it. A start reaches us at most 22 cycles before its first chip, because the elastic buffer holds
at most 39 chips and they leave at two a cycle. The sequencer holds a run start until 32 cycles
have passed since the last capture start, end or abort, so the next scrambled start comes more
than 32 cycles after the lost one.
A start that has waited 32 cycles at the head of the queue with no chip on
``resampler_livecorr_valid`` is therefore retired, and its stream, if it was started, counts as
finished. Chips restart the wait, so a start that waits behind a capture that is still running
stays queued even when it came far earlier than the specified timing allows. In operation the
queue holds one start at a time, and the unit tests see no more than one under repeated cuts and
lost starts.

The checker asserts that a job rises only seven cycles after a last chip with a context and a
drop only five cycles after one, so an abandoned capture can raise neither. It also asserts that
no end reaches s3 in the cycle that abandons a capture, that no chip is valid for both units, that
every chip other than a capture start arrives inside an open capture, and that the queue never
overflows.

Keystream generator
-------------------

``tbs_keystream`` holds three stream buffers (``tbs_keystream_bank``) and one AES-128 engine
(``tbs_keystream_aes``). At any time one buffer serves the current stream and the other two
prepare streams that a start may still name. Each buffer keeps two 128-bit blocks, the counter
block it will ask for next and its own copy of the key, so a commit that changes the key never
reaches a stream that is already running.

We name every stream by the position of its next chip, the epoch of its scrambler set and
whether that set has been in force. A preparing buffer carries the name it restarted at. The
current stream keeps its name at the output register, where the position steps with every take.
A start names the stream of its capture (``livecorr_keystream_position`` and
``livecorr_keystream_epoch``), always under a set that was in force at its decision, and the
unit finds it in one of three ways:

#. A preparing buffer has that name. It becomes current, and the buffer that was current is
   handed back, to prepare or to be emptied.
#. The current stream's next chip has that name. The stream simply runs on, output register
   included, because every slot takes exactly ``burst_chips`` chips and the next slot of the
   same set starts where the last one stopped.
#. Neither. The current buffer restarts at the named position under the key and counter of the
   named epoch, the code line waits about two blocks, and ``keystream_control_late`` pulses in
   the next cycle. The checker treats it as an error, because control and the numberer must
   never let it happen.

Which set a slot takes
~~~~~~~~~~~~~~~~~~~~~~

A slot takes the set in force at its decision. During a hold that is the set from before the
commit, and it is not always the set of the slot before. Take set A in force and commit B 60
cycles before slot 2: slot 2 starts in B's hold and runs on in A's stream, while a buffer
prepares slot 3 under B. B's hold ends, and commit C lands 66 cycles before slot 3, which starts
in C's hold and takes B. No running stream gives B's slot 3, so the stream that was prepared for
it must outlive C's load. Four sets can matter at once: the one that the current stream belongs
to, the one in force, the committed one, and for a few cycles after a hold the set before the
one in force, whose last slots may still start.

``control_keystream_epoch`` is the epoch in force, and ``control_scramble_next.epoch`` the
committed one. They differ exactly during a hold, because control gives a commit the epoch that
is not in force, and a scrambler commit in a hold's last cycle restarts that hold rather than
letting the set it replaces come into force beside it. The unit keeps the key and counter of both
epochs: the set of ``control_scramble_next.epoch`` is always on the ports, and the other one
stays in a register from the last cycle it was there. Tags follow three rules:

* A restart for ``resampler_keystream_next`` marks the stream in force when the two epochs
  agree. During a hold it is not, and no start can take it.
* A load supersedes the streams of its epoch that were never in force, the previous commit's of
  the same hold. Streams of its epoch that were in force belong to the set before the one in
  force. They stay nameable, because a slot decided just before the previous hold ended may still
  start on one, but they never match the new set's position.
* When a hold ends, the new set's streams come into force, and the streams of the set two
  commits back lose their names, the current stream's included. Its buffer still gives out
  chips to the slot that is using them.

Preparation, claims and the kept stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Preparation is driven by comparison rather than by events. Whenever no preparing buffer holds
``resampler_keystream_next`` under ``control_scramble_next.epoch``, a free buffer restarts with
``counter + floor(pos / 128)``, the key of that cycle and bit offset ``pos mod 128``. A position
that goes invalid leaves the buffers as they are, because every start checks the name anyway. A
late restart has its own restart inputs, so a preparation can restart in the same cycle.

Two kinds of stream are protected from that restart. A slot start at the numberer
(``resampler_livecorr_start``) comes before the live correlator's start, and
``resampler_keystream_next`` moves to the following slot two cycles after it. A preparing
buffer that holds the announced name is therefore claimed, and keeps its stream until the
start takes it or for 64 cycles, more than any start comes after its slot. With A = 0, N = 15
and P_S = 1, slots come 45 cycles apart and a start can come up to 60 cycles after its slot, so
a slot is often announced before the previous slot's start. Its stream is then prepared in the
third buffer.

A load, in turn, keeps the buffer that holds the position shown in the load's cycle under the
epoch shown in the cycle before, which is the next slot of the set in force. A slot that starts
in the hold takes exactly that stream. The next slot start settles it: a slot that names the
kept stream claims it, and any other slot releases it. A second commit in the same hold leaves
it kept, and a load that reuses its epoch releases it. Control delays a load that would come
within ``SCRAMBLE_SETTLE_CYCLES`` (8) of a hold's end until that time has passed, because a slot
decided in the hold's last cycle moves the position up to six cycles after the end. Earlier,
the load would keep the stream of a slot that has already been decided under the older set.

``keystream_control_ready`` is high while a preparing buffer holds both blocks under the name of
the next slot, or while the current stream's next chip is the next slot's, its set is in force,
and its buffer holds both blocks.

Engine and bounds
~~~~~~~~~~~~~~~~~

The engine does the initial AddRoundKey on the way into its state register and one round a
cycle after that, so a block takes 11 cycles, and the next block can be taken in the cycle its
result is written. The key schedule runs one round ahead of the state, which keeps its S-boxes
out of the round's path. A block stays in the engine with a tag of its buffer and slot. When
that buffer restarts or is emptied, we drop the block and free the engine in the same cycle.
This is needed for correctness and not only for speed, because a stale block would otherwise
land in a slot that now waits for a block of the new stream.

The current buffer has the engine first, then a claimed or kept buffer, whose start comes
sooner, then the preparation. The current stream's deadline is 32 cycles (a block at four chips
a cycle), and in the worst case it waits 11 cycles for a block already in flight. Refills of a
running stream are at least 32 cycles apart, so at most two of them fall between a new position
and its second block, and the two blocks are buffered after at most four blocks of engine time
(44 cycles) plus the cycles of restart and write, 56 in all. A claimed or kept stream that still
lacks its blocks adds two more, and so does a current stream that started before its blocks
were buffered. A stale block in flight costs nothing, because it is dropped. The bound holds only
without late starts, because a late restart takes the engine first.

A load comes at most 8 cycles after its commit. The new set's blocks wait only when both
preparing buffers are protected, a claim of a slot announced before the load beside the kept
stream, and then until that slot's start, at most 60 cycles later. Ready therefore comes at most
8 + 60 + 56 = 124 cycles after the commit, within the hold of 128. The slots that start in the
hold take the old set, from the kept stream or running on.

The output register holds up to four chips. Each cycle it keeps the chips that were not taken and
fills up from the current buffer's read pointer, which cuts a four-chip window from two
neighbouring 4-bit groups of the buffer. When a start takes a preparing buffer or restarts the
current one, the register is emptied and filled from the new stream, so a stream that was ready
at its start offers four chips from the next cycle on and, at four chips a cycle, never fewer. A
stream that runs on keeps its chips. A start before the blocks are buffered offers its first
chips once they arrive. Chip lines above the count are zero.

The checker asserts that no start is late, that a claimed or kept buffer is never restarted or
emptied, that a load never names the epoch in force, and that every start that is not late is
served by a stream restarted under exactly the key and counter of the last set of its epoch that
came into force.

.. list-table:: Keystream generator, measured
   :header-rows: 1
   :widths: 60 40

   * - quantity
     - value
   * - position valid to ``keystream_control_ready`` at four chips a cycle, worst of 6 seeds of
       about 450 positions each
     - 43 cycles (bound 56)
   * - load to ``keystream_control_ready`` in numberer order, slots claimed across the load,
       worst of 6 seeds of 18 loads each
     - 68 cycles (bound 116)
   * - late starts in numberer order (A = 0 at N = 15 and P_S = 1, longer slots, commits in the
       hold, two and three commits before consecutive slots)
     - 0
   * - cycles with fewer than four chips after a ready start, at four chips a cycle
     - 0

Drain of the result bank
------------------------

The post-correlator serves a scrambled capture with a drain job instead of passes. The job
reads the result bank one pair a cycle, pairs 0 to 31 in order, and each pair returns a cycle
after its read and enters a four-entry queue of its own. A read is made only while the queue,
the read in flight and the pair being pushed leave room, so the compressor's ready holds the
drain back without loss. The pairs leave as code 0 of a one-code capture, ``index`` 2p,
``upper_valid`` high, ``floor_applied`` low and ``scrambled`` high, and pair 31 carries
``code_last`` and ``capture_last``. ``postcorr_livecorr_release`` is pulsed in the cycle in
which pair 31 returns. A correlation pass never sets ``scrambled``.

Jobs leave in the order in which their captures ended. The accumulator offers a job 2 cycles
after its capture's last chip, but the live correlator's job comes 7 cycles after it, once the
lanes have written the bank (see Inside the live correlator). The next capture can be a single
period of N = 15, whose last chip is at most 7.5 cycles later, so the job alone would leave one
cycle of margin at best, and none once a slipped unit shortens that capture. We therefore order the
scrambled capture from ``livecorr_postcorr_job_pending``, which rises in the cycle after its
last chip.

Take the scrambled capture's last chip in cycle t, so pending rises at t + 1. At that time every
accumulator job of a capture that ended earlier is on offer, or waits behind the one on offer
(the other buffer's) and is offered in the cycle after that one is taken. The next capture's
last chip comes at t + 7 at the earliest (15 chips at two a cycle, the first beside the
scrambled capture's last chip), so its job is offered at t + 9 or later. The drain keeps the
order with three rules:

* From the rise of pending, accumulator jobs go first as long as one is on offer in every
  cycle. In the first cycle with no accumulator offer, the scrambled capture claims its place.
* While the claim stands, no accumulator job is taken, and the drain job is taken as soon as it
  is offered, even beside an accumulator job (which must belong to a later capture).
* From the take of a drain job until one cycle after its release, no accumulator job is taken.

An offered job counts as pending, so a job without pending before it is ordered from its offer.
The claim must come by t + 8. The only thing that can hold the earlier accumulator jobs is the
drain of the previous scrambled capture, and for this capture to be kept, that drain must have
released the bank by t + 3. The earlier jobs are then taken at t + 4 and t + 5, and the claim
comes at t + 6 at the latest. The checker asserts that the claim comes within seven cycles of
the rise, and that no accumulator job is taken while it stands.

A dropped capture lowers pending at t + 5 without a job, and its claim lapses in the same
cycle. The next capture's job cannot come before t + 9, so nothing waits for a job that will
not come. When an accumulator job and a drain job are offered in one cycle with no claim, the
accumulator's job goes first. This happens when a periodic capture ends while a drain is held
by backpressure and is still on offer when the next scrambled capture ends.

The drain then waits until the last tap of every correlation job taken before it has left the
tap stream, so its taps follow those of the captures that ended earlier and come before those
of the captures that end later. The queue of the drain is only ever filled while the holding
bank has nothing to offer, and it has priority on the tap stream, so a pair on offer never
changes its source.

A drain moves the bank in 32 cycles when the compressor is always ready, so the correlator
waits for it only when a periodic capture ends while the bank is still draining.

Scrambled slots in the numberer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The numberer counts run periods in a 48-bit register. The count is 0 from chip 0 of the run and
steps at every later bin-0 chip, also before the alignment. In tracking mode the aligned beat
shifts the bins and the count simply goes on: a bin 0 that the shift skips is not counted and
one that the aligned beat lands on is. From the alignment on, every transmitter period therefore
steps the count once, which is all that the anchor needs.

A slot tracker holds the next slot's run period and keystream position. It works on a registered
copy of the pattern fields, so a change reaches it a cycle after it reaches the port. A run
start or any change of the pattern fields in force puts it at the anchor with position 0.
Whenever the slot lies behind the next run period it adds T to the slot and ``P_S * N`` to the
position, one step a cycle, and keeps the slot it left as the previous one. The same step moves
past a slot as the run reaches it and catches up after an anchor that lies behind. A catch-up
over k slots takes k cycles, so an anchor up to about 35 patterns behind settles inside the
40 cycles that the keystream allows. A slot at the current period counts as passed, so its
capture does not start but its span is kept. Until the tracker has settled no slot and no span
is known, and a capture that starts then is periodic.

At the end of the scrambler hold the set in force becomes the set that the keystream's tracker
(below) has followed since the load. In that case the tracker of the set in force takes the other
tracker's state in the cycle of the change, and the flags of that cycle come from it, so a slot
whose bin-0 chip follows the change by a cycle or two still starts a scrambled capture. Any other
change of the set in force restarts its tracker, and the flags read no slot for the two or more
cycles that the restart and the catch-up take.

From the tracker we register two flags for the next period, whether it starts a slot and whether
it lies in a slot's span after its first period. A bin-0 chip at a slot starts a scrambled
capture of ``P_S + G`` periods whether or not control offers a context. Without a context it
raises ``resampler_control_dropped``, its chips still enter the elastic buffer with
``no_context`` set, and its slips are not reported. A bin-0 chip inside a span waits, and a
periodic capture ends at the bin N-1 chip before a slot. ``resampler_livecorr_start`` leaves with
``resampler_control_start``, two cycles after the capture's bin-0 chip and at least three cycles
before that chip leaves the elastic buffer. A bin-0 chip numbered in cycle d is decided with the
pattern fields that stood at the port in cycle d - 2, one register for the fields and one for the
flags, and its kind, length and position all come from that set. We register the epoch, P, the
window start and ``P_S * N`` of the port twice as well and take them with the decision, so
``resampler_livecorr_start`` and the epoch in ``resampler_control_start`` name the same set.

Control loads the context in cycle d + 2, and the set in force can switch at the end of the
scrambler hold in between. Control therefore keeps a copy of the whole capture set that was in
force before the last switch (``control_capture_cfg`` in the cycle of the switch, with its record
sizes) and loads the set whose ``scramble.epoch`` equals the start's epoch: the set in force, or
that copy. The counter behind ``ks_block`` comes from the same set. The numberer takes a
periodic capture's P by the same rule, from the port in cycle d + 2 when the epochs agree and
from the decision otherwise. The set in force stands still through the hold, so the P of the
decision is the P of the copy. Outside the few cycles after a switch the two epochs agree and
the set in force is loaded as before.

For example, with the hold ending so that the new set is first in force in cycle d, a slot's
bin-0 chip numbered in cycle d was decided under the old set in cycle d - 2. Its live start in
cycle d + 2 carries the old window, burst and epoch, control sees the old epoch in the same cycle
and loads the copy, and the record's header gives the old counter block and match rule along
with a payload correlated under the old set. ``STATUS.COMMIT_PENDING`` stays set until a start
with the new epoch arrives.

A second tracker follows ``control_scramble_next`` for the keystream. A load clears
``resampler_keystream_next.valid`` in its own cycle. The tracker restarts in the cycle after its
registered copy of the pattern fields changes, so a set that arrives a cycle after its load pulse
is still taken. A load that changes only the key, the counter or the
statistics keeps the anchor and therefore the slot count, so the tracker simply runs on and the
position is valid again three cycles after the load. Restarting it instead would mean catching up
one slot a cycle from the anchor, which after 60 patterns already takes longer than the 40 cycles
that the keystream allows. The
position leaves through two registers, so in the cycle of ``resampler_livecorr_start`` and the
one after it still shows the starting capture's own position, and it moves on by ``P_S * N`` in
the cycle after that.

While no run is armed the tracker is held at the anchor with position 0. That is the first slot
of any run, because the run period starts at 0 and the anchor is never behind it, so we show it
as valid from the second idle cycle on and the keystream prepares it before START. The run-start
beat does not restart the tracker, and the position stays valid across it. With the anchor at
run period 0 the tracker steps past that slot a cycle after the beat, which still leaves the
slot's own position on the port for its live start. For the same reason
``resampler_control_next_kind`` gives, between runs, the kind of the first capture under
``control_scramble_next``, which is the set that the run loads, so control holds a start whose
first capture is scrambled in PENDING until the keystream has position 0 ready.

The tracking copy marks a chip ``scrambled`` when its run period lies in a slot's span of the set
that was in force when the period began, whether or not a capture holds it, and gives the low
eight bits of its run period. A chip of a capture without a context carries no capture mark.
