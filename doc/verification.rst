Verification plan
=================

Tabernas-UWB is verified at two levels. The hardest units have their own cocotb benches in
``dv/units/``, and the whole block, ``tbs_top``, has one pyuvm testbench in ``dv/top/``. Both
take their expected values from the transaction-level NumPy model in ``dv/model`` (package
``tbs_model``), which is written from the interface specification by someone who has not
read the RTL. Every test runs on a fixed seed under a cycle watchdog, with the bound checkers
of ``rtl/checkers/`` compiled in, so a fired assertion fails the test even when the Python
side passed. ``make test`` runs every suite, and ``python3 dv/run_tests.py --suite top``
runs the top-level one alone (``--long`` adds its long entry).

The top-level testbench
-----------------------

The testbench plays the converter, the system memory and the driver software around the
block, and checks every record that software reads against the model.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - component
     - what it does
   * - converter driver
     - Plays a stream of 64-bit words on ``adc_data``, four samples a cycle, with optional
       ``adc_valid`` gaps. The words come from the model's transmitter, channel and 8-bit
       converter (several transmitters can be summed before quantization), from uniform
       random samples, or from a full-scale pattern. Outside a stream ``adc_valid`` is low
       and the data are random.
   * - register agent
     - AXI4-Lite through cocotbext-axi's ``AxiLiteMaster``. It keeps the shadow and
       committed register sets that software would keep, and the model's configuration is
       built from the committed set.
   * - memory
     - An AXI4 write slave of our own on ``m_axi``. AW and W ready follow a random pattern or
       a quota of ready cycles per 64-cycle block, B responses come back after a random
       latency and, across IDs, in random order. Chosen bursts get SLVERR or DECERR, and a
       chosen burst's response can be held back. Data land in memory in the cycle of the B
       handshake, so a header that is answered late lands late, which is what exposes a stub
       overtaken by its original header. Every burst is checked against the master's rules
       (size, INCR, at most 16 beats, no 4 KB crossing, fixed AWCACHE/AWPROT/AWQOS, ID equal
       to its issue position modulo 16, at most 16 outstanding, full strobes, WLAST, writes
       only inside the ring).
   * - ring software
     - Programs the ring and enables the RECORD interrupt, polls ``RING_PRODUCER``, reads each
       published record from memory, clears ``IRQ_STATUS.RECORD`` and advances
       ``RING_CONSUMER``. It can be paused to fill the ring. When it sees a slot published it
       checks that no burst into that slot is still waiting for its B response, and that
       RECORD and ``irq`` were set by a publication after its last clear.
   * - scoreboard
     - Compares every record byte for byte (header and payload) with the model, and decodes
       float payloads to check each tap against the model's raw tap within half a mantissa
       ulp. Captures missing between two records are an error unless the test allows drops
       or discards, and then the missing count must sit in the next header's counter and
       flag.
   * - port monitor
     - Checks that every output named by the reset rules is low while ``rst_n`` is low and for
       the two cycles after it, and that AW and W hold their payload until taken.
   * - slot guard
     - Used by the ring-stride tests. Every burst must lie inside one slot and within its first
       bytes up to the largest record the test can produce, which leaves a guard band at the end
       of each slot and the bytes around the ring untouched, and the memory fails the test on any
       other burst at its AW handshake. When software reads a record, the bursts that reached its slot
       since it was last read must cover exactly the model's record and nothing else.
   * - cover points
     - cocotb-coverage points on every record and on the events the tests create, written to
       ``top_coverage.xml`` in each test's build folder.

Two facts tie the model to the block's timing. A run is started with ``adc_valid`` low, and
once ``STATUS`` shows RUN the testbench opens the stream, so the run starts on a beat the
testbench chose (the specification puts bin 0 on sample 0 of the next valid beat). The
cycle at which the timestamp counter reads 0 is bracketed to a few cycles by one ``TIME_LO``
read after reset, and the first record's timestamp, which must fall in that bracket, fixes
it. From then on every timestamp is checked exactly. We take a run's start from its first
record only where the block chooses the beat: a run it restarts on its own after a run-level
change, which must start after the last capture of the old run, and the run-control runs on a
converter that plays throughout (see Run control). That start must be on sample 0 of a beat.

Time of arrival
~~~~~~~~~~~~~~~

Every code's TOA word is checked against the model's first-path estimator
(``tbs_model.firstpath.FirstPathEstimator`` with ``fixed_point`` set), run on the model's
on-time and mid-chip taps of that code with the capture's committed ``FP_CONTROL`` and the
code's integer noise mean. The expected TOA is the capture timestamp plus the estimator's
delay, in 1/64 chip. A search-back window above 64 chips is taken as 64, and a window longer
than the code wraps round the CIR, so every code of 15 chips and more has a TOA in the model.

The specification lets the estimator refuse a code that arrives faster than it works, and
each test says which refusals its captures allow. Captures spaced apart allow none, so every
code must carry the model's TOA. A run at the gap-free limit allows them below N = 129, where a
code leaves the correlator in fewer cycles than a two-path code takes in the estimator. The
other tests accept a refusal below N = 129 only for a code whose capture follows another one
back to back, which is where the room rule can refuse it. An accepted refusal must come back as
not computed (TOA 0 and flag 6), never as a wrong TOA, and flag 6 must be clear when every code
of the record has its TOA. The estimator's own testbench checks the exact rules for a refusal
and measures the answer latency. Its entry ``firstpath_lone_captures`` sends captures of four
two-path codes, each alone, at N = 15 to 255 and requires every code to be answered, and its
tests ``test_late_noise_mean`` and ``test_refused_noise_mean`` check that a noise mean never
lands in the snapshot of another code with the same tag and slot. Its test
``test_noise_over_limit`` gives two-path codes noise means that put the threshold over every
power, from 2^37 up to the largest mean the port carries, so that only the strongest path can be
taken. The scan's bound checker compares the capped noise limit with one product and one shift
of the factor and noise, and asserts that the limit is settled before the first chunk that can
hold a candidate. The scoreboard reports how many TOAs
it checked and how many codes were answered as not computed, for each N and K. A header-only stub
carries TOA 0 in every code, as the specification requires. The remaining fields of every
record stay bit-exact.

The testbench's own pieces are checked without a simulator by
``python3 -m pytest dv/top/environment_check.py``: the record parser against the model's
packing in all three formats, our capture-by-capture walk of the model against the model's
own ``capture()``, a sum of one transmitter against the model's converter, the W quota
against its window rate, and the TOA rules above (the window limit of 64 and the shortest
code that gets a TOA) against the model's estimator.

Cold acquisition
~~~~~~~~~~~~~~~~

The cold-acquisition tests run tracking-mode searches on the whole block and compare each one
with the model's acquisition. A trial is a single path carrying the 255-chip m-sequence at a
random code phase and fractional delay, with a clock offset uniform in +/-40 ppm, a carrier
offset uniform in +/-250 kHz and 20 LSB rms of noise per rail. Signal trials are at -5 dB SNR
per chip, and every trial is drawn from a fixed seed. As for captures, START is written with
``adc_valid`` low and the stream opens once ``STATUS`` shows ACQUIRE, so the model's sample 0 is
the first valid beat. The model runs on the same converter words with the DC loop at zero. We
stop the converter as soon as ``STATUS`` leaves ACQUIRE, so the loops see no beat and the
registers hold still, and a trial that does not lock gets exactly the beats of its allowed
dwells. ``ACQ_STATUS``, ``ACQ_PHASE``, ``ACQ_NOISE``, ``ACQ_DWELLS`` and ``ACQ_EVENTS`` must
then equal the model's values trial by trial, and the state must be PULL_IN after a lock and
ACQUIRE otherwise. ``top_acquisition_cold`` runs 10 noise-only and 10 signal trials.
``top_acquisition_full`` (long) runs 200 of each and also requires no false lock and at least
98% correct locks in time, judged on the block's own registers. Both print their misses and
false locks. The settings are the register reset values (M = 4, ``ACQ_DETECT`` = 4.0, lock count
3, noise shift 4). The acquisition study (``dv/study/acquisition_study.py``) found that they
give no false lock in 2,000 noise-only trials and 99.9% correct locks in time in 2,000 trials at
-5 dB, with a clip rate of 1e-8 of rail values. At -7 dB the rate falls to 86%.

Acquisition on codes with sidelobes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The entries of ``top_acquisition_codes.yaml`` run the same kind of search on codes other than
the 255-chip m-sequence. The main code is a degree-6 m-sequence (seed 5) cut to N = 41, whose
periodic sidelobes reach 11 against a peak of 41. The full m-sequences of N = 63 (the same
LFSR) and N = 255 serve for contrast. Note that a dwell correlates 31-chip segments, so even a
full m-sequence shows the sidelobes of its partial correlations there (up to 7 of 31 at N = 63).
A trial is either a random channel, drawn as in the cold trials at -5, 0, 5, 10 and 20 dB SNR per
chip or with no noise, or a directed single path at a given delay with no noise and no offsets.
The amplitude is at most 40 LSB, and above 3 dB the noise is lowered to reach the SNR, so the
converter does not clip. Each trial is compared with the model register by register, as in the
cold tests, and a lock at a wrong phase passes only when the model makes the same one. Every
outcome is printed and sorted into a correct lock (within one sample of the true phase), a lock
one sample further off, a lock more than a chip off (a sidelobe) and no lock, for the block and
for the model, by code, settings and SNR.

The restart entry plays one strong path at N = 41 (delay 5 chips) with ``adc_valid`` high
throughout, commits a run-level change as soon as the run reaches PULL_IN and commits again 0 to
40 cycles into the new ACQUIRE, as ``top_run_control_commit_sweep`` does. The run-start beat of
a restart cannot be seen at the ports, so the registers of each search after lock must equal the
model's search from some beat within 48 beats before and 16 after the ``STATUS`` read that shows
the new ACQUIRE. The words repeat every 41 beats, so the beat is found modulo 41, which fixes
the model's input. Only the state and the detections are compared of ``ACQ_STATUS`` and
``ACQ_EVENTS``, because periods that miss in lock add to them once the search has ended.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - entry
     - trials
   * - ``top_acquisition_codes``
     - Reset settings. At N = 41 the delays 26.5 and 28.5 chips, which the model locks 9 chips
       early, two more directed delays and two random trials at each SNR. At N = 63 three
       directed delays, two of which the model locks on a sidelobe. At N = 255 one directed
       delay and one random trial at each SNR. The model must lock on a sidelobe in at least one
       trial at N = 41, or the entry fails as not reaching its case.
   * - ``top_acquisition_codes_restarts``
     - 41 restarts with the reset settings and 41 with ``LOCK_COUNT`` 1.
   * - ``top_acquisition_codes_41_full`` (long)
     - N = 41, every half-chip delay of the period and 30 random trials at each SNR with the reset
       settings, then every half-chip delay and 10 random trials at each SNR with
       ``LOCK_COUNT`` 1.
   * - ``top_acquisition_codes_clean_full`` (long)
     - N = 63, every half-chip delay and 10 random trials at each SNR. N = 255, every fifth
       half-chip delay and 15 random trials at each SNR with the reset settings, then every tenth
       half-chip delay and 5 random trials at each SNR with ``LOCK_COUNT`` 1.

Tracking tests
~~~~~~~~~~~~~~

Records in tracking mode cannot be compared bit for bit, because the loops' trajectory depends
on pipeline latencies that the model only approximates. The loop arithmetic itself (fingers,
shift, CORDIC, discriminators, loop filters and lock counts) is exact in the model and is
compared bit for bit at the tracking unit's testbench. At the top level each tracking record is
judged by the figures of use case 1, and the closed-loop model (``tbs_model.tracking``)
computes the same figures on the same converter words for the log. The tests
(``dv/tests/suites/top_tracking.yaml``) cover the drift case at +/-40 ppm and +/-250 kHz with
and without noise, lock lost halfway through a capture, the floor case with DC measured and
held, the derotator's scaling at 45 degrees, pull-in at 0.95/(2T) for a 1023-chip code, a mode
change during a capture (the next shared-reference record must be bit-exact), a stalled
readout, and slips in a long capture. Slip counts are compared with the model within one and
lock-loss timing within two periods.

The missed-period count and flag 8 of the header are tested by ``top_missed_periods``. We run
N = 255, P = 8 with a strong single path, 0 ppm and a loss count of 4, and once the first record
gives the capture boundaries at the converter port, we switch the transmitter off for whole
periods by taking those words from a noise-only twin of the stream: two periods inside capture
3, the last period of capture 5 and the first of capture 6, and for good from two periods before
the end of capture 8. Each gap reaches 4 cycles past its periods, so the periods beside it keep
all but 16 of their chips. The model runs on the same words and must miss exactly the periods
wholly inside a gap and lose lock on the fourth period of the last one, which confirms the
stimulus. The block's records must then read 2 missed periods with flag 8 clear for capture 3,
1 with flag 8 set for capture 5, 1 with it clear for capture 6, 2 with it set and no lock-lost
flag for capture 8, and 0 elsewhere, while capture 9 ends with the lock-lost flag and flag 8
after 2 to 4 periods with 2 missed, because the periods it completes after the loss are not
decided. ``ACQ_EVENTS`` must count 4 missed periods before the last gap. In ``top_lock_lost``
the lock-lost record must count 3 missed periods (the loss count) with flag 8. The records of
``top_lock_short_code`` may count no more missed periods than ``ACQ_EVENTS`` and may set flag 8
only with a count, and every other tracking record must count none.

``top_lock_short_code`` runs a 15-chip code at -5 dB SNR per chip (a random single path with
its clock and carrier offsets, as in the cold-acquisition trials) with the lock study's
settings: ``ACQ_BIT`` = 0.1875 and a loss count of 4 (see the Acquisition section of the
specification), the FLL off, eight periods an update and integral shifts of 12. It must reach
RUN and give two records of 64 periods with no lock-lost flag and no ``IRQ_STATUS.LOCK_LOST``.
The model on the same words locks without a loss, and with the reset values it loses lock
within a few periods of pull-in.

Use case 1 at the gap-free limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_tracking_limit_memory`` runs use case 1 in a continuous tracking run at the gap-free
limit with four code-memory slots, N = 255, K = 4 and P = 16. Every slot holds the
transmitted m-sequence, advanced by 0, 64, 129 and 200 chips and written from chips 15, 270,
525 and 780 of the code memory, so the starts sit at four different word alignments and the
last code wraps past chip 1023. A slot whose code is advanced by r chips gives the channel's CIR
turned by r taps, and floor removal is on for every slot. The four CIRs of each record must
therefore agree exactly once turned back, which any wrong chip from an engine would break. W,
AW and B are held back as in the shared-reference limit tests, with W at the rate of the
Gap-free capture section of the specification and B anywhere up to 64 cycles.

No capture may be dropped. Sequence numbers must run from 0 without a gap, ``CAPTURES_DROPPED``,
``RECORDS_DISCARDED`` and the drop counts in the headers must stay at zero, ``IRQ_STATUS.DROP``
must stay clear, and the started and published counts must equal the records read. Every record
must carry 16 periods with no lock-lost, sample-gap, drop, discard, bus-error or floor flag and
no missed period. Every record must keep the use-case-1 peak loss of 0.3 dB against a zero-offset
capture of 16 periods, and the error of a record without a slip is held to the -35 dB bound of
short captures. A slip costs a 16-period capture several dB (the model's slipped captures give
-35.3 to -41.0 dB), so records with a slip are judged by the sums below alone. Every 16
consecutive records add up to a capture of the use case's 256 periods, because no period is
dropped between them, and each such sum must meet both use-case-1 figures against a zero-offset
capture of 256 periods. The record slip counts must match the model's on the same words within
one in total.

The use-case-1 error is judged on 256 periods because a 16-period capture cannot meet it. The
model on the same words gives -41.1 to -49.0 dB per capture, and 256 periods of it give -57 dB.
``top_tracking_limit_memory_minus`` (long) runs the same at -40 ppm and -250 kHz for 330
captures, and ``top_tracking_limit_memory_minus_short`` runs its first 32. Chips then arrive
faster than they are taken, and once the elastic buffer has filled, after about 160 captures,
it slips about once every 12 captures. Each slip shortens a capture at the limit, and no
capture may be dropped for it.
``top_tracking_limit_memory_1023`` (long) runs N = 1023, K = 4, P = 64, where every record alone
must meet -45 dB. The code memory then holds the 1023-chip m-sequence with chip 0 again at chip
1023, so bases 0 and 1 give the code and the code advanced by one chip, and the four slots use
bases 0, 1, 1 and 0.

Lock at short codes
~~~~~~~~~~~~~~~~~~~

The prompt power of one period grows with N, so a bit threshold and a loss count that hold lock
at N = 255 drop it at N = 15. The lock study (``dv/study/lock_study.py``, run by ``make
study``) runs the closed-loop model on eight random single-path channels per length (N = 15,
31, 63, 127 and 255) at -5 dB per chip, through acquisition, pull-in and 1,024 locked periods,
and then with the transmitter off for 600 periods. For each period it records the bit factor at
which the period would miss. From these shares it computes, taking periods as independent, the
probability of a false loss within 65,536 periods and the probability that lock is still held
4,096 chips after the transmitter stops. A share that no period reached is counted as one
period in all, so small figures are upper bounds. A band keeps the reset values where they meet
both limits of 0.1%, and otherwise takes the smallest loss count at which some bit factor meets
both, with the bit factor of the fewest false losses. The last run gave:

.. list-table::
   :header-rows: 1

   * - N
     - lengths run
     - ``ACQ_BIT``
     - ``LOSS_COUNT``
     - false loss in 65,536 periods
     - lock held 4,096 chips on
   * - 15 to 30
     - 15
     - 0.1875
     - 4
     - 5.0e-4
     - 5.6e-5
   * - 31 to 126
     - 31, 63
     - 0.1875
     - 2
     - 4.6e-4
     - 3.9e-5
   * - 127 to 1024
     - 127, 255
     - 2.0
     - 3
     - 5.1e-8
     - 6e-13

With the reset values a 15-chip period misses 66.8% of the time and every trial loses lock.
Codes under 127 chips ran with the FLL off, eight periods an update and PLL and DLL shifts of 2
and ``L2 + 7``, which allows for the loops' update latency (the model lands each correction 65
beats after the block's last beat, within the specification's 62 to 68). Every length ran with
lock thresholds of 0x1000 (carrier) and 0x2000 (code). Every trial reached RUN, within 64 to 272
periods for the codes under 127 chips.

The ideal CIR is the noise-free channel sampled on the chip grid the loops settle on,
``h[t] = sum over paths of a_p g(t - tau_p - tau_0)`` wrapped modulo N, where g is the model's
transmit pulse. One common delay ``tau_0`` and one complex gain G are fitted by least squares
to the floor-removed on-time taps R[t]. The residual ``sum |R[t] - G h[t]|^2`` is the error,
quoted in dB against the peak tap power ``max |R[t]|^2``. The peak loss is the peak tap of a
zero-offset, noise-free capture over that of the drifting capture, in dB. Processing gain is
measured on the plain slot, whose ideal is ``(N+1) h - sum(h)``. The residual of that fit over
N - 2 is the noise per tap, and the output SNR is ``(P N a)^2`` over it, where a is the fitted
strongest path's amplitude per chip. The input SNR is ``A0^2 / sigma_c^2``, where A0 is that
amplitude in the zero-offset capture and ``sigma_c^2`` the noise per chip in the chip stream.
The model measures ``sigma_c^2`` on the same words against a noise-free twin, so it includes
the Farrow's noise gain (0.882 averaged over mu) and the derotator's scaling. The model's
six-path channel puts 50.6% of the CIR energy in the peak tap, above the 28% that the error
budget needs. Short captures of 16 periods (the 1023-chip pull-in, the stalled readout and the
records of ``top_tracking_limit_memory``) are held to a -35 dB sanity bound, because the model
itself gives -41 to -50 dB there.

Unit testbenches of acquisition and tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The acquisition has its own testbench in ``dv/units/acquisition``. It drives
``ingress_derotator_beat`` directly with chip samples and plays slot 0's code stream itself,
honouring take, with a restart latency of one cycle for an LFSR slot and up to 12 cycles for a
memory slot, and a memory slot that drops valid for a single cycle now and then. After lock the
testbench sends prompt powers on either side of the bit threshold. Every dwell the unit decides is
compared with ``tbs_model.acquisition.acquire`` run on the same samples: its kind, the 32 lane
energies, the mean, Z before the dwell, the detected lane and the run count. The lock dwell,
``ACQ_PHASE``, the alignment, the dwell, detection and miss counts and ``ACQ_NOISE`` are checked
too, and the loss point against ``loss_period``. The directed cases cover every code class from
15 to 1024 chips, m-sequence, Gold, binary and ternary memory codes, the true phase in each of
the 32 lanes (with exact ties that the lowest lane must win) and across the period wrap, a
verification that fails, M of 0, 1, 4 and 15, detect factors, lock counts including 0 and 1,
noise shifts from 0 to 15, all-zero and full-scale input, loss counts of 0, 1 and 3 with a prompt
exactly on the threshold, ``adc_valid`` low on up to 40% of cycles, the enable falling
mid-search, a run start replacing a search, shared-reference mode, and a reset mid-search
followed by a run start in the first cycle after reset. A random entry adds 40 runs with random
kinds, lengths, settings, SNR from -5 to 15 dB, carrier offset and invalid beats. The bound
checker asserts the take handshake, that the replica buffer never runs dry, that the decision
arrives before the next dwell reads its first chip, the one-cycle alignment at the rise of lock,
lock only while enabled, and no overflow of the prompt queue.

``acquisition_status_lock`` reads the status every cycle through lock and loss, with lock declared
at the search dwell (``LOCK_COUNT`` 1) and after verification (2 and 3), at N = 41 and 127. ACQ_STATUS
must show the locked state exactly while code lock is high, and ACQ_PHASE must hold the model's
phase whenever lock is high and change only as lock rises or a run starts. The checker asserts the
same.

Each prompt carries the capture of its period's last chip. ``test_period_decisions`` sends prompts
outside any capture, then into captures 2, 5 and 6, with a run of misses that straddles captures 2
and 5 and a later run that reaches the loss count. Every decision must leave for control with its
tag and its miss as ``period_misses`` of the model gives it, 11 cycles after its prompt, none for a
period outside a capture and none after the loss. The counts and flags the three records would
carry are checked as well. The checker asserts the 11-cycle latency.

The control testbench (``dv/units/control``, suite ``control.yaml``) plays the numberer, the
accumulator, the readout and the acquisition's decisions around ``tbs_control``. Its context model
is written from the specification and checks every context every cycle. ``control_missed_periods``
runs tracking-mode captures with decisions that arrive 20 cycles after the last chip of their
period, with the tracking period ending on a capture period's last chip (D = 0) or a few cycles
into it (D > 0). Each record's count and flag, as the readout stand-in takes them, must equal the
ones derived from the miss pattern and the rule that a period belongs to the capture holding its
last chip. The cases are a run of misses across a capture boundary, long runs over two-period
captures, saturation at 32,767 (from a preset count), dropped and aborted captures, and
shared-reference mode.

``control_drop_order`` checks which record counts each dropped capture. A ledger in the test lists
every capture in the order the numberer decided it and gives each record the number of captures
dropped since the last capture that gave a record, whoever dropped them. The accumulator stand-in
reports its drops 2 to 44 cycles after the start, against 16-cycle captures, so they arrive
before, with and after the starts of the next two captures. The drops fall singly and two in a row,
and on every other latency the readout stalls until the numberer drops captures for want of a
context. A second test lets the live correlator's drop of a scrambled capture arrive 4 to 40
cycles after its end, after the accumulator has dropped the periodic capture behind it, so the
count must move on to the capture after that. A third test moves the accumulator's report a
cycle at a time from four cycles before to four cycles after the next capture's start, so that
in one run the drop and that start reach control in the same cycle. Two more tests end the
capture after the drops with ABORT, reported from six cycles before to three cycles after the last
drop's count reaches its context, with the accumulator's drop alone and then a cycle behind the live
correlator's drop of the scrambled capture before it, so that the next run's first record must
count them. Each record, as the readout stand-in copies it, and ``CAPTURES_DROPPED`` must match
the ledger.

``control_runs`` checks the run boundaries that the numberer sees. Its numberer stand-in arms a run
only at the run-start beat of an open run, as the numberer does. A counted run whose last capture
the accumulator drops must raise capture enable again with the run still open and end with its
count. A STOP right after a shared-reference start, and a STOP in ACQUIRE, end runs whose beat
comes 120 cycles late, and the next run must not begin before that beat is reported. A run-level
commit in PULL_IN and in RUN restarts the run through a single PENDING cycle, with an acquisition
stand-in that drops its lock a cycle after its enable, as the acquisition does, and
``IRQ_STATUS.LOCK_LOST`` must stay clear until a lock really falls in PULL_IN. In the resampler's
testbench ``resampler_run_arming`` closes runs before and after their run-start beats and opens the
next one with enable high 30 cycles ahead of its beat. Its first capture must start on chip 0 with
nothing aborted, and in a run that stays open a capture must start at the first bin 0 after enable
rises again. With a pattern committed, the captures after enable rises again must take the kinds
and keystream positions that the pattern reference plans from the run start. ``resampler_ends_wrap`` runs N = 15 and P = 1 for 67,536 captures, past the wrap of
the checker's 16-bit end counts.

``control_spacing`` runs captures as close together as the numberer can make them, N = 15 and
P = 1 at ``TIMING_STEP`` 1.5, so the stand-in's period boundaries follow the beats of bin-0
chips 22.5 samples apart and starts and drops reach control 5 or 6 cycles apart. In a continuous
run the readout stalls until the numberer drops captures, the accumulator drops others 2 to 20
cycles after their starts, and slips, gaps and clips arrive in between. A counted run of 12
captures has the accumulator drop the one that spends the count. The model checks every context
and offer each cycle, the ledger of ``control_drop_order`` checks each record's count, and
``CAPTURES_STARTED``, ``CAPTURES_DROPPED``, ``SLIP_TOTAL`` and ``SLIP_LAST`` must match.

At the top level ``top_run_arming_early_end`` stops or aborts a continuous run within 16 cycles of
its start, and stops a tracking run in ACQUIRE. Each of the four single runs after it is started
while samples flow, as from a real converter, so the old run's chips reach the numberer with
capture enable high before the new run-start beat does. The run starts on a beat the block
chooses, which its first record gives, and the record must match the model.
``top_run_arming_counted_drop`` runs a counted run of three at N = 31, K = 4 and P = 2, which loses
captures for want of a clean buffer, and must end with three records and ``RUN_DONE``.

The segmented counter of the control unit has a testbench of its own (``control_counter_single``,
``control_counter_double`` and ``control_counter_cycles``, one for each shape in use). It counts
past 2^16 by events from reset, then loads the count just below every segment boundary and below
the wrap as reset ends and steps across with back-to-back largest steps, single steps and random
steps, comparing every cycle with a Python count. Loading is the only way to reach the upper
carries in a test, and it happens in the testbench alone. In the unit testbench,
``counters_across_carries`` loads the five event counters and the context model a few events short
of their 16-bit carry and of their wrap, runs captures with slips, drops and records through them
and reads the registers, and ``time_counter_wrap`` does the same for every segment of the cycle
count and for the trigger timestamp.

The tracking unit has a testbench of its own in ``dv/units/tracking`` (suite ``tracking.yaml``),
which drives ``tbs_tracking`` alone. Its chip streams are either random values or a received code
with a slow carrier rotation, a timing error and noise, and they arrive one to three chips a beat
with gaps. The replica engine behaves like an LFSR slot or like a memory slot that starts up to
four cycles late and misses single cycles. Expected values come from the model's loop arithmetic
(``tbs_model.loops``). The testbench cuts the chips it drove into periods from the first aligned
chip of code phase 0, forms each period's finger sums with ``fingers()`` and feeds them to
``TrackingLoops``. Every prompt power, every update on both outputs in order, dp and dd, and the
sequence of stages and lock flags must match exactly. A run cut short by a run start or a falling
enable must report a prefix of the model's events, and that prefix must hold every period that
ended at least 80 cycles before the cut. The CORDIC is also tested alone against ``cordic()`` on
every octant, the axes, the extremes of the 16-bit range and zero. Further entries cover N = 15
with one update a period at up to 2.67 chips a cycle, N = 1023 with 128-period updates on
full-scale chips (the widest sums), the FLL switched off, random loop settings, a run start in
mid-period, a falling enable, a reset in mid-run and shared-reference mode. The bound checker
asserts that neither the chip FIFO nor the period queue overflows and that no CORDIC input is
replaced before it is used.

Tracking with a pattern has an entry in each suite, and both take their expected values from
small references of the pattern rules written in the tests, not from the RTL. In
``tracking_pattern`` the testbench answers each prompt power with a verdict 11 cycles later, as
acquisition does, and the reference (``pattern_period`` in the tracking testbench) leaves
scrambled periods out, withholds periods whose verdict missed while a pattern is committed, and
breaks the FLL's chain across both before it hands the rest to ``TrackingLoops``. The cases are
runs of 3, 4 and 5 missed periods in and after the FLL stage, the same verdicts with no pattern
(every period used, release 1.0's latency), two scrambled captures of five run periods at bin
offset 5 (no prompt power, no update and steady NCO words while they pass, updates after), N = 15
at 2.67 chips a cycle with misses and a scrambled span, and random settings. Each case also
checks that flipping the pattern would have changed the model's events. In
``acquisition_pattern`` the loss reference (``pattern_loss``) gives each decision's run count and
the losing period for runs of ``P_S`` and ``P_S + 1`` misses (no loss, count 0), ``P_S + 2`` (loss
counted from the first miss, with loss counts of 1, 3 and 7) and the same runs with no pattern
(loss counts of 3 and 5). Decisions, their run periods and every verdict are compared, with the
11-cycle latency. The verification reference (``acquire_with_pattern``) is the model's search with the rule for missed
verification dwells, and the entry checks three and five missed dwells under ``P_S`` = 1 and
three with no pattern, dwell by dwell. The checkers assert that no scrambled or withheld period
reaches the loops, that under a pattern a period's verdict comes before it joins a block or
its FLL result, that a run of up to ``P_S + 1`` misses neither moves the loss count nor loses
lock, and that every prompt gets its verdict at the decision's latency.

Tests
-----

The top-level tests are in ``dv/tests/suites/top.yaml``, one entry per test so that the runner
spreads them over the cores, except the gap-free rule cases in ``top_gap_free_rule.yaml``, the
long gap-free runs in ``top_gap_free_long.yaml`` (see Long runs at the gap-free limit) and the
drop-order run in ``top_drop_order.yaml``. They run in shared-reference mode. The
tracking-mode and cold-acquisition entries are in ``top_tracking.yaml`` and
``top_acquisition.yaml`` and are described above. The entries of half-chip tap spacing and the
ring stride have suites of their own, described in the next section.

The continuous runs at the gap-free limit (``top_limit_*``, ``top_gap_free_rule_*``,
``top_gap_free_long_*``, ``top_spacing_limit_*`` and ``top_bus_rule_*``) are stopped as soon as
``CAPTURES_STARTED`` shows that their captures have started, and their records are read after the
STOP. A record can be published as late as the ring-size rule's 1,600 to 2,700 cycles after its
capture ends, by its number of codes, which at these shapes can be 20 or more captures later. The
converter stream holds at least six captures beyond those waited for, so it carries the capture
that is open at the STOP to its end. A stream that ended sooner would leave the block in STOPPING,
because a cycle with ``adc_valid`` low advances no capture, and the test then says so when it
fails.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - entry
     - what it checks
   * - ``top_bring_up``
     - One raw capture of a 15-chip m-sequence, end to end.
   * - ``top_raw_msequences``
     - Raw CIRs bit for bit: N = 15, 31, 62, 63, 127, 200, 255 and 300, K = 1 and 2, P = 1 to
       256, with multipath channels and noise.
   * - ``top_raw_gold_memory``
     - Raw CIRs of degree-5 and degree-7 Gold codes and of binary and ternary code-memory
       codes (one wrapping past chip 1023), K = 1 to 3.
   * - ``top_four_codes_floor``
     - K = 4 of mixed kinds with floor removal on some slots, including a slot whose code sum
       is not +1 or -1 (flag 7).
   * - ``top_float_formats``
     - Per-tap and block float bit for bit, a 50 dB range of path strengths, partial last
       blocks, full-range random input, every tap within half an ulp.
   * - ``top_single_path_floor``
     - A single path on a chip instant with floor removal gives (N + 1) h on one tap and
       exactly 0 on every other, at N = 15, 127 and 255.
   * - ``top_two_transmitters``
     - Use case 4: two degree-7 Gold codes from two transmitters summed at the converter,
       K = 2, raw and per-tap float, cross-talk included.
   * - ``top_code_1023``, ``top_code_1024``
     - One capture at N = 1023 (raw) and at N = 1024 (block float).
   * - ``top_sample_gaps``
     - ``adc_valid`` gaps: exact CIRs, the sample-gap flag inside a capture, and no flag for a
       gap between two captures.
   * - ``top_limit_15``, ``top_limit_15_seed5``, ``top_limit_31``, ``top_limit_63``,
       ``top_limit_127``, ``top_limit_255``, ``top_limit_1023``
     - Continuous runs at P = 2 K ceil(N/128), raw, with W ready for ceil(256 f) cycles in a
       row out of every 256 and refused for the rest, the burstiest pattern the specification
       allows, AW ready half the time and B within 40 or 64 cycles, out of order. No capture
       may be dropped, sequence numbers must be consecutive, every record must match the
       model, and ``CAPTURES_DROPPED``, ``RECORDS_DISCARDED`` and the counts of started and
       published captures must agree. Each prints the share of codes answered with a TOA.
   * - ``top_limit_15_long``, ``top_limit_15_long_seed2``, ``top_limit_15_long_seed3``
     - The same at N = 15 for 600 captures with B anywhere up to 64 cycles, at three seeds.
   * - ``top_limit_21``, ``top_limit_33``
     - The same at N = 21 and 33, K = 1, P = 2, with B anywhere up to 64 cycles. A raw record
       of N = 21 is 21 beats in 21 cycles, so W must take every cycle, and one of N = 33 is 30
       beats in 33 cycles, so W is ready in 233 cycles of every 256. Both show that chip
       spacing keeps the condition of release 1.0 where the bus is nearly or wholly busy.
   * - ``top_limit_31_two_codes``
     - The same at N = 31, K = 2, P = 4 in per-tap float, where the shadow code window is
       swapped at every code.
   * - ``top_limit_15_four_codes``, ``top_limit_31_four_codes``
     - K = 4 of m-sequences and Gold codes at N = 15 and 31, P = 8.
   * - ``top_limit_15_memory``, ``top_limit_15_one_memory``, ``top_limit_31_memory``,
       ``top_limit_127_memory``, ``top_limit_1024_memory``
     - Code-memory codes at the limit: two binary and two ternary codes at N = 15, 31 and 127,
       K = 4, one at the worst word alignment and one wrapping past chip 1023 (at N = 15 every
       code starts in the last four chips of a word), one ternary code starting on the last chip
       of a word at N = 15, K = 1, and one ternary code filling the memory at N = 1024.
   * - ``top_gap_free_rule_raw_15_k4``, ``top_gap_free_rule_block_float_16_k1``,
       ``top_gap_free_rule_block_float_16_k1_slow_b``
     - The edges of the rule, with W ready in exactly ceil(256 f) cycles of every 256 in one
       stretch, AW always ready and every B handshake a fixed time after its burst's last W
       beat: raw N = 15, K = 4 (three code-memory codes and an m-sequence), P = 8, W low 76 and
       high 180, B after 64 cycles, 400 captures, and block float N = 16, K = 1, P = 2, W low
       144 and high 112, B after 4 cycles and after 64, 375 captures. No capture may be dropped
       and every record must match the model.
   * - ``top_firstpath_spaced``, ``top_firstpath_spaced_four_codes``
     - Single captures, each started once the previous record is in the ring, at N = 15, 31,
       63, 127 and 255 with P = 2, 3 and 8, K = 1 and K = 4 (m-sequences and Gold codes), on
       channels of a weak first path and a path 4 dB stronger 1 to 6 chips later. Every code must
       carry the model's TOA.
   * - ``top_period_change_31``, ``top_period_change_15``
     - A continuous run under the limit's W, AW and B backpressure goes from long captures
       (N = 31, P = 16 and N = 15, P = 32, about 500 chips) to the limit P = 2 and back, each by
       a committed change of P. The first short capture follows the commit in the last long one.
       The first long capture after the second commit is found from ``CAPTURES_STARTED``, which
       stands still for a long capture, and the model's captures are rebuilt from there. No capture
       may be dropped or discarded and every record must match the model.
   * - ``top_back_end_change``
     - FORMAT, PERIODS and FLOOR_REMOVAL, then CODE_COUNT, committed in the middle of a
       capture. The next capture takes the new set with no gap, and ``COMMIT_PENDING`` is set
       until then.
   * - ``top_run_level_change``
     - CODE_LENGTH and the slot committed in the middle of a capture: that capture completes,
       the run restarts with N = 31, and the new run's records are exact.
   * - ``top_readout_stall_drops``
     - W held low for 1,500 cycles: whole captures are dropped, each counted in the next
       header, in ``CAPTURES_DROPPED`` and in ``IRQ_STATUS.DROP``. No record is torn. Eight
       captures after W is back the run is gap-free again, so no later capture may be dropped.
   * - ``top_drop_order_slipping``
     - Shared reference, N = 19, K = 1, raw, P = 2, ``TIMING_STEP`` 1.5 and constant data, a
       continuous run of over 100 captures. The elastic buffer slips and captures are dropped
       after the next one has started at the numberer. The sequence numbers between two published
       records must be exactly the dropped and discarded captures that the later header counts.
   * - ``top_ring_full``
     - Software stops reading: the ring holds ``RING_COUNT`` - 1 records, later ones are
       discarded whole and counted, ``IRQ_STATUS.DISCARD`` is set, the ring wraps.
   * - ``top_payload_bus_errors``
     - SLVERR on the first payload burst of one record and DECERR on the last of another.
       Both become stubs with flag 5, published in turn. The first one's original header
       is answered 300 cycles late, after later bursts.
   * - ``top_header_slverr``, ``top_header_decerr``
     - An error on a header halts the ring (``RING_HALTED``, ``IRQ_STATUS.FATAL``, producer
       stuck) and later records are discarded and counted. After ``RING_INIT`` the next
       record lands in slot 0 with the discard count.
   * - ``top_ring_init_refused``
     - ``RING_INIT`` with a record in flight gets SLVERR and changes nothing.
   * - ``top_abort_accumulation``, ``top_abort_correlation``
     - ABORT in the middle of a capture, with and without the previous capture correlating:
       earlier captures still give records, the aborted one gives none, and a single capture
       started straight after is delivered, not dropped.
   * - ``top_code_memory_writes``
     - A code-memory write gets SLVERR and changes nothing while a live capture uses a memory
       slot, and is taken in a run whose slots 0..K-1 hold only LFSR codes.
   * - ``top_code_memory_count_dropped``
     - N = 255, K = 2 with slot 1 a memory code. CODE_COUNT = 1 is committed in capture 2 and
       a write to the code follows while capture 2 still uses it. The response comes from the
       model's rule (SLVERR), the word is unchanged, and capture 2's record matches the old
       code. Once the K = 2 captures are through, the write is taken.
   * - ``top_code_memory_armed``
     - ARM with a memory code committed, then a rewrite of four words: every write gets
       SLVERR. The trigger starts a run that matches the model on the unchanged code, writes
       in the run are refused, and after the run the rewrite is taken.
   * - ``top_counted_and_stop``
     - A counted run gives exactly ``CAPTURE_COUNT`` records and ``RUN_DONE``. STOP in the
       middle of a capture ends a continuous run after that capture.
   * - ``top_reset_accumulation``, ``top_reset_correlation``, ``top_reset_bursts``
     - ``rst_n`` asserted mid-cycle during accumulation, during correlation, and with a burst
       half written and B responses held. An AW, a W (``CTRL.START``) and an AR (``ID``) are
       already valid in the first cycle after reset. The ring and the capture are programmed
       during CLEAR, and the held START gives a complete, exact record in slot 0 with
       sequence 0.
   * - ``top_register_reset_values``
     - Every register's reset value, ``STATUS`` in CLEAR and then READY and IDLE no sooner
       than 512 cycles after reset.
   * - ``top_register_access``
     - RW field masks, read-only registers unchanged by writes, ``CTRL`` reading 0, DECERR
       outside the map, shadow read-back, the code-memory window, ``TIME_LO`` counting 128 a
       cycle.
   * - ``top_interrupt_w1c``
     - W1C behaviour of ``IRQ_STATUS`` and ``irq`` following status and enable.
   * - ``top_commit_checks``
     - Every commit check refuses the whole set (N, K, P, format, undefined slot, LFSR
       degree, record above the stride in force). ``RING_INIT`` below the committed record
       gets SLVERR, and the next capture runs the set committed before.
   * - ``top_tracking_commit_checks``
     - In tracking mode, commits with ``TIMING_STEP`` of 2 + 2^-24, 3.0 and 1.999, and with
       ``BIN_OFFSET`` equal to N and 1023, are refused whole with ``STATUS.COMMIT_ERROR`` and
       ``IRQ_STATUS.COMMIT_ERROR``, and the shared-reference capture after them runs the set
       committed before. The same step and a ``BIN_OFFSET`` of 100 at N = 63 are accepted in
       shared-reference mode, whose capture must be exact (a step of 2 + 2^-24 leaves mu at zero
       for every chip of it), and a tracking commit with ``BIN_OFFSET`` = N - 1 is accepted.
   * - ``top_ctrl_bit_priorities``
     - COMMIT with START starts with the new set, ABORT or STOP cancel a START in the same
       write, DISARM wins over ARM.
   * - ``top_full_scale_65536``
     - Long, run by ``make test-long``. N = 15, K = 4, P = 65,536 with every sample at the
       converter's limits and a programmed 45 degree carrier phase, so the derotator clamps
       and the Q bins reach 511 x 65,536. The record must be exact.
   * - ``top_ranging_two_paths``
     - Use case 3 on 20 two-path channels (N = 255, K = 1, P = 1, m-sequences), drawn as the
       first-path study draws them: the first path at chip 40 plus a random fraction, the later
       one 1 to 8 chips after it and 6 dB stronger, random phases. The converter noise puts the
       first path 20 dB over the per-tap noise power of the correlated output
       (``sigma^2 = a^2 N P / 200`` per rail for a path of ``a`` LSB, because a chip sample is
       four converter LSBs). Every TOA must equal the model's estimator on the same taps, and
       the test prints how many fall within 1/16 chip of truth, with the misses. The
       requirement's 200-channel figure is measured by the first-path study and the unit
       bench, because 200 captures would take too long here.
   * - ``top_float_sweep``
     - Per-tap float at N = 300, 1023 and 1024 (a ternary memory code), block float at N = 300
       and 1023 and with K = 3, bit for bit and every tap within half an ulp.
   * - ``top_trigger``
     - An armed trigger edge starts a single capture, which must match the model, clears
       ``STATUS.ARMED`` and sets ``IRQ_STATUS.TRIGGER``. ``TRIGGER_TIME`` must be the time of
       the cycle in which the pin rose, on the time base the first record fixes. A second edge
       while not armed starts nothing and is only timestamped.

Run control
~~~~~~~~~~~

The run-control entries are in ``top_run_control.yaml`` and the probes (``top_probe_*``) in
``top_probe.yaml``. In their shared-reference runs the converter plays throughout, as it does in
a system, so the block chooses each run's start beat. A first single capture started on a known
beat fixes the time base. After it the scoreboard places every run from its first record's
timestamp, which must fall between the START write and the ``STATUS`` read that shows RUN, and
compares the record with the model byte for byte.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - entry
     - what it checks
   * - ``top_run_control_early_stop``
     - Shared reference, N = 31, K = 2, P = 4, raw. A continuous run is stopped 4, 7, 14 and 44
       cycles after its START is taken, and single runs follow 3,000 cycles apart. The stopped
       run starts no capture, or capture 0, which must then be published. Each single run must add
       exactly one to ``CAPTURES_STARTED`` and ``RECORDS_PUBLISHED``, none to the drop and
       discard counts, and give its own exact record. At the end every capture started is
       published, dropped or discarded.
   * - ``top_run_control_early_abort``
     - The same with ABORT. A capture 0 that the ABORT ends gives no record and no count.
   * - ``top_run_control_abort_then_run_*``
     - Shared reference, raw, three gap-free shapes: N = 31, K = 2, P = 4, then N = 15, K = 1,
       P = 8, then N = 127, K = 1, P = 2. A single run is aborted as soon as
       ``CAPTURES_STARTED`` shows its capture, which must have reached the accumulator (one
       clear-only job is offered). A counted run of four starts as soon as the sequencer is in
       IDLE, and after a second such abort a continuous run is stopped once four captures have
       started. Neither run may drop a capture, and every record must match the model. The
       aborted buffer's clear-only pass covers only the pairs of its N, so it is clean again
       before the next run's capture 0 ends.
   * - ``top_run_control_tracking_stop``
     - A tracking run on a silent converter, which never locks, is stopped and then aborted 600
       cycles into ACQUIRE. Neither run changes a counter, both raise ``RUN_DONE``, and the
       shared-reference single runs after them must behave as above.
   * - ``top_run_control_counted_drops``
     - Three counted runs of ``CAPTURE_COUNT`` 3 at N = 31, K = 4, P = 2, below the gap-free
       limit of 8, so captures are dropped. Each run must reach IDLE with ``RUN_DONE`` within
       ``3 (2 S + C) + 400`` cycles of its start beat (S the capture span, C its correlation),
       with exactly three exact records that count the drops before them.
   * - ``top_run_control_counted_drops_pattern``
     - The same with a committed pattern, N = 15, P = 1, P_S = 1 and D0 = 0. With A = 4
       periodic captures are dropped and with A = 1 scrambled ones. A capture that starts while
       the count is not spent must start where the plan from the run start puts it. One that
       waits for a drop to be known may start at any bin 0 from the end of the capture before it
       to 11 periods after the end of the dropped capture, and a bin 0 inside a slot's span after
       its first period gives the span's end instead. The 11 periods hold 75 cycles,
       which are the elastic buffer's 4 steps and 39 entries and the 32 cycles that PENDING
       keeps for a drop. The record's timestamp names the start, and the record must match the
       model for a capture planned from there. Runs of 3 and 24 captures must end by the end of
       planned capture ``3 * CAPTURE_COUNT - 1``, plus 1,500 cycles, plus 17 periods for every
       capture after the count.
   * - ``top_run_control_slip_drops``
     - Shared reference, ``TIMING_STEP`` 1.5 and constant converter data, so the elastic buffer
       slips, and N = 19, K = 1, raw, P = 2 in a continuous run, so captures are dropped. Each
       record's dropped count and flag 3 must match the sequence numbers missing before it, and
       ``CAPTURES_DROPPED`` must equal their sum plus the captures started after the last record.
   * - ``top_run_control_lock_registers``
     - Tracking mode, N = 41, SEGMENTS 4, LOCK_COUNT 1, LOSS_COUNT 3, a strong clean path at
       three delays. ``ACQ_STATUS``, ``ACQ_PHASE`` and ``STATUS`` are read in turn from START,
       4 to 6 cycles apart. Code lock is one event, so from the first read that shows it every
       read must show it too: state 3, the model's phase and ``CODE_LOCK``.
   * - ``top_probe_arming_sweep``
     - Shared reference, N = 31, K = 2, P = 4, raw, the converter running throughout. A
       continuous, a single and a counted run (``CAPTURE_COUNT`` 3) are each stopped and each
       aborted 0 to 58 cycles after START was answered (13 delays), and each is followed by a
       run of another kind: single after continuous, counted after single, continuous stopped
       after two captures after counted. The ended run must raise ``RUN_DONE`` and give a record
       for every capture it started but the one an ABORT discards. The next run must start
       exactly its own captures, drop none, raise ``RUN_DONE``, and give records that match the
       model. ``top_probe_arming_sweep_full_0`` to ``_3`` (long) take every delay from 0 to 60,
       16 delays an entry.
   * - ``top_probe_slip_drop_shapes``
     - Shared reference, constant data, ``TIMING_STEP`` 1.625, 1.75, 1.875 and 1.5 with N, K
       and P of (19, 1, 2), (15, 2, 2), (23, 1, 1) and (17, 2, 2), raw, continuous runs of
       about 250 captures, one after the other. Every record's dropped count and flag 3 must
       match the sequence numbers missing before it, across runs too, since a drop after a run's
       last record is counted in the next run's first. ``CAPTURES_DROPPED`` of each run must
       equal what its records count, less what came from the run before, plus the captures after
       its last record. Each shape must both slip and drop.
   * - ``top_probe_slip_drop_shortest``
     - As above, with one shape at the shortest capture spacing, ``TIMING_STEP`` 1.5 and N, K
       and P of (15, 1, 1), so that captures start or drop 5 or 6 cycles apart.
   * - ``top_probe_lock_counts``
     - As ``top_run_control_lock_registers``, for N = 31, 41 and 127 with LOCK_COUNT 1 to 4,
       each at two delays.
   * - ``top_run_control_tracking_commit``
     - Tracking mode, N = 127, one clean path, ``BIN_OFFSET`` 20, continuous. A commit of a new
       offset in ACQUIRE, in PULL_IN and in RUN each restarts the run, which must lock again
       with ``IRQ_STATUS.LOCK_LOST`` clear throughout. No record carries the lock-lost flag, and
       every record's peak lies within one tap of the offset in force at its start.
   * - ``top_run_control_commit_early_in_acquire``
     - As above, with the commit in ACQUIRE made about 4 cycles after a restart from RUN has
       reached ACQUIRE, while the old run's last capture may still be in the back end.
   * - ``top_run_control_commit_sweep``
     - As above. A commit in PULL_IN restarts the run, and a second commit follows 2 to 46
       cycles after the new ACQUIRE begins, while chips of the locked run are still on their way
       to the numberer. Every third one gets a third commit inside the RESTART that follows. Then
       a commit in RUN and a second one 2 to 46 cycles into the RESTART. Every restart must lock
       again with ``IRQ_STATUS.LOCK_LOST`` clear and no checker firing, and every record's peak
       lies at the offset in force. The control bench's ``commit_early_in_acquire`` covers
       offsets 0 to 40 to the cycle.

Half-chip tap spacing and the ring stride
-----------------------------------------

Release 1.1 adds ``TAP_SPACING`` and the ring-stride rules, and their top-level entries sit in
three suites. ``top_spacing.yaml`` compares half-chip records with the model and with chip
records of the same stimulus, ``top_spacing_limit.yaml`` runs the gap-free condition of
half-chip spacing, spacing changes in a run and the ring slots under guard bands, and
``top_oversize.yaml`` holds a record larger than the stride in force. Every record is checked
byte for byte by the scoreboard as in the other suites, the spacing bit of its header included.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - entry
     - what it checks
   * - ``top_spacing_raw``
     - Raw half-chip records at N = 15, 16, 31, 127, 255 and 1024, K = 1 to 4 and P = 1 to
       256, with multipath channels, noise, random samples and floor removal on some slots,
       bit for bit against the model.
   * - ``top_spacing_tap_float``
     - Per-tap float half-chip records at N = 15, 16, 31, 127, 255 and 1024, a wide range of
       path strengths included, bit for bit and every tap within half an ulp of the model's
       integer tap. It prints how many float taps it decoded.
   * - ``top_spacing_block_float``
     - Block-float half-chip records (blocks of 16 half-chip taps) at N = 15, 16, 31, 127, 255
       and 1024, bit for bit and within half an ulp. It prints how many float taps it decoded.
   * - ``top_spacing_partial_blocks``
     - Block float at N = 15, 17, 19, 21, 31 and 127 with K = 2, whose last half-chip block
       holds 14, 2, 6 or 10 taps. The first code is weak near its end and the second strong at
       its start, so the last block's exponent must come from its own taps and its padding must
       be zero. It prints each last block's length and exponent.
   * - ``top_spacing_agree``
     - One stimulus captured in both spacings, at N = 127 (raw, K = 2), 31 (per-tap float) and
       255 (block float). Each code's TOA, noise mean and peak must be equal in the two records,
       the half-chip record's on-time taps must equal the chip record's taps, and in block float
       each decoded on-time tap must lie within half an ulp of the chip capture's raw tap. It
       prints each code's TOA, noise mean and peak.
   * - ``top_spacing_change``
     - A continuous raw run at N = 63, P = 4, on a stride that holds the half-chip record.
       ``TAP_SPACING`` = 1 is committed in the middle of capture 2 and 0 in the middle of
       capture 5, so captures 3 to 5 must be half-chip records and the others chip records,
       with no capture dropped.
   * - ``top_spacing_drift_plus``, ``top_spacing_drift_minus``
     - Use case 1 in half-chip spacing: the six-path channel at N = 255, P = 256, +40 ppm and
       +250 kHz (or -40 ppm and -250 kHz), no noise. The record must hold 2N taps, the half-chip
       CIR's error energy must be at most -45 dB against the peak tap, fitted at half-chip
       spacing, and the peak loss at most 0.3 dB against a zero-offset capture. Each prints the
       error, the peak loss and the slips beside the model's figures on the same words.
   * - ``top_spacing_1023``
     - Long, run by ``make test-long``. Two captures at N = 1023 in half-chip spacing, raw with
       K = 2 and then block float with K = 1, bit for bit.
   * - ``top_reset_set_over_stride``
     - ``RING_INIT`` to 192-byte slots before any commit, so the reset set's raw record of
       N = 255 (2,352 bytes) does not fit. Three single runs on that set write nothing to memory,
       every capture is counted in ``RECORDS_DISCARDED``, and ``IRQ_STATUS.DISCARD`` is set
       without ``IRQ_STATUS.RECORD``. A commit
       of a set whose record fills the slot exactly is then taken, and its first record matches
       the model and counts the three discards.

Each half-chip limit entry runs a continuous capture at P_min of the specification's gap-free
table for its format, N and K in half-chip spacing. The test works out P_min and f from the
record size and fails unless they agree with the table and with the model. W is then ready in
ceil(256 f) cycles of every 256 at random places, redrawn every eight windows so that no run of
256 cycles falls short of the quota, AW is ready half the time, and B comes 1 to 48 cycles after
a burst's last W beat, out of order. No capture may be dropped, sequence numbers must be
consecutive, ``CAPTURES_DROPPED``, ``RECORDS_DISCARDED`` and ``IRQ_STATUS.DROP`` must stay
clear, the started and published counts must equal the records read, and every record must have
the half-chip size and match the model. The test also fails when a window of 256 cycles offered
fewer ready cycles than the quota or a B response came more than 64 cycles after its last W
beat. Each entry prints the W figures seen at the port (ready share, fewest ready cycles in a
window, beats taken, longest refusal of an offered beat, latest B response) and the share of
codes answered with a TOA. The readout FIFO's fill is not visible at the ports, so it is not
printed.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - entry
     - what it checks
   * - ``top_spacing_limit_raw_15_k1``, ``top_spacing_limit_raw_15_k4``,
       ``top_spacing_limit_raw_31_k4``, ``top_spacing_limit_raw_127_k1``,
       ``top_spacing_limit_raw_127_k4``, ``top_spacing_limit_raw_255_k1``,
       ``top_spacing_limit_raw_1023_k1``
     - Raw at the table's limit (P = 4, 13, 13, 3, 12, 4 and 16), for 200, 60, 30, 30, 10, 8
       and 2 captures.
   * - ``top_spacing_limit_tap_float_15_k1``, ``top_spacing_limit_tap_float_127_k4``,
       ``top_spacing_limit_block_float_15_k4``
     - Per-tap float at N = 15, K = 1 and N = 127, K = 4, and block float at N = 15, K = 4, at
       the chip-spacing limit, for 200, 12 and 80 captures.
   * - ``top_spacing_limit_raw_31_k1``, ``top_spacing_limit_raw_255_k4``,
       ``top_spacing_limit_tap_float_15_k4``, ``top_spacing_limit_tap_float_31_k1``,
       ``top_spacing_limit_tap_float_31_k4``, ``top_spacing_limit_tap_float_127_k1``,
       ``top_spacing_limit_tap_float_255_k1``, ``top_spacing_limit_tap_float_255_k4``,
       ``top_spacing_limit_block_float_15_k1``, ``top_spacing_limit_block_float_31_k1``,
       ``top_spacing_limit_block_float_31_k4``, ``top_spacing_limit_block_float_127_k1``,
       ``top_spacing_limit_block_float_127_k4``, ``top_spacing_limit_block_float_255_k1``,
       ``top_spacing_limit_block_float_255_k4``
     - Long. The other shapes of N = 15 to 255 with K = 1 and 4. With the entries above and
       those of N = 1023 below, every shape of the table runs at its limit.
   * - ``top_spacing_limit_tap_float_1023_k1``, ``top_spacing_limit_block_float_1023_k1``,
       ``top_spacing_limit_raw_1023_k1_long``, ``top_spacing_limit_raw_1023_k4``,
       ``top_spacing_limit_tap_float_1023_k4``, ``top_spacing_limit_block_float_1023_k4``
     - Long. N = 1023 in every format: three captures of K = 1 in the float formats, five raw
       captures of K = 1 at seed 2, and two captures of K = 4 (32,736 cycles each) in every
       format.
   * - ``top_spacing_limit_raw_15_k1_long``, ``top_spacing_limit_tap_float_15_k1_long``,
       ``top_spacing_limit_raw_15_k4_long``, ``top_spacing_limit_block_float_15_k4_long``,
       ``top_spacing_limit_raw_31_k4_long``, ``top_spacing_limit_raw_127_k1_long``,
       ``top_spacing_limit_raw_127_k4_long``, ``top_spacing_limit_tap_float_127_k4_long``,
       ``top_spacing_limit_raw_255_k4_long``
     - Long. Runs of 30,000 to 45,000 cycles at another seed: 1,500, 2,000, 400, 500, 200, 200,
       50, 75 and 20 captures.
   * - ``top_spacing_change_raw_31``
     - A continuous raw run at N = 31, K = 1, P = 4, which meets both spacings' limits (4 in
       half-chip and 2 in chip spacing), under the W share of the half-chip record and on a
       stride that holds it. ``TAP_SPACING`` is committed right after a capture start, to half
       chip after about 12 captures and back to chip after 40 more, so the next capture is the first
       in the new spacing. No capture may be dropped, and every record must have the size of its
       spacing. It prints the W figures and the number of half-chip records.
   * - ``top_spacing_change_tap_float_31_k4``, ``top_spacing_change_block_float_127``
     - Long. The same for per-tap float at N = 31, K = 4, P = 8 and for block float at
       N = 127, K = 1, P = 2, where both limits are equal.
   * - ``top_spacing_commit_refused``
     - A raw run at N = 31, P = 4 on a stride one beat short of the half-chip record.
       ``TAP_SPACING`` = 1 committed in the run is refused with ``STATUS.COMMIT_ERROR`` and
       ``IRQ_STATUS.COMMIT_ERROR``, the shadow register reads 1, and the run goes on in chip
       spacing with no gap. After ``RING_INIT`` to exactly the half-chip record the same commit
       is taken, and the next capture gives a half-chip record.
   * - ``top_ring_stride_guard_bands``
     - A continuous run at N = 31, P = 13 with four slots defined goes through seven sets of
       ``FORMAT``, ``CODE_COUNT`` and ``TAP_SPACING``, three captures each, and every later set
       is committed in one write right after a capture start. The ring has 12 slots, whose stride holds the largest record of the seven sets
       and a guard band of 48 bytes. No burst may touch a guard band or the bytes on either side
       of the ring, every record must cover exactly its own bytes of its slot, the ring must
       wrap and no capture may be dropped. It prints how many records were checked whole in
       their slots.
   * - ``top_ring_init_accumulating_chip``, ``top_ring_init_accumulating_half``,
       ``top_ring_init_correlating_half``
     - A capture with a large record is live when the committed set shrinks to a small record,
       and ``RING_INIT`` to a stride (with its guard band) that holds only the small record must
       get SLVERR and leave ``RING_PRODUCER`` and the ring in force alone, and the large record
       must land whole in its slot. Once it is published, the same ``RING_INIT`` is taken, the
       next records start at slot 0 of the new ring, and a commit of the large set is refused.
       The large capture is raw, K = 4, chip spacing at N = 255, P = 8 against per-tap float,
       K = 1 (the case of release 1.0), raw, K = 1, half chip at N = 255 against raw, K = 1,
       chip, both while it accumulates with ``STATUS.READOUT_BUSY`` low, and raw, K = 1, half
       chip at N = 511, P = 1 while it correlates and its record is in flight, with
       ``READOUT_BUSY`` high.

The unit benches and the model test the pieces of both features. Each function below belongs
to the entry named in front of it, and the model's tests run with the other model tests under
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - ``compressor`` (``half_chip_partial_blocks``)
     - Every last-block length that odd N gives in half-chip spacing (2, 6, 10 and 14 taps),
       from N = 15 to 1023 in all formats, with noise in the absent taps of the last pair. It
       prints each N's last block and how many float taps it decoded.
   * - ``compressor`` (``spacing_changes_between_captures``)
     - Back-to-back captures whose spacing alternates, with every format pairing, first with
       no stall and then under backpressure, and then the same tags reused in the other spacing.
   * - ``compressor`` (``half_chip_backpressure``)
     - Half-chip captures of every format under heavy readout stalls and input gaps.
   * - ``compressor`` (``statistics_same_in_both_spacings``)
     - The same on-time taps give the same noise means and peaks in both spacings, with
       mid-chip taps near full scale so that any leak into the statistics shows.
   * - ``compressor`` (``throughput``)
     - With a ready readout at N = 15 and 255, the float formats never hold the tap stream in
       either spacing, and raw sends a beat every cycle and holds the taps back in half-chip
       spacing. It prints the beats and cycles of each capture.
   * - ``compressor_short_blocks`` (``block_float_short_last_blocks``)
     - Block-float captures of K = 1 to 4 in both spacings whose codes end in a block of one to
       three transfers, back to back with a ready readout and then under stalls, and followed by
       per-tap float, raw and other-spacing captures. The short blocks must hold the input,
       every record is compared with the model, and the checker must accept every hold.
   * - ``readout`` (``half_chip_records_all_formats``)
     - Half-chip records of every format with K = 1 to 4 at N = 15 to 127, at lengths whose 2N
       taps fill the last raw group, per-tap beat or block and at lengths that leave it partial.
       Each code must take 9 ceil(2N/16), ceil(2N/4) or 4 ceil(2N/16) payload beats.
   * - ``readout`` (``largest_records``)
     - Raw records of K = 4 at N = 1024 and 1023 in both spacings. The half-chip record of
       N = 1024 has 4,608 payload beats and takes 73,824 bytes, so the beat count needs 13 bits.
       The stride is exactly that, so the slots cross 4 KB boundaries at every offset it gives.
       It prints the payload bursts cut at a 4 KB boundary.
   * - ``readout`` (``mixed_spacings_in_flight``)
     - Sixty chip and half-chip records of random format, K and N interleaved under random AW,
       W and B backpressure with reordered and very slow responses, on a small ring that
       software drains late. Both spacings must be in flight together for over 500 cycles.
   * - ``readout`` (``half_chip_bus_errors``)
     - SLVERR and DECERR on payload bursts of half-chip records of every format beside chip
       records. The stubs keep the spacing bit, promise no payload and are published in turn.
       A header DECERR on a half-chip record then halts the ring, and after ``RING_INIT`` a
       payload error on a block-float record of N = 1023, K = 4 gives a stub.
   * - ``readout`` (``half_chip_float_at_limit``)
     - Per-tap and block float in half-chip spacing at the chip-spacing limit for nine shapes
       from N = 15 to 1023, with the payload offered one beat a cycle from each capture's start,
       W ready in ceil(256 f) cycles of every 256 in one stretch and B within 64 cycles. The
       readout must never hold the tap stream with room in its FIFO, never leave W idle with a
       beat queued, and take every record within its capture's time.
   * - ``readout`` (``half_chip_raw_at_limit``)
     - The same for raw at its half-chip limit, nine shapes.
   * - ``readout_rule_raw_15_k4``, ``readout_rule_block_float_16_k1``
     - The two top-level rule cases at the readout's ports, with the payload offered at the
       compressor's pace from each capture's start, W refused in one stretch and B at 64 and
       32, or 4 and 64, cycles after the last W beat. W must never be ready and idle while a
       payload beat has been in the readout for four cycles or more or a header could go
       (see Long runs at the gap-free limit), the stream is never held with room in the FIFO,
       and every capture is taken within its time.
   * - ``readout_rule_sweep_chip``, ``readout_rule_sweep_half_chip``
     - The same checks for two shapes at each N from 15 to 34, with K = 1 to 4 and raw, per-tap
       and block float taking turns (raw is left out where no bus carries it), at their own
       P_min and W share in each spacing, B at 64 and 4 cycles in turn, and up to four idle
       cycles between codes in half the shapes.
   * - ``readout`` (``one_beat_a_cycle``)
     - Captures of both spacings and every format back to back at N = 15 with W always ready.
       Every payload beat is taken in the cycle it is offered, across capture boundaries too.
   * - ``readout`` (``oversize_records_discarded``)
     - Records larger than the 256-byte stride in force, directed around it (exactly the
       stride, one beat over, and over only through half-chip spacing) and then random, under
       backpressure. Each is discarded whole, nothing of it reaches memory, its first-path
       answers are matched and dropped, and the next published header counts it.
   * - ``readout`` (``oversize_records_ring_full``)
     - Records over the stride while the ring is full and after it drains. Each is discarded
       once, whichever rule refuses it, and the next published header counts every discard.
   * - ``readout`` (``oversize_after_ring_init``)
     - ``RING_INIT`` changes the stride while a record's first beat waits, which the readout
       takes in the next cycle. The record is judged against the new stride, discarded at 256
       bytes and written at 272.
   * - ``control_registers`` (``commit_checks``)
     - Record sizes of both spacings at the stride that just holds them and 16 bytes below,
       and a COMMIT refused together with the ``RING_INIT`` of its write.
   * - ``control_registers`` (``commit_meets_capture_start``)
     - P and ``TAP_SPACING`` change at every commit. A start in the cycle of COMMIT takes the
       old set and a start one cycle later the new one, with no restart.
   * - ``control_registers`` (``ring_stride_checks``)
     - COMMIT checks the stride in force, not ``RING_STRIDE``. ``RING_INIT`` below the committed
       record gets SLVERR and changes neither the ring nor the rest of ``CTRL``. Beside a COMMIT
       it is checked against the sets committed before and after, and a refused one refuses the
       COMMIT with it.
   * - ``control_registers`` (``ring_init_against_live_contexts``)
     - ``RING_INIT`` is refused while a live context holds a record above the new stride,
       although the committed set has shrunk and no record is in flight, and is taken once that
       context is freed. A stride that holds every live record is taken while captures
       accumulate.
   * - ``control_registers`` (``ring_init_meets_capture_start``)
     - A write of COMMIT and ``RING_INIT`` that shrinks both is refused whole wherever a capture
       starts around it. A write that shrinks the set and keeps a stride that holds both is
       taken, and a start in its cycle takes the old set.
   * - ``control_registers`` (``trigger_start_meets_combined_write``)
     - An armed trigger starts capture 0 in the cycle of a write of COMMIT and ``RING_INIT``
       that would shrink a 73,824-byte set and its stride to 4,144 bytes. The capture takes the
       old set and the whole write is refused.
   * - ``control_registers`` (``register_header``)
     - The register header's ``TAP_SPACING`` values and payload-beat macros of both spacings
       against the specification.
   * - ``postcorr_half_chip_ready`` (``half_chip_ready``)
     - Exact taps, none lost or repeated, with the tap stream's ready following the raw
       half-chip pattern of 4 cycles in 9, bunched or spread, and random stalls on top, for
       N = 15, 31, 127 and 255 and K = 1 and 4. From N = 127 on, the holding bank must hold the
       correlator.
   * - ``postcorr_half_chip_ready`` (``flush_while_held``)
     - With the tap stream held to that pattern at N = 15 and 16, K = 4, the run's N changes
       while the speculative fill stands and a job still has reads to make. The fill is thrown
       away and every job in flight completes with exact taps.
   * - ``resampler_elastic``, ``resampler_elastic_small`` (``test_elastic_slip_rule``)
     - The elastic buffer's departures, marks and spare end entries cycle by cycle, and the
       order of its slip records, against a model of the specification's slip rule for the
       registered admission, at chip rates from below two to three a cycle, at 32 entries
       (N = 15, 16, 17 and 31) and 4 entries (N = 3 to 6). More than 100 slips must occur.
   * - ``firstpath`` (``test_lobe_climb_three``)
     - Earlier paths whose first accepted tap lies three half-chips or more below the top of
       its lobe, at N = 63 and 255, so that the search back climbs the most it can. The model
       picks the channels, and every TOA must be bit-exact. It prints how many such paths it
       found.
   * - ``dv/model/tests/test_spacing.py``
     - Record sizes and the gap-free table against the specification, the stride checks of
       commit and ``RING_INIT`` with live captures, header bit 57, tap order and packing of each
       format at half-chip spacing, the last partial block, one capture in both spacings, the
       ``TAP_SPACING`` register, and the bus bound in half-chip spacing only
       (``test_gap_free_bus_bound_only_in_half_chip_spacing``).
   * - ``dv/model/tests/test_tracking.py``
     - The half-chip ideal CIR and its fit, and worked examples of the registered slip rule.

Scrambled captures
------------------

Release 1.2 adds scrambled captures. The model gives them bit for bit: its keystream is AES-128
in counter mode through the ``cryptography`` package, checked against FIPS-197 Appendix C.1 and
against a second AES written from the standard in the model's own tests, and its schedule,
live correlation, records and commit checks are written from the specification. The unit
testbenches of the keystream and the live correlator check their units against that AES and
against their own references of the sums. The keystream's ``keystream_commits`` entry drives
the unit as control and the numberer do around two and three commits before consecutive slots,
and checks every start against the set in force at its slot's decision. At the top level the stimulus sends the periodic code
with keystream bursts at the pattern's slots, and every scrambled record is compared byte for
byte with the model, its kind, match flag and keystream position included. The entries are in
``top_scrambled.yaml`` and ``top_scrambler_commits.yaml`` in shared-reference mode and in
``top_scrambled_tracking.yaml`` and ``top_scrambled_stats.yaml`` for tracking, slips, aborts,
the gap-free condition and the statistical targets.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - entry
     - what it checks
   * - ``top_scrambled_raw``, ``top_scrambled_half_chip``, ``top_scrambled_floats``
     - Raw, per-tap float and block float scrambled records in both spacings at N = 15 to 255,
       P_S = 1, 2 and 8, D0 = 0, 5 and 40 and A = 1 and 3, bit for bit, float taps within half
       an ulp.
   * - ``top_scrambled_long_bursts``
     - Raw records of long bursts, P_S = 256 at N = 15, 128 at N = 31 and 64 at N = 63, bit for
       bit, so that the keystream runs over tens of counter blocks within one capture.
   * - ``top_scrambled_path_32``
     - A path at delay 32 with D0 = 0: tap 32 sums every chip of the burst, and the next
       periodic captures' floor-removed off-peak taps are exactly zero.
   * - ``top_scrambled_run_start``, ``top_scrambled_every_capture``, ``top_scrambled_anchor_in_run``
     - Slots at run period 0, A = 0 with a transmitter on a wrong key, and an anchor committed
       during a run with the periodic capture cut at it.
   * - ``top_scrambled_context_drop``
     - The readout stalled until contexts run out: 18 scrambled captures dropped, every later
       record bit-exact at its slot's position, drop counts right.
   * - ``top_scrambled_commit_sweep_a0``, ``top_scrambled_commit_sweep_a1``
     - Commits of key, counter and pattern fields at every offset from 0 to 40 cycles before a
       scrambled start, A = 0 and 1, each record bit-exact under the set it took.
   * - ``top_scrambler_commits_fault``
     - N = 31, P = 8, A = 1, P_S = 2, per-tap float: a counter commit 60 cycles before slot 2,
       which starts in its hold and takes set A, and another 66 cycles before slot 3, which
       starts in that hold and takes set B. Every record bit-exact, slots 2 and 3 under A and B.
   * - ``top_scrambler_commits_sweep``
     - The same pattern with two counter commits before consecutive slots, each 60 to 330
       cycles ahead in steps of 30 (90 pairs), every tenth pair with a third. Every record
       bit-exact under a set that the commit and chain timing allows.
   * - ``top_scrambler_commits_hold_end``
     - A = 0, N = 15, P_S = 1: a commit 100 to 160 cycles before a slot and a second one 1 to 9
       cycles after its hold ends, while slots decided in the hold's last cycles still start.
       Every record bit-exact.
   * - ``top_scrambled_stride``, ``top_scrambled_stub``, ``top_scrambled_registers``
     - The stride refusal of a scrambled record and no write outside a guarded slot, a bus
       error on a scrambled payload, and the scrambler registers (keys read 0).
   * - ``top_scrambled_abort``
     - ABORT in the middle of a scrambled capture and a new run: the next run's positions start
       from 0 and its records are bit-exact.
   * - ``top_scrambled_gap_free``
     - N = 15 and 31 at the result bank's limit with W ready in the pattern's share of cycles:
       no capture dropped, every record bit-exact.
   * - ``top_scrambled_slips``
     - A timing step 0.1% short of 2.0 with the transmitter's clock matched, so scrambled
       captures slip: the CIRs stay aligned, within the tracking figure of the model's.
   * - ``top_scrambled_gain``
     - Processing gain of the scrambled correlation against 10 log10(P_S * N).
   * - ``top_scrambled_match``, ``top_scrambled_match_full`` (long)
     - 20 and 20 (200 and 200) captures with a wrong and the right key at -5 dB SNR per chip and
       P_S * N = 4,080, with ``SCR_MATCH`` = 20. A wrong-key window is complex Gaussian, so the
       flag compares the largest of 64 exponential powers with the mean of 32, and the union
       bound puts a false match at 1.2e-5 per capture.
   * - ``top_scrambled_ranging``, ``top_scrambled_ranging_full`` (long)
     - Ranging on scrambled captures with the use case 3 channels, 20 (200) channels of 4,080
       chips, every TOA equal to the model's.
   * - ``top_scrambled_tracking_plus``, ``top_scrambled_tracking_minus`` and their ``_full``
       entries (long)
     - Tracking mode at +/-40 ppm and +/-250 kHz with the transmitter's pattern running at a
       random phase before START. The block locks, reports the burst as a miss run, software
       commits the anchor from it, and 8 (100) patterns follow with every scrambled capture
       matched, no lock lost, no drop, and each scrambled CIR within -45 dB of the model's
       zero-offset CIR.
   * - ``top_scrambled_tracking_1023``, ``top_scrambled_tracking_1023_full`` (long)
     - The same run at N = 1023 with P = 16 (the gap-free limit), A = 1, P_S = 1 and D0 = 0, so
       G = 1 and T = 18, at +40 ppm and +250 kHz. After the anchor 4 (100) patterns follow with
       every scrambled capture matched and within -45 dB, and every periodic record with no
       missed period and flag 8 clear, because the guard period keeps the burst's last chips out
       of the next periodic capture. A loss in PULL_IN before RUN is allowed and logged.


The bus rule at its edge and checker cases
------------------------------------------

The suite ``top_bus_rule.yaml`` runs the gap-free condition exactly as the specification states it,
with no margin. The test works out P_min, f and ceil(256 f) from the record size and fails unless
the model agrees. W is then low for 256 - ceil(256 f) cycles and high for ceil(256 f), over and
over, AW is always ready, every B response is offered a fixed 64, 32 or 4 cycles after its burst's
last W beat (counted from that beat also when W ran ahead of AW), and software reads every record
within a few cycles of its publication into a ring of 100 slots. Each run checks at the ports that
every window of 256 cycles held exactly the quota and every B came at exactly its latency, and
fails otherwise. No capture may be dropped, sequence numbers must be consecutive, the counters must
agree, and every record must match the model. The sweep's ``only`` plusarg picks shapes of a part
by their index in it (``only=13``), so that one shape can be rerun with the part's seed and ring
stride. The plusarg ``phase`` sets where the W window starts.

The same suite holds scrambler commits aimed at consecutive slots and legal captures that have
fired a checker. A scrambled record must match the model under the set in force when its capture
started. Because the tests see only the ports, a capture whose first beat reaches the port 89 to
129 cycles after a commit's B response may take either set, and its record must then match one of
them, while the sets a run takes never go back.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - entry
     - what it checks
   * - ``top_bus_rule_four_codes_15_b64``, ``_b32``, ``_b4``
     - N = 15, K = 4 (three code-memory codes and an m-sequence), raw, chip spacing, P = 8, so
       f = 0.7 and W is ready 180 cycles in 256, for 400 captures with B at 64, 32 and 4 cycles.
   * - ``top_bus_rule_block_float_16_b64``, ``_b32``, ``_b4``
     - N = 16, K = 1, block float, P = 2 on full-range random samples, f = 7/16, W low 144 and
       high 112 cycles, 400 captures.
   * - ``top_bus_rule_sweep_short``
     - Eight shapes of N = 15 to 34, K = 1 to 4, every format and both spacings at P_min, 100
       captures each, B at 64 cycles.
   * - ``top_bus_rule_late_answers``
     - Block float in half-chip spacing at N = 15, K = 3 and N = 19, K = 2 on random samples, the
       second part's shapes 2 and 12 on its seed and stride, 100 captures each with the W window
       at phase 118. First-path answers come about 1,000 cycles late and in clumps, so a backlog
       of headers builds up while W is the bottleneck, and no capture may be dropped for it.
   * - ``top_bus_rule_sweep_part0`` to ``part7``
     - Long. Every shape of N = 15 to 34, 47 and 63, K = 1 to 4, three formats and both spacings
       whose f is at most 1 (515 shapes), every other one on random samples, 100 captures each.
   * - ``top_scrambler_two_commits``
     - N = 31, K = 1, P = 8, per-tap float, A = 1, P_S = 2, D0 = 0 (T = 13), anchor 3, a
       continuous run. A new ``SCR_COUNTER3`` is committed 60 cycles before slot 2 reaches the
       port and another 66 cycles before slot 3. Slot 2 must be exact under the first set and
       slot 3 under the second.
   * - ``top_scrambler_hold_sweep_short``, ``top_scrambler_hold_sweep_seed1`` to ``seed6``
     - The same run with commit pairs 60 to 330 cycles before two consecutive slots, on a grid of
       30 cycles at one seed and, long, of 15 cycles at six seeds, whose grids start at other
       cycles. It prints how many scrambled records had one set allowed and which records differ
       from the model.
   * - ``top_block_float_17_k3``, ``top_block_float_codes``, ``top_block_float_half_chip``,
       ``top_block_float_random_shapes``, ``top_block_float_scrambled_86``,
       ``top_block_float_continuous_113``
     - Block-float captures with W and AW always ready and B after 1 to 8 cycles: single
       captures at N = 17, K = 3, P = 4, K = 2 to 4 at N = 17 to 49, half-chip spacing, 40
       random shapes, a scrambled capture at N = 86 (A = 2, P = 5, P_S = 1) and a continuous run
       at N = 113, P = 1, where drops are allowed and counted. No checker may fire and every
       record must match the model.
   * - ``top_past_65536_captures``
     - Long. N = 15, K = 1, raw, P = 1 in one continuous run until more than 65,536 captures
       have been started and more than 65,536 records published or discarded, so that more than
       65,536 captures have passed the whole chain (about 105,000 captures and 790,000 cycles,
       30 minutes). No checker may fire, every record must match the model and count the
       captures missing before it as dropped or discarded, and the counters must add up.

Long runs at the gap-free limit
-------------------------------

At the rule's W share the bus has almost nothing to spare. Per-tap float at N = 15, K = 4, P = 8
needs 22 beats every 60 cycles, 93.9 in every 256, and W is ready in 94. A ready W cycle that
carries nothing while a beat could legally go is lost for good, and every later record then
waits a little longer for publication while it holds its ring slot and its readout entries,
until one of them runs out and a capture is dropped. A loss of a few cycles in a thousand shows
only over thousands of captures, so the entries below run that long, at the top level and at the
readout's ports. W, AW and B keep the rule exactly, as in the previous section. W is ready in
ceil(256 f) consecutive cycles of every 256, AW is always ready, and every B response comes 64
cycles after its burst's last W beat.

The suite ``top_gap_free_long.yaml`` runs ``tbs_top`` from reset in shared-reference mode, with
m-sequence slots and random converter samples, continuously at P_min in chip spacing, with the W
window at a random phase. Software polls ``RING_PRODUCER`` every 8 cycles and hands every
published slot back at once. Each run checks every record against the model, sequence numbers
that follow one another, timestamps exactly one capture apart, no dropped or discarded count
and no flag 3 or 4 in any header, ``CAPTURES_DROPPED``, ``RECORDS_DISCARDED`` and
``IRQ_STATUS.DROP`` and ``DISCARD`` clear, and ``CAPTURES_STARTED`` and ``RECORDS_PUBLISHED``
equal to the records read. At the ports it checks that every window of 256 cycles held exactly
the quota and every B response came exactly 64 cycles after its last W beat. It also checks that
every record is published within the cycles of the ring-size rule under Records and the ring
after its capture ends, which is the time the specification sizes the ring for.

We take a capture's end from its header, as its timestamp in cycles plus P N / 2. A record was
published between the issue of the last ``RING_PRODUCER`` read that did not show it and the
answer of the first read that did, and it fails only when even the earlier of those cycles is
past the bound. The test logs the longest delay of every 100 and every 500 records and the
delay's slope over the run. For the first late record and the worst one it splits the delay at
the ports into the cycles from the capture's end to the record's last payload beat and to its
last header beat, the ready W cycles with no beat and the beats of any record between those two,
and the cycles from the header's B response to publication. A run stops at the first drop or
discard unless the plusarg ``keep_going`` is set, and the plusargs ``captures`` and
``samples_seed`` change its length and its converter samples.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - entry
     - what it checks
   * - ``top_gap_free_long_tap_float_15_k4``
     - Per-tap float at N = 15, K = 4, P = 8 (22 beats in 60 cycles, W ready 94 of 256) for
       700 captures, into a ring of 1,024 slots of 352 bytes at 0x20_0000_0000.
   * - ``top_gap_free_long_page_end_15_k4``
     - The same for 300 captures with a 4 KB stride and every slot starting 32 bytes before a
       page end, so the page boundary cuts every header into 2 and 4 beats.
   * - ``top_gap_free_long_spec_ring_page_end``
     - The page-end run on the same samples, into a ring of as many slots as captures of 60
       cycles finish in the cycles of the ring-size rule. No record may be discarded.
   * - ``top_gap_free_long_tap_float_15_k4_10000``,
       ``top_gap_free_long_tap_float_15_k3_10000``,
       ``top_gap_free_long_tap_float_25_k2_10000``,
       ``top_gap_free_long_block_float_32_k2_10000``
     - Long. 10,000 captures each of per-tap float at N = 15, K = 4 on other samples, at N = 15,
       K = 3, P = 6 (17 beats in 45 cycles, W 97) and at N = 25, K = 2, P = 4 (18 beats in 50
       cycles, W 93), and of block float at N = 32, K = 2, P = 4 (20 beats in 64 cycles, W 80,
       with no ready cycle to spare), 450,000 to 640,000 cycles each.
   * - ``top_gap_free_long_page_end_15_k4_2000``,
       ``top_gap_free_long_spec_ring_page_end_2000``
     - Long. The two page-end runs for 2,000 captures (120,000 cycles).

The readout's rule bench (``dv/units/readout/test_readout_rule.py``) drives the readout alone
under the same rule. It offers each capture's payload at the compressor's pace: raw a beat a
cycle, per-tap float in chip spacing a beat every other cycle, block float in chip spacing four
beats back to back once a block's 16 taps are in, and every float a beat a cycle in half-chip
spacing, with up to four idle cycles drawn between codes in some entries. It counts the ready W
cycles that carry nothing while a payload beat has been in the readout for four cycles or more,
or while a header could go, which is six cycles after its build and nine after the last B
response of its own and every earlier record's payload (the pipelines from there to W). Those
must be none. Two kinds of idle cycle are counted apart and allowed, W waiting inside a payload
burst planned on its first beat, which the readout does only once 16 bursts are planned and not
yet answered, and up to two cycles after a header piece of one or two beats, because the header
scheduler takes three cycles from one header burst to the next. The long entries run into a ring
of the specification's size and fail when the delay from a capture's last payload beat to its
publication grows by more than 0.05 cycles a record over the second half of the run, as a
least-squares slope. At case B's share, W idle in half a ready cycle of every 256 makes it grow
by about 0.17.

The pace bench (``dv/units/readout/test_readout_pace.py``) runs the shapes of the top-level long
runs at the readout's ports. It offers each payload beat in the cycle in which the compressor
gives it, from a model of the compressor's pace that matches a cycle log of ``tbs_top`` at five
shapes, and it replays the first-path answers per code from a trace of 400 captures of
``tbs_top`` at the same shape and rule (``estimator_delays.json``), in order and with the traced
computed flag, up to about 1,050 cycles after a code's last beat. W is ready in ceil(256 f)
consecutive cycles of every 256 at a drawn or given phase, B comes 64 cycles after the last W
beat, AW is always ready, and software frees each slot in the cycle after its publication. The
bench counts lost W cycles as the rule bench does and fails if a header ever reaches W sooner
than it allows, because the count would then be too high. It reports the lost cycles, the
spare ready cycles while captures stream, the stream's holds and the worst delay from a
capture's last payload beat to publication in every 500 records. It fails on a record discarded
or not published, a hold of the stream with room in the FIFO, a capture started late, or a
delay that grows, which is the worst delay of the last third of the records more than 100
cycles above that of the middle third. That is judged only where a third spans the trace, so
that both thirds hold its slowest answers.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - entry
     - what it checks
   * - ``readout_rule_tap_float_15_k4``
     - Per-tap float at N = 15, K = 4, P = 8, W ready 94 and refused 162 cycles, B at 64
       cycles, 400 captures with up to four idle cycles between codes.
   * - ``readout_rule_budget_shapes``
     - The other rows of the readout's budget table: raw and per-tap float at N = 15, K = 1 in
       chip spacing and raw at N = 15, K = 4 in half-chip spacing, 400 captures each with B at
       64 cycles.
   * - ``readout_rule_long_tap_float_15_k4``, ``readout_rule_long_page_end``,
       ``readout_rule_long_block_float_16_k1``
     - Long. 4,000 captures of that per-tap float shape, 1,000 of it with a 4 KB stride and
       every slot two beats before a page end, and 6,000 of block float at N = 16, K = 1, P = 2
       (case B, W ready 112 of 256 for exactly 112 beats) with no pauses, each into a ring of
       the specification's size.
   * - ``readout_pace_short``
     - Per-tap float at N = 15, K = 4, P = 8 for 300 captures into a ring of 1,024 slots of
       352 bytes.
   * - ``readout_pace_page_end``, ``readout_pace_page_end_ring_35``,
       ``readout_pace_page_end_spec_ring``
     - The same shape with a 4 KB stride and every slot two beats before a page end, for 1,500
       captures into 1,024 slots, and for 1,000 captures into 35 slots and into the ring of the
       specification's size.
   * - ``readout_pace_tap_float_15_k4``, ``readout_pace_tap_float_15_k3``,
       ``readout_pace_tap_float_25_k2``
     - Long. 4,000, 3,000 and 6,000 captures of the three per-tap float shapes of the top-level
       long runs.
   * - ``readout_pace_block_float_32_k2``, ``readout_pace_block_float_32_k2_phases``
     - Long. Block float at N = 32, K = 2, P = 4 for 4,000 captures with the W window at phase
       30, and for 600 captures at each of the phases 0 to 60 in steps of 4. A capture lasts a
       quarter of the window, so the window keeps its phase to the captures, and the phase
       decides which beats meet a refusal.

Port comparison of two RTL trees
--------------------------------

When we restructure a path that must not change the block's behaviour, the model-based tests
are not enough, because they check what lands in memory and not the cycle on which each beat,
burst or interrupt appears. ``python3 dv/compare_ports.py --old main --new BRANCH`` (or ``make
compare-ports OLD=main NEW=BRANCH``) runs the entries of ``dv/tests/port_compare.yaml`` on
``rtl/`` of both commits with the same testbench and seeds, and compares the port traces cycle
by cycle. With ``--port-trace`` the runner binds ``dv/top/tbs_port_trace.sv`` into ``tbs_top``
(on either simulator), and it writes every output of every cycle in which one changes, every
completed handshake and every change of ``rst_n`` to ``ports.trace`` in the entry's build
folder. Cycle 0 ends at the first rising edge after reset is released. Without the option the
monitor is not compiled in. An AXI payload is compared only while its valid is high (``--raw``
compares every bit). For each entry the script prints either "identical" with the cycle and
change counts, or the first cycle, port and old and new values that differ. A failed test or a
missing, empty or unfinished trace counts as a failure. The list holds 61 non-long entries of
the readout's bus rule and gap-free limit, the scrambler's holds and commits, run control, plain
captures and registers, and one comparison of them took 20 minutes at ``-j 3``. Several
``--new`` trees can be given, and the old tree's entries then run once for all of them.

The comparison of a tree with itself gave identical traces on all 61 entries. We checked that
it fails on two faults planted in a copy of the RTL, run on eight entries of the list. With
``irq`` one cycle late, the seven entries that raise an interrupt differed at their first one,
and only two of those tests failed. With every W beat one cycle late through a register slice,
the six entries that write records differed at their first beat, and every test passed.

Requirements
------------

Each requirement below names the entries, proofs, studies and make targets that cover it.
``make test`` runs the model's own tests and every entry of every suite except the long ones,
which ``make test-long`` adds. ``make formal`` runs the proofs in ``dv/formal`` and ``make study`` the
first-path, Farrow, acquisition, tracking and lock studies in ``dv/study``. A name ending in
``*`` stands for every entry with that prefix, and a test function of an entry is given in
parentheses.

.. list-table::
   :header-rows: 1
   :widths: 24 30 30 16

   * - requirement
     - unit tests, proofs and studies
     - top-level tests
     - run
   * - four 8-bit I/Q samples a cycle on a 64-bit interface, with no ready
     - ``ingress``
     - every capture test, ``top_sample_gaps``
     - make test
   * - DC-offset loop, power and clip statistics
     - ``ingress`` (``test_dc_loop_tracking``, ``test_statistics_windows``,
       ``test_statistics_long_windows``, ``test_full_scale_clip_counts``)
     - ``top_tracking_floor_dc``, the clip count of every record, at full scale in
       ``top_full_scale_65536``. The statistics registers are not checked at the top level
     - make test, make test-long
   * - two LFSRs of degree 4 to 10 for m-sequences and Gold codes, checked against
       ``scipy.signal.max_len_seq`` and the two 15-chip sequences of the reference thesis
     - ``codegen`` (``test_msequences_against_scipy``, ``test_gold_degree7``,
       ``test_reference_thesis_sequences``)
     - ``top_raw_msequences``, ``top_two_transmitters``
     - make test
   * - 1024-entry code memory in two banks, binary and ternary codes, four code slots
     - ``codegen`` (``test_memory_codes``, ``test_write_meets_stream``), ``codegen_bandwidth``,
       ``codegen_contention``
     - ``top_raw_gold_memory``, ``top_four_codes_floor``, ``top_code_1024``,
       ``top_limit_*_memory``, ``top_code_memory_*``
     - make test
   * - acquisition over 32 half-chip phases with noncoherent 31-chip segments, detect and bit
       thresholds against measured noise, lock and loss counts
     - ``acquisition_*``, the acquisition and lock studies
     - ``top_acquisition_cold``, ``top_acquisition_sequencer``, ``top_lock_lost``
     - make test, make study
   * - carrier NCO with a 32-bit phase, and derotator
     - ``derotator``
     - ``top_drift_plus``, ``top_drift_minus``, ``top_derotator_scaling``
     - make test
   * - Farrow cubic resampler, timing NCO, elastic buffer that records every slip
     - ``resampler_*``, ``resampler_elastic`` (``test_elastic_slip_rule``),
       ``resampler_elastic.sby``, the Farrow error study
     - ``top_drift_plus``, ``top_drift_minus``, ``top_tracking_slips``
     - make test, make test-long, make formal, make study
   * - early, prompt and late fingers, second-order DLL and PLL, lock monitor
     - ``tracking_*``, the tracking study
     - ``top_drift_plus``, ``top_drift_minus``, ``top_pull_in_1023``, ``top_lock_lost``
     - make test, make study
   * - tracking of 40 ppm clock and carrier offset
     - ``resampler_arithmetic``, ``resampler_slips``, ``derotator``, ``tracking_*``
     - ``top_drift_plus``, ``top_drift_minus``, ``top_pull_in_1023``
     - make test
   * - two accumulator buffers of 1024 complex 26-bit bins in even and odd banks on macros,
       with read-modify-write forwarding
     - ``accumulator_*`` (``accumulator_forwarding``), ``ram_macro_bank``, ``ram_macro_tiles``
     - ``top_code_1024``, ``top_full_scale_65536``
     - make test, make test-long
   * - average over 1 to 65,536 periods
     - ``accumulator_*``
     - ``top_raw_msequences`` (P = 1 to 256), ``top_full_scale_65536``
     - make test, make test-long
   * - 128 correlator lanes of 36-bit sums, one pass per code, up to four codes, CIR at one
       tap a chip
     - ``postcorr_*``
     - every capture test, ``top_four_codes_floor``, ``top_two_transmitters``
     - make test
   * - exact m-sequence floor removal
     - ``postcorr_floor``
     - ``top_single_path_floor``, ``top_four_codes_floor``
     - make test
   * - raw, per-tap float and block float, rounded to nearest even
     - ``compressor`` (``raw_packing``, ``directed_carry_boundaries``,
       ``random_floats_bit_exact``, ``mixed_formats_back_to_back``)
     - ``top_float_formats``, ``top_float_sweep``, ``top_code_1024``
     - make test
   * - noise-floor statistics of the compressor
     - ``compressor`` (``statistics_windows``)
     - the noise mean and peak in every record header, byte for byte
     - make test
   * - first-path time of arrival: threshold, search-back window, interpolation to 1/64 chip,
       64-bit timestamp
     - ``firstpath``, ``firstpath_array``, ``firstpath_limit``, ``firstpath_limit_short``,
       ``firstpath_latency``, ``firstpath_backlog``, ``firstpath_lone_captures``,
       ``firstpath_limit_every_code`` (fails as a known issue), ``firstpath``
       (``test_lobe_climb_three``), the first-path study
     - every capture test, TOA against the model's estimator (see Time of arrival),
       ``top_firstpath_spaced``, ``top_firstpath_spaced_four_codes``, the answer shares of
       ``top_limit_*``
     - make test, make study
   * - integer path never rounds before compression
     - ``postcorr_*``, ``accumulator_*``
     - raw records bit for bit in every capture test
     - make test
   * - gap-free capture at P >= 2 K ceil(N/128) under AXI backpressure
     - ``postcorr_throughput``, ``postcorr_throughput_1023``, ``postcorr_joint_*``,
       ``readout_rule_*`` and ``readout_pace_*`` (the readout at the rule's exact share, up to
       6,000 captures a run)
     - ``top_limit_*``, ``top_tracking_limit_memory*`` (tracking mode, K = 4 memory codes),
       ``top_bus_rule_*`` (the bus rule at its edge), ``top_gap_free_long_*`` (up to 10,000
       captures at the rule's exact share)
     - make test, make test-long
   * - codes of 15 to 255 chips and 8 to 256 periods, and one 1023-chip case
     - ``postcorr_joint_1023``, ``accumulator_long_codes``
     - ``top_code_1023``, ``top_limit_1023``, the other capture tests
     - make test
   * - 128-bit AXI4 master, headed records in a descriptor ring, in-order publication,
       overrun flagged, no torn record
     - ``readout``, ``readout_publication.sby`` (slot rules proven without a bound)
     - ``top_ring_full``, ``top_payload_bus_errors``, ``top_header_*``,
       ``top_readout_stall_drops``
     - make test, make formal
   * - AXI4-Lite registers with shadow copies taking effect at capture boundaries, commit
       checks (tracking mode included)
     - ``control_registers``
     - ``top_back_end_change``, ``top_run_level_change``, ``top_commit_checks``,
       ``top_tracking_commit_checks``, ``top_ctrl_bit_priorities``
     - make test
   * - capture sequencer: single, counted and continuous runs, stop and abort
     - ``control_sequencer``, ``control_runs``, ``resampler_run_arming``
     - ``top_counted_and_stop``, ``top_abort_*``, ``top_run_arming_*``, ``top_run_control_*``
     - make test
   * - trigger input
     - ``control_sequencer`` (``trigger``)
     - ``top_trigger``
     - make test
   * - control counters exact and untorn through every carry and wrap
     - ``control_counter_*``, ``control_sequencer`` (``counters_across_carries``),
       ``control_registers`` (``time_counter_wrap``, ``read_pairs_across_update``)
     - none
     - make test
   * - register reset values and access rules
     - ``control_registers``
     - ``top_register_*``, ``top_interrupt_w1c``
     - make test
   * - the reset alone in mid-traffic, and an access in the first cycle after it ends
     - the units' reset tests (such as ``accumulator_reset_in_traffic``, ``readout``
       (``reset_mid_burst``), ``compressor`` (``reset_in_mid_traffic``))
     - ``top_reset_accumulation``, ``top_reset_correlation``, ``top_reset_bursts``
     - make test
   * - half-chip tap spacing (later work): ``TAP_SPACING`` taking effect at the next capture
       start, 2N taps a code in every format, and the statistics and TOA of chip spacing
     - ``compressor`` (``half_chip_partial_blocks``, ``spacing_changes_between_captures``,
       ``half_chip_backpressure``, ``statistics_same_in_both_spacings``, ``throughput``),
       ``readout`` (``half_chip_records_all_formats``, ``largest_records``,
       ``mixed_spacings_in_flight``, ``half_chip_bus_errors``, ``one_beat_a_cycle``),
       ``control_registers`` (``commit_checks``, ``commit_meets_capture_start``,
       ``register_header``), the model's ``test_spacing.py``
     - ``top_spacing_raw``, ``top_spacing_tap_float``, ``top_spacing_block_float``,
       ``top_spacing_partial_blocks``, ``top_spacing_agree``, ``top_spacing_change``,
       ``top_spacing_drift_plus``, ``top_spacing_drift_minus``, ``top_spacing_1023``
     - make test, make test-long
   * - gap-free capture in half-chip spacing at the specification's P_min, and spacing
       changes in a run at the limit
     - ``readout`` (``half_chip_float_at_limit``, ``half_chip_raw_at_limit``),
       ``postcorr_half_chip_ready``, the model's ``test_gap_free_table`` and
       ``test_gap_free_bus_bound_only_in_half_chip_spacing``
     - ``top_spacing_limit_*``, ``top_spacing_change_*``, ``top_spacing_commit_refused``, and
       ``top_limit_21`` and ``top_limit_33`` for chip spacing's own condition
     - make test, make test-long
   * - ring stride: COMMIT and ``RING_INIT`` check the largest record of the committed set and
       of every live capture context, and a record larger than the stride in force is discarded
       whole
     - ``control_registers`` (``ring_stride_checks``, ``ring_init_against_live_contexts``,
       ``ring_init_meets_capture_start``, ``trigger_start_meets_combined_write``), ``readout``
       (``oversize_records_discarded``, ``oversize_records_ring_full``,
       ``oversize_after_ring_init``), the model's ``test_stride_checks``, and the checker
       assertions ``ring_init_live_fit_a``, ``load_fits_stride_a``, ``record_within_stride_a``
       and ``oversize_discard_a``
     - ``top_ring_stride_guard_bands``, ``top_ring_init_accumulating_chip``,
       ``top_ring_init_accumulating_half``, ``top_ring_init_correlating_half``,
       ``top_reset_set_over_stride``, ``top_commit_checks``, ``top_spacing_commit_refused``
     - make test
   * - a per-period scrambled code from an AES counter-mode generator for secure ranging (later
       work): the keystream, the pattern and anchor, the live correlation and the scrambled record
     - ``keystream``, ``keystream_late``, ``keystream_commits``, ``livecorr_*``,
       ``resampler_pattern``,
       ``resampler_pattern_timing``, ``resampler_slots``, ``control_scramble``,
       ``postcorr_scrambled``, ``compressor`` (``scrambled_formats``,
       ``scrambled_match_threshold``, ``scrambled_windows``), ``firstpath_scrambled``,
       ``readout`` (``scrambled_records_all_formats``, ``scrambled_stubs_and_discards``),
       ``tracking_pattern``, ``acquisition_pattern``, the model's ``test_scrambled.py``
     - ``top_scrambled_*``, ``top_scrambler_commits_*``
     - make test, make test-long
   * - tests from a random initial state, with assertions on
     - every entry of ``make test`` under Verilator
     - every entry of ``make test`` under Verilator
     - ``python3 dv/run_tests.py --sim verilator --seed S``, make coverage
   * - lint with Verilator -Wall and slang on each shipped build, every waiver with a reason
     - ``rtl/lint/rtl.vlt``, ``rtl/lint/sim.vlt``
     -
     - make lint
   * - whole design read by synthesis with no latch, loop, undriven or multiply driven net
     -
     -
     - make elab
   * - 90% of lines and branches, and the cover points
     - every entry of ``make test`` under Verilator (see Line and branch coverage)
     - the cover points of ``dv/top/top_coverage.py``
     - make coverage
   * - proofs of ownership, of the elastic buffer and of publication order
     - ``accumulator_ownership.sby``, ``resampler_elastic.sby``, ``readout_publication.sby``,
       ``tbs_fifo.sby`` (see Formal proofs)
     -
     - make formal
   * - one-line RTL faults caught by a named test
     - ``dv/mutants/mutants.tsv`` (see Mutation testing)
     -
     - make mutants
   * - full-size synthesis and timing at 360 MHz
     -
     -
     - make synth. The clock is missed before placement (README, Known issues)
   * - layout with every net routed, no DRC violation and no negative slack at both corners
     -
     -
     - make pnr, unit by unit. The whole block has not been laid out (README, Known issues)
   * - routed netlists equal to the RTL
     -
     -
     - make pnr (equivalence of each unit). Not proven for the first-path estimator's
       multiplier array (README, Known issues)
   * - netlist passes one top-level test and leaves reset from X with every control output
       known
     -
     - ``gate_bring_up``, ``gate_reset_from_unknown`` (``dv/tests/gate``)
     - make gate. ``gate_bring_up`` last passed on an earlier netlist (README, Known issues)

Use cases
---------

.. list-table::
   :header-rows: 1
   :widths: 24 30 30 16

   * - use case
     - unit tests and studies
     - top-level tests
     - run
   * - 1, long coherent average under drift (error energy, peak loss, processing gain)
     - the Farrow error study, the tracking study, ``tracking_*``
     - ``top_drift_plus``, ``top_drift_minus``, ``top_processing_gain``,
       ``top_processing_gain_minus``, ``top_tracking_limit_memory`` (at the gap-free limit,
       K = 4 memory codes), ``top_tracking_limit_memory_1023``, ``top_spacing_drift_plus`` and
       ``top_spacing_drift_minus`` (half-chip spacing)
     - make study, make test, make test-long
   * - 2, exact capture with a shared reference (raw bit-exact, floats bit for bit, single
       path with every other tap zero, full scale for 65,536 periods)
     - ``compressor``, ``postcorr_floor``
     - ``top_raw_*``, ``top_bring_up``, ``top_float_formats``, ``top_float_sweep``,
       ``top_single_path_floor``, ``top_full_scale_65536``, and ``top_spacing_raw``,
       ``top_spacing_tap_float`` and ``top_spacing_block_float`` in half-chip spacing
     - make test, make test-long
   * - 3, ranging over 200 two-path channels, with misses printed
     - the first-path study, ``firstpath`` (``test_ranging``, the 200 channels)
     - ``top_ranging_two_paths`` (20 channels, TOA bit-exact against the model)
     - make study, make test
   * - 4, two degree-7 Gold codes from separate transmitters
     - ``codegen`` (``test_gold_degree7``)
     - ``top_two_transmitters``
     - make test
   * - 5, cold acquisition (no false lock in 200 noise-only trials, 98% lock at -5 dB)
     - the acquisition and lock studies, ``acquisition_*``
     - ``top_acquisition_cold`` (20 trials), ``top_acquisition_full`` (400 trials),
       ``top_acquisition_sequencer``, ``top_lock_short_code`` (N = 15 at -5 dB, the lock study's
       settings)
     - make study, make test, make test-long

Corner cases and invariants
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 24 30 30 16

   * - case
     - unit tests and proofs
     - top-level tests
     - run
   * - slip exactly at a period boundary
     - ``resampler_slips`` (``test_slips_every_bin``), ``resampler_elastic.sby``
     - ``top_tracking_slips`` (slips in a long capture at -40 ppm)
     - make test, make formal, make test-long
   * - carrier offset near 1/(2T) for the longest code
     - ``tracking_widths`` (N = 1023)
     - ``top_pull_in_1023`` (0.95/(2T))
     - make test
   * - lock lost halfway through an average
     - ``control_sequencer`` (``lock_lost_in_run``, ``lock_lost_meets_boundary``),
       ``control_runs`` (``run_commit_keeps_lock_lost_clear``),
       ``acquisition_phases`` (``test_loss_count``, ``test_period_decisions``),
       ``control_missed_periods``
     - ``top_lock_lost``, ``top_missed_periods``
     - make test
   * - mode written during a capture
     - ``control_sequencer`` (``restart_on_commit``)
     - ``top_back_end_change``, ``top_run_level_change``, ``top_tracking_mode_change``,
       ``top_period_change_31``, ``top_period_change_15``, ``top_spacing_change``,
       ``top_spacing_change_raw_31``
     - make test
   * - readout stalled while the next buffer completes
     - ``accumulator_drop_when_busy``
     - ``top_readout_stall_drops``, ``top_ring_init_refused``, ``top_tracking_readout_stall``
     - make test
   * - integer path exact up to compression
     - ``postcorr_*``, ``accumulator_*``
     - every raw record
     - make test
   * - each buffer owned by exactly one of accumulation, correlation or readout
     - ``accumulator_ownership.sby``, the accumulator checker, ``accumulator_handover_race``
     - the limit tests, with the checker bound
     - make formal, make test
   * - every resampled chip accumulated exactly once, except recorded slips
     - ``resampler_elastic.sby``, ``resampler_elastic``, ``resampler_slips``,
       ``accumulator_gaps_and_slips``
     - every bit-exact shared-reference record, ``top_tracking_slips`` (every slip in its
       record)
     - make formal, make test, make test-long

Design-review findings
----------------------

The design review (``doc/design_review.rst``) gives every finding with the entries, proofs and
studies that cover it, in the same terms as the tables above. Findings 51 to 58 come from the
review of half-chip spacing and the ring stride. Findings 24 and 47 are rules for software's
settings and have no test.

Formal proofs
-------------

SymbiYosys proves the properties that simulation misses most easily, at the smallest sizes
where requests collide. Each proof drives the unit from a harness in ``dv/formal`` whose free
inputs make every legal input sequence, and every property it proves is also written as a
concurrent assertion in the unit's bound checker, so that it runs in every simulation as well.
``make formal`` runs every task of the proofs as its own job, three at a time, each with a time
limit (900 s for the elastic-buffer tasks, several times their time beside the CI targets,
1,800 s for the readout's, and an hour for the others), and a task that fails, errs, times out
or is left undecided fails the target. Its summary line counts passing
tasks by mode (proved, bounded with the depth, covered), so a bounded task is never counted as a
proof. The harnesses, engines and the reasoning behind each depth are described in
``dv/formal/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 18 38 20 24

   * - proof
     - property
     - depth
     - checker assertions
   * - ``tbs_fifo``
     - count, bound and order of a four-word FIFO, with its output stage whole and in two
       slices
     - unbounded (PDR)
     - ``count_follows_handshakes_a``, ``count_bounded_a``, ``empty_not_valid_a``
   * - ``accumulator_ownership``
     - one owner per buffer, and both per-bin orders between the accumulator's writes and
       the correlator's reads and clears, at four pairs a bank
     - unbounded (k-induction at 12)
     - ``one_owner_a``, ``read_after_last_write_a``, ``first_write_after_clear_a`` and the
       ownership group of the accumulator checker
   * - ``resampler_elastic``
     - at four chips and N = 4 (``prove``): no two chips of one bank in a cycle, no chip
       duplicated, reordered or invented, spare end entries empty, every capture end delivered
       once within eleven cycles of its offer, and the buffer's count, pointers, stage, judged
       units and held entries consistent
     - unbounded (k-induction at 4)
     - ``pair_banks_differ_a``, ``second_needs_first_a``, ``first_chip_expected_a``,
       ``second_chip_expected_a``, ``mark_entry_a``, ``ends_not_invented_a``,
       ``ends_delivered_a``, ``count_bounded_a``, ``youngest_stays_a``,
       ``judged_units_fit_a``, ``unit_start_agrees_a``, ``admit_on_unit_a``,
       ``ring_pointers_a``, ``stage_landed_a``, ``stage_pointer_a``, ``partner_state_a``,
       ``slip_log_count_a``, ``held_entries_a``, ``partner_follows_first_a``
   * -
     - every kept chip outside a logged slip unit leaves within eleven cycles of its offer,
       and the slip log never overflows and stays within its bounds against the occupancy,
       with every property of ``prove`` (``ages``)
     - unbounded (k-induction at 8)
     - ``expected_chips_leave_a``, ``slip_log_no_overflow_a``, ``slip_log_ahead_a``,
       ``slip_log_occupancy_a``
   * - ``readout_publication``
     - the producer index moves one slot per publication, in ring order
     - unbounded (k-induction at 4)
     - ``producer_steps_a``
   * -
     - the producer index passes a record only after every B response of it and of all
       earlier records, headers only after their payload responses, no write into a slot
       that software owns, with up to three records in flight and B responses from the cycle
       after a burst completes
     - unbounded (k-induction at 2)
     - ``publish_after_responses_a``, ``header_after_payload_a``,
       ``no_write_to_owned_slot_a``, ``w_side_held_a``, ``aw_side_held_a``,
       ``w_aw_balance_a``, ``w_queue_count_a``

The elastic-buffer proof follows the registered admission. The buffer judges a unit in the
cycle after its offer and admits it in the next, so the harness watches the stream two cycles
late and counts every age from the offer. The proof is fast because its harness states how the
buffer's state relates to the chips it follows, so k-induction closes at depth four (eight for
``ages``) instead of PDR searching for its own lemmas, which took 16 to 29 minutes in earlier
runs and past an hour on the CI machine. For ``ages`` the harness also bounds the slip log
against the buffer's occupancy, which counts the held entries, the reserved partner and a pair
of neighbours on one bank. The checker states these bounds at even N for any depth
(``slip_log_ahead_a``, ``slip_log_occupancy_a``), but they are proven only at four entries and
N = 4, and at depth 32 the resampler's tests are the only evidence for them. The harness
invariants about the followed chips, the followed end and the stream have no checker copy,
because they concern the harness's own state, and neither do those on each held entry's bin
range and bank or on the last-written bank. Timed alone on a machine with a load average of 7
to 11 on 8 cores, its three tasks took 83 to 155 s (``prove``), 130 to 150 s (``ages``) and 70
to 90 s (``cover``).

The readout's slot rules close by k-induction at depth two with the harness's invariants, which
place every record in flight in its ring slot, in order from the oldest, and tie every burst to
its record, its place in the AW queue or the writer, its ID and the harness's view of the bus,
and the W side of every burst to the bursts that still wait for their data. Without them, PDR
gave no answer in 45 minutes, interpolation none in ten, and k-induction failed its step, so
the rules had been checked for 36 cycles from reset only. The harness answers a burst from the
cycle after its AW and last W beat, the earliest that AXI allows, and responses may come back
to back and in any order. The producer's own rules need only the ring size as an extra
invariant. The cover task reaches a second publication, a bus-error stub published after a good
record and a ring halt. The W-side invariants, which relate the writer's held bursts to the bus,
are also in the readout checker for any size (``w_side_held_a``, ``aw_side_held_a``,
``w_aw_balance_a``, ``w_queue_count_a``). The other invariants are tied to the proof's sizes
and read the readout's internals, so they have no checker copy. On a loaded machine (load
average 8 to 14 on 8 cores), two tasks at a time and ``slots`` once more alone, the tasks took
22 to 44 s (``producer``), 400 to 517 s (``slots``) and 212 s (``cover``). The whole of
``make formal`` has not been timed with these proofs.

Two timing arguments are asserted in simulation only. The readout takes the next 4 KB page
from a register formed a cycle earlier, which is safe because a payload's page crossings are
at least 16 bursts apart and a header crosses at most once
(``tbs_readout_page_checker``). The acquisition keeps 14 bits of each segment sum's
magnitude, because the ingress clamp holds a 31-chip sum within 31 x 511
(``tbs_acquisition_energy_checker``).

Every checker holds its assertions until it has seen a reset, because a simulation may start
with a clock edge before the testbench drives reset. The RAM wrapper has no reset, so its
checker waits instead for an edge with both enables low. Checkers join terms with boolean operators
rather than a property-level ``and``, which Verilator checks without the ``disable iff``.

The synchronizer wrapper's checker (``tbs_sync_checker``) is bound to every ``tbs_sync``, so it
runs in the ``sync`` wrapper entry, in the control suite and in every top-level entry, where
control passes ``trigger_in`` through it. It asserts the reset value during reset, that the
output keeps that value for two edges after release, that an output bit only changes to a
value its input held two or three edges earlier, and the fixed latency of two edges that
control subtracts from the trigger's edge time. The first three hold for any synchronizer of
two or more flops, and the last one pins ours. Its own flops count the edges since release and
keep the input's history, so nothing rests on what ``$past`` holds from before the first
reset. We put three wrong synchronizers in place of the wrapper, each in a copy of the RTL
(one flop, three flops, and a reset value of zero), and the checker fired in the ``sync``
entry for every one.

Mutation testing
----------------

A mutant is a deliberate one-line bug in a copy of the RTL, and a test must notice it. The
lines were drawn with ``shuf`` across the units, half from control logic and half from the
datapath, and each got one fault from a fixed list of operators. The table
(``dv/mutants/mutants.tsv``) keeps the old line, the new line and the test that must catch it,
and it was committed before any run. ``make mutants`` runs every row of the units in CI, each
on its own copy, after checking that each named test passes on the unchanged RTL. A mutant is
killed only by a testbench assertion, a checker or the cycle watchdog, never by a build error or
a wall-clock time-out.

The table has 114 rows. Eighty were drawn by the script, M061 was written for the scan's
candidate distance, which it moves by one tap for a climb of three taps, so that
``test_lobe_climb_three`` has a fault to catch, and the 33 rows from M082 on were picked by hand
on the lines of the repairs after release 1.2. Ten rows left the table, nine because their line
is gone and one because its mutant does not build. Of the 104 that remain, 99 are killed by their
named test, M008 and M032 are waived with the reasons in the table, and M077, M078 and M079
survive and are listed as known issues. Rows M049 to M060 were drawn after half-chip spacing
and the registered admission, ten from the compressor, readout, control and post-correlator and
two from the resampler. M046's line went with the compressor's half-chip rework, and M049 now
stands on the raw pad line that replaced it. M018's and M026's lines went with the estimator's
reference fixes. M026's text is left only on the context's reset line, a different fault, so it
was dropped rather than followed there.

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 56

   * - unit
     - rows
     - killed
     - not killed
   * - ingress
     - 2
     - 2
     -
   * - derotator
     - 2
     - 2
     -
   * - resampler
     - 9
     - 9
     -
   * - code generator
     - 1
     - 1
     -
   * - accumulator
     - 2
     - 2
     -
   * - post-correlator
     - 8
     - 8
     -
   * - compressor
     - 7
     - 7
     -
   * - readout
     - 19
     - 19
     -
   * - control
     - 16
     - 16
     -
   * - first-path estimator
     - 10
     - 8
     - M008 waived, M077 survives
   * - acquisition
     - 8
     - 7
     - M032 waived
   * - tracking
     - 6
     - 4
     - M078 and M079 survive
   * - keystream
     - 10
     - 10
     -
   * - live correlator
     - 4
     - 4
     -

M016 lowered the code memory's urgent read priority, and no specified bound told it apart
from the design. When the code memory was split into two banks, the urgent class was left out
of the new arbitration, so the line is gone and the row was dropped. ``codegen_bandwidth`` and
``codegen_contention`` hold the restart-latency and starvation bounds without it. The priority
that remains, for an engine holding less than a word, does carry a bound. With it tied off on a
copy of the RTL, both entries fail on a lone restart that shows no chips after 4 cycles.

M032 changes only the reset value of a load strobe in the acquisition, and every
run start reloads the strobe's targets before a dwell reads them. eqy proves each partition
from any matched state, so it never sees the reset that makes the mutant harmless, and mcy is
not available here. M008 and M032 are waived with the reasons in the table.

The two control rows of the new draw, M055 and M056, sit in the register port, and they run
against the functions of ``control_registers`` that exercise their paths
(``control_registers::register_access`` and ``control_registers::code_memory$``) rather than
the whole entry. A fault in the register port can leave a handshake without an answer, so the
control bench gives every register access a cycle watchdog of 20,000 cycles. A hung access then
fails the test in simulated time instead of running into the wall-clock limit, which would not
count as a kill.

After the timing rework of several units, the derotator's two rows (M048 replacing M045, whose
line is gone) and the resampler's seven were run again on the new RTL, and all nine were killed.
After the resampler's Horner and numberer rework, M019's line is gone, and the resampler's
six remaining rows were run again and all six were killed.
Before the rework, the mutants ran in two parts on a shared machine with about 35 processes
competing for 8 cores, two runs at a time: every unit but the first-path estimator in 13.1
minutes, and the first-path estimator's baseline and seven mutants in 9.1 minutes. The runs
added up to about 41 minutes and none took longer than 2.8 minutes, so ``make mutants``, which
runs one per core, should take about six minutes on 8 free cores. That figure is an estimate and
was not measured.

Release 1.2 drew rows M062 to M081 with seed 1221 on its own RTL: four each in the keystream
and the live correlator and two in each of the post-correlator, compressor, readout, first-path
estimator, tracking and acquisition. Seventeen were killed. M068 first ended its test with an
error, because the fault left an unknown value on the live correlator's status port and the
testbench stopped reading it. The testbench now asserts that the status is known, and the rerun
killed M068 by that assertion. M077 survives ``firstpath``, whose channels never need the scan to
wrap a window lane past the end of the CIR. M078 and M079 first ran against ``tracking_loops``,
which never commits a pattern, and survived. Their rows were moved to ``tracking_pattern``, and
they survive there too, because no test sees a verdict forced valid or a flush that needs both a
run start and a falling enable. All three are listed in the README's known issues.

The repairs after release 1.2 got rows M082 to M093 on their new lines: the numberer's run
arming and the open run and run-start report in the sequencer, the drop hands in the contexts,
the lock loss after a restart and the loops through RESTART, the scrambler hold's last cycle and
its settling, and the acquisition status. Their lines were picked by hand where a slip would
matter. M082 carries M029's fault, an arming that the run-start beat never sets, to the line
that replaced M029's, and runs against M029's test. Each of the others got the fault that the
drawing script gives its line and names the repair's own test, except M084 on the open run's
close, which runs against the sequencer's entry with its commits and lock losses. M089 takes a drop that reaches
control in the cycle of the next start as one without a follower. It first survived
``control_drop_order``, whose accumulator latencies stepped by three cycles and never put the
drop in that cycle, and the entry's third test, which sweeps the drop across the start, now
kills it. All twelve are killed. The rows of the control unit, resampler, acquisition and
compressor were then run again on this RTL, two at a time, and every row that runs was killed
(14, 9, 7 and 7 rows, in 1.6, 1.2, 0.4 and 1.0 minutes). M032 stays waived.

The readout's W scheduling and the keystream's third buffer got rows M094 to M105, six each, on
lines that those repairs added. In the readout they take the idle start's pointer compare (M094)
and header size (M095), the page carry of the first burst formed ahead for the next slot (M096),
the header patience (M097), the W lead limit (M098) and the payload size of a three-code record
(M099). In the keystream they take the epoch compares of the superseded, retired and kept streams
(M100, M101 and M104), the load that keeps the outgoing set's stream (M102), the claim timer (M103)
and the in-force match of the prepared target (M105). Seven rows carry the fault that the script
gives their line. On M100, M103 and M104 the script would have made an ``||`` of a whole continued
condition, so they take the line's comparison instead. M098 takes the lead limit's ``<`` to ``<=``
rather than the script's ``+`` to ``-``, because the repair set that limit to exactly six bursts,
and M096 moves the carry's ``>=`` to ``>``, which no operator gives. All twelve are killed. M096 is
caught in ``ring_wraps_address_space``, where slot 3 starts 64 bytes below the top of the address
space and a record of two codes ends its header exactly there, both by the testbench (a burst
outside every slot) and by the checker. M098 lets W lead AW by seven bursts, which
``w_ahead_of_aw`` and the checker both see. M097 makes every header urgent a cycle after it is
sized, so headers go ahead of payload again. It survived ``readout_rule_raw_15_k4``, where that
order never left W idle with a beat waiting. Its row now names ``readout_rule_block_float_16_k1``,
whose case with B responses 64 cycles after the last beat sees W idle in four ready cycles with a
payload beat waiting, and the rerun there killed it. The twelve ran two at a time, the keystream's
six in 4.2 minutes and the readout's six in 5.9, and M097 again in 0.5 minutes.
``run_mutants.py --follow`` on this RTL finds the line of every row, and it moved M006, M054 and
M074 by ten lines to where the W scheduling repair left them.

The header rule that keeps a backlog of late headers behind payload while W is the bottleneck
got M106 and M107. M106 drops the rule's lull term, so crowded headers go first again, and
``top_bus_rule_late_answers`` sees a capture dropped. M107 never lets crowded headers go first,
and ``w_ahead_of_aw`` publishes 33 of its 60 records. Both are killed. The top-level testbench
fails a check by raising its own subclass of ``AssertionError``, which the runner counts as an
assertion.

The readout's header room flag, which the tracker registers a cycle ahead of the intake's
header pop, has M108 and M109. M108 steps the look-ahead pointer backwards, so the flag reads the
wrong header buffer after each finished header. M109 lets any retire, or a pointer match alone,
free the next buffer. The checker's ``header_room_ahead_a``, which holds the flag to the header
buffer it stands for, kills both in the ``readout`` entry.

The header pop reads two more registered flags and the writer's capture registers load on every
idle cycle, which got M112 to M114. M112 keeps the writer's idle flag high while a header is
being built, and M113 sets the answered flag while no record is answered. The checker's
``header_writer_idle_ahead_a`` and ``head_answered_ahead_a``, which hold each flag to the
registers it stands for, kill both in the ``readout`` entry. M114 lets the capture registers
load the next head while a header is being built, and ``random_backpressure`` finds a wrong
header beat in the second record. The readout's 19 rows ran two at a time in 4.6 minutes, and
all were killed.

The control unit's guard division and its pick of the drop counts that come back have M110 and
M111. M110 turns the guard step's subtract into an add, and ``control_scramble`` sees the wrong
guard periods in ``scramble_next``. M111 inverts the pick of the summed counts, and
``control_drop_order`` sees a wrong drop count in a context. Both are killed.

The readout's burst plan by beats that are in replaced the line of M106 and M107, so both are
dropped. M115 and M116 put their faults on the rule that replaced it, and M120 took a header turn
after every payload burst. The turn was then limited to payload bursts under eight beats, which
rewrote those lines, so the three rows are dropped as well and M124 to M127 carry their faults on
the final lines. M124 lets full payload bursts go only at the lull and never while headers take
turns, the script's ``||`` to ``&&`` on the full-burst pick, and keeps M115's
``top_bus_rule_late_answers``, which sees captures dropped. M125 never takes a header turn, and
``w_ahead_of_aw`` publishes 35 of its 60 records. M126 takes a turn whenever headers crowd or the
last burst was payload, and the block-float rule case with B at 64 cycles sees a ready W cycle
left idle with a payload beat waiting. M127 lets
turns happen behind long payload bursts too, and ``top_bus_rule_late_answers`` drops a capture.
All four are killed.

The new plan got M117 to M123. M117 marks a burst complete after every full burst that is not a
record's last, and the page checker's ``payload_last_ends_a`` sees a payload burst planned right
after a record's last one. M118 drops the flight limit of the short bursts, and M119 moves it from
16 to 17 bursts. M118 leaves W idle with a payload beat waiting in the case with B at 64 cycles of
``readout_rule_block_float_16_k1``, and the plan checker's ``short_room_ahead_a`` kills M119 in
``random_backpressure``. M122 adds the writer's tail count to its burst count in the
lull flag, and the checker's ``writer_lull_ahead_a`` kills it in ``page_boundaries``. M123 makes
the tail count grow on every pop. The lull assertion reads that same count, so the ``readout``
entry does not see it, and the row moved to ``readout_rule_sweep_chip``, where the lull never comes
back and the watchdog fires.

One row survives. M121 never sets the header continuation flag, and ``readout_rule_long_page_end``
loses no W cycle and shows the same delays without it, so no test yet checks that the rest of a cut
header goes right behind its first part. An assertion on the order of the planned bursts would.
M096 survived ``ring_wraps_address_space`` on the RTL one commit before the final one, but in the
CI run on the final RTL the checker caught its wrong burst attributes in
``half_chip_float_at_limit``, so it is killed, by a different test than before.

Cover points
------------

Every top-level test writes its cover points to ``top_coverage.xml`` in its build folder.
``make coverage`` merges them and checks every bin, and
``python3 dv/top/top_coverage.py build/tests`` merges and prints them after a ``make test``.
Records are sampled as software reads them, by the shared-reference scoreboard and by the
tracking tests' record collector. The memory counts the backpressure it applied and samples
it once at the end of each test.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - cover point
     - bins
   * - ``top.mode``
     - shared reference, acquisition (a tracking-mode run reached ACQUIRE), tracking (a
       tracking-mode record)
   * - ``top.record.mode``
     - shared reference, tracking
   * - ``top.record.format``, ``top.record.codes``
     - raw, tap float, block float, and K from 1 to 4
   * - ``top.record.format_by_codes``
     - every format with every K
   * - ``top.record.length``
     - N of 15, 16..127 even, 17..127 odd, 128..255, 256..1022, 1023, 1024
   * - ``top.record.format_by_length``
     - every format with every band of N
   * - ``top.record.periods``
     - P of 1, 2..15, 16..255, 256..65535, 65536
   * - ``top.record.load``
     - P under, at and over the gap-free limit of the record's format and spacing (2 K
       ceil(N/128) in chip spacing)
   * - ``top.record.code_source``
     - m-sequence, Gold, binary memory code, ternary memory code (a memory code is ternary
       when any of its N chips is 0)
   * - ``top.record.spacing``, ``top.record.spacing_format``, ``top.record.spacing_floor``
     - chip and half chip, the three formats, and floor removal off or on for any code of the
       record, sampled by the scoreboard on every record with a payload and by the half-chip
       drift tests
   * - ``top.record.spacing_by_format_by_floor``
     - every spacing with every format and with floor removal off and on
   * - ``top.record.lock_lost``, ``sample_gap``, ``slips``, ``captures_dropped``,
       ``records_discarded``, ``bus_error``, ``floor_not_applied``
     - flag set, flag clear
   * - ``top.event.run``
     - single, counted, continuous, STOP, restart after a run-level commit, started by the
       trigger pin
   * - ``top.event.config_change``
     - FORMAT, PERIODS, CODE_COUNT, FLOOR_REMOVAL, CODE_LENGTH, MODE and TAP_SPACING committed
       during a capture
   * - ``top.event.abort``
     - during accumulation, during correlation
   * - ``top.event.reset``
     - during accumulation, during correlation, with bursts in flight
   * - ``top.event.bus_error``
     - SLVERR and DECERR, each on a payload and on a header burst
   * - ``top.event.ring``
     - full, wrap, halt, RING_INIT refused
   * - ``top.event.drop``
     - 1, 2, 3 or more captures dropped before a record
   * - ``top.event.code_memory_write``
     - refused, accepted
   * - ``top.event.backpressure``
     - AW stalled, W stalled, B answered 16 or more cycles after WLAST, B out of issue order
   * - ``top.event.slip``
     - slips with chips arriving faster than the converter, and slower
   * - ``top.event.slip_position``
     - a slip unit inside a period, and the unit that holds bin 0 or bin N-1 (a period
       boundary), taken from the resampler's slip report to control
   * - ``top.acquisition.search``
     - a cold-acquisition trial that locks, and one that does not
   * - ``top.acquisition.end``
     - STOP and ABORT in ACQUIRE, a run-level commit in ACQUIRE, ABORT in PULL_IN
   * - ``top.tracking.drift``
     - a use-case-1 capture passed at +40 ppm and +250 kHz, and at -40 ppm and -250 kHz

Bins that no test can reach, or that only a long entry reaches, are listed with their reason
in ``dv/sim/coverage_exclusions.txt`` (see Line and branch coverage).

Line and branch coverage
------------------------

``make coverage`` runs every entry of ``make test`` under Verilator with line and branch
coverage on, and then checks the figures and the cover points. Long entries are left out as
they are in ``make test``. The testbenches, the file lists and the bound
checkers are those of ``make test``, so every assertion fires under Verilator as it does on
the simulator (none of the checkers uses ``or`` between sequences, ``within`` or ``[->N]``,
which Verilator does not check). Verilator starts every register from a random value drawn
from the entry's seed. Entries that share a toplevel, sources and parameters share one model,
which is built once in ``build/verilator/builds``. Its run-once code is compiled without
optimization, because one such file of ``tbs_top`` took gcc over nine minutes at ``-O1``
and under half a minute at ``-O0``.

The report (``dv/sim/coverage_report.py``) merges the coverage of every entry by source
position, over tests and over instances, for every file under ``rtl/`` except the checkers and
the macro's simulation model. A line counts as covered when a statement block or branch that
holds it was executed, and a branch when its arm was taken. The target is 90% of lines and
90% of branches, for the block and for every unit (the files of its list in
``rtl/units/``). It fails when any of these is missed, when a test fails under Verilator,
when an entry wrote no coverage file or no cover-point file, or when a cover bin is unhit,
unless the shortfall is listed in ``dv/sim/coverage_exclusions.txt`` with its reason.

An exclusion names a line by its file and its text, so it survives edits elsewhere in the
file, and it takes out every coverage point on that line. We exclude only code that no input
can reach, such as the default arm of a state machine whose register never holds an unnamed
state, a function that only sets a parameter, or one that nothing calls, and never reachable
logic that the tests miss. The same file can leave an entry out of the run with its reason,
and today none is left out. An exclusion that matches no line fails the
target, so the file cannot go stale. The report writes ``build/coverage/report.txt`` (per file
and per unit), ``unhit.txt`` (every unhit point with its source line), ``cover_points.txt``
(every bin and its hits) and ``units.rst`` (the per-unit table of the README).

In the CI run on the final RTL ``make coverage`` took 2,032 s for the 285 entries of ``make
test`` on 8 jobs, with every model built from scratch. Most of the time goes into building, while a top-level test then runs in
seconds to a few minutes. The block reached 99.7% of lines (8,682 of 8,709) and 99.5% of branches
(3,046 of 3,060), and no unit fell below 96.9% of lines and 97.1% of branches (the per-unit table
is in the README's measured results). 154 of the 159 cover bins were hit. The five listed in the
exclusion file are P = 65,536 and the slips, which only the long entries reach, and a slip with
chips slower than two a cycle, which cannot happen. Every entry passed but the known issues ``firstpath_limit_every_code`` and
``readout_pace_page_cut_every_header``, and the target was met.

The unhit points that remain are reachable, and no exclusion covers them. They include the
saturation of the statistics and slip counters, which takes more traffic than a test carries,
the clamps of the ingress and the derotator, a ring of one slot, a full slip log, a zero
prompt in the DLL, and arms taken only when two requests meet in one cycle. Two lines of the
control unit's return of a carried drop count (the accumulator's alone, and both at once) were
unhit in that run. The two ``control_drop_order`` tests that end a capture with ABORT were
added after it, and under Verilator that entry reaches both lines. Verilator also
counts no pass through the case items of the tracking fingers' ``signed_term()``, although
the tracking bench's bit-exact prompt powers need its +1 and -1 arms.

Run time and results
--------------------

cocotb on the simulator runs ``tbs_top`` at a few hundred cycles a second while the correlator
is busy and a few thousand while it is idle. In the first CI run on the 1.1 RTL ``make test``
took 1,497 s on 8 cores, on a machine that was also running layouts and synthesis. The longest
entries are ``postcorr_throughput_1023`` (about three minutes), ``top_tracking_limit_memory``
(two to three minutes), the half-chip limit entries at N = 1023 and ``top_limit_1023``, the
tracking tests and ``top_acquisition_cold`` (about a minute each). Long entries run only in
``make test-long``, 78 of them: the five of release 1.0, ``top_spacing_1023`` and 32 of
``top_spacing_limit.yaml`` from release 1.1, the five ``_full`` entries of scrambled captures
from release 1.2, and from the repairs 15 of ``top_bus_rule.yaml``, the four quarters of the
full arming sweep, the two long acquisition-code entries, six of ``top_gap_free_long.yaml``,
five ``readout_pace_*`` and three ``readout_rule_long_*``. On a loaded machine the five of release 1.0 took 16 minutes (``top_full_scale_65536``,
497,000 cycles), 17 minutes (``top_tracking_limit_memory_1023``), 24 minutes
(``top_acquisition_full``), 30 minutes (``top_tracking_slips``) and 36 minutes
(``top_tracking_limit_memory_minus``) in release 1.0. On the 1.1 RTL, run one after the other
beside eight other jobs on 8 cores, the three tracking entries took 22 minutes
(``top_tracking_slips``), 42 minutes (``top_tracking_limit_memory_minus``, 332 records, none
dropped, 14 slips where the model has 14) and 26 minutes (``top_tracking_limit_memory_1023``).
Every long entry of release 1.1 has passed on the 1.1 RTL.

That first CI run on a clean clone took 3,678 s. ``make test`` passed 382 test cases, failed
none and skipped 39 (the 38 long entries, and a trace replay that only runs at the elastic
buffer's formal size), after 238 passing tests of the model and of the testbench's pieces. One
entry failed as a known issue, ``firstpath_limit_every_code``, because short codes at the
gap-free limit are not all given a TOA. ``make coverage`` ran every entry of ``make test`` under
Verilator and all passed, but the target failed on an exclusion line whose text the estimator's
context no longer holds. ``make mutants`` killed 50 rows and could not run M018, whose line is
gone. ``make formal`` proved the accumulator, elastic-buffer and FIFO tasks, and the readout's
tasks did not elaborate, because the pending-record FIFO's new slices left a slice without a bit
at the proof's small store. All three were fixed: the stale exclusion was replaced by the
exclusions of the commit's constant record-size function, M018 was dropped by the table's rule,
and the FIFO keeps one slice at the proof's size. The coverage report, rerun on that run's
coverage data with the fixed exclusions, gives lines 99.6% and branches 99.6%, and the readout's
proof tasks pass on the fixed RTL.

On the 1.2 RTL the first CI run on a clean clone took 3,272 s. ``make test`` passed 485 test
cases with ``firstpath_limit_every_code`` as its known issue (1,284 s), the proofs all passed,
and coverage ran every entry under Verilator, all passing, but the target failed on the
exclusion of the slip cover bin, which ``top_scrambled_slips`` now hits. ``make mutants``
failed on M005, whose line the follow step had moved onto the numberer's scrambled branch, and
on the three new survivors. The exclusion was dropped, M005 was pointed back at the periodic
start and killed again, and the survivors are carried as known issues. The second run passed in
3,227 s: 486 test cases with the one known issue, coverage with every entry passing and the
bins as listed, the 72 mutant rows that build killed or carried as known issues, and every
proof. The long entries of scrambled captures ran on the final RTL:
``top_scrambled_tracking_plus_full`` (1,435 s) and ``top_scrambled_tracking_minus_full``
(1,512 s) and ``top_scrambled_match_full`` passed, ``top_scrambled_ranging_full`` fails as its
known issue (94.0% against 95%), and ``top_scrambled_tracking_1023_full`` was not run. The
38 long entries of release 1.1 were not run again on the 1.2 RTL.

On the repaired RTL the CI run on a clean clone (``bash .ci/run``) took 6,925 s and passed, beside
long entries run at low priority on the same 8 cores. ``make test`` passed 558 test cases with
``firstpath_limit_every_code`` as its known issue (3,301 s), after 259 passing tests of the model
and the testbench's pieces. Coverage took 2,946 s and met its target, ``make mutants`` killed
92 rows with M077, M078 and M079 as known survivors (598 s), and every proof passed. The long entries ran in several runs while the last repairs
landed. The eight parts of the bus-rule
sweep ran on the last repaired RTL, each in about 45 to 65 minutes at four at a time. The full arming
sweep did not fit the machine's memory as one entry (the simulator was killed at 20 GB after
16 of its 61 delays), so it runs in four quarters, each of which passed. ``top_scrambled_tracking_1023_full``
ran for the first time and fails as a known issue, with three of its 102 scrambled records
between -44.7 and -45.0 dB against the -45 dB limit.

On the final RTL, which changes the readout and the control unit for timing only, the CI run on
a clean clone took 2,989 s and passed, beside long entries at low priority. ``make test`` passed
559 test cases with ``firstpath_limit_every_code`` as its known issue (1,257 s), coverage took
1,295 s and met its target, ``make mutants`` killed 99 rows with M077, M078 and M079 as known
survivors (286 s), and every proof passed in 10.1 minutes. ``make compare-ports`` found every
output identical in every cycle on its 61 entries, against the RTL before the timing changes.
The long entries that ran on it are listed in the README's results table.

Every entry of ``make test`` also ran under Verilator from a random initial state with the
checkers bound, in the ``make coverage`` run of CI, each at its own seed. The driver starts each
model with ``+verilator+rand+reset+2`` and ``+verilator+seed+S``, so every register and input
starts from a value drawn from the seed. A flop with an asynchronous reset starts at its reset
value instead when the seed gives ``rst_n`` a low starting value, because the model takes that
as a falling edge at time zero. In the runs on the repaired and the final RTL all 274 entries
passed, with
``firstpath_limit_every_code`` as the one known issue. The runs at seeds 11, 12 and 13 of release 1.0
(``python3 dv/run_tests.py --sim verilator --seed S -j 2``) were not repeated.

At seed 12 the first run made the RAM checker of one code-memory bank fire in
``top_register_reset_values``, although every register read its reset value. The model gave
the checker's clock process a rising edge at time zero that the RAM's flops did not take, with
a random write enable from before reset, so the shadow held a word the RAM never stored. The
checker now records writes only once it has seen both enables low after time zero. That entry
then passed at seeds 11 to 14 (``python3 dv/run_tests.py --sim verilator --seed S --test
top_register_reset_values``), and a planted wrong read in a copy of the RAM still made the
checker fire in 8 of the 11 cases of ``codegen``.
