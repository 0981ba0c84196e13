Design review
=============

Every part of the plan was read by engineers who had no part in it and who had only the
requirements and the plan to go on. They worked concrete cases through it and kept only the
faults they could show with a failing case. The tables below give each finding with its
severity, the fix or the reason for none, and the tests or runs that cover it on the release
RTL.

Tests are named by their runner entry (``python3 dv/run_tests.py --list``), with the test
function in parentheses where only part of an entry covers the finding. They run under
``make test`` unless the row names ``make test-long``. Proofs are the ``.sby`` files in
``dv/formal`` and run under ``make formal``, and the studies in ``dv/study`` run under
``make study``.

Capture chain
-------------

Findings 1 to 20 concern the capture chain from the ingress to the readout. Each was
fixed in the plan before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - N = 1023, K = 1, P = 16. A capture lasts 8,184 cycles and a one-bin-a-cycle
       correlator needed exactly as long. The buffer was released only when its last write
       landed, so the next capture found no clean buffer and one capture in three was
       dropped.
     - critical
     - The correlator takes two bins a cycle, so at the limit correlation takes about half
       a capture. Ownership moves when the last operation issues, and per-bin order is
       proven.
     - ``postcorr_joint_1023``, ``postcorr_throughput_1023``, ``top_limit_1023``,
       ``top_limit_255``, ``top_limit_127`` and ``accumulator_ownership.sby``
   * - 2
     - At +40 ppm each slip shortens a capture by half a cycle, and a correlator with zero
       slack then drops the next capture.
     - major
     - The correlator's margin from finding 1 absorbs shortened captures.
     - ``top_tracking_slips`` (``make test-long``, two 4,096-period tracking captures that
       slip 8 and 21 times with every slip in its record and no capture dropped) and
       ``resampler_slips``
   * - 3
     - In shared-reference mode chips arrive at exactly two a cycle, so any accumulator
       stall at a capture boundary becomes permanent elastic-buffer occupancy and later a
       slip in every capture.
     - major
     - The accumulator has no ready and never waits at a boundary. The next buffer is
       released long before it is needed.
     - ``resampler_captures`` (``test_shared_reference_long``, 16,000 cycles with the
       occupancy assertion) and the resampler checker in every continuous top-level run
   * - 4
     - A payload burst of record k returns SLVERR while record k+1 is in flight. Publishing
       k+1 exposes a torn slot k, and not publishing it freezes the ring.
     - critical
     - Records are published in order. A failed record becomes a header-only stub flagged as
       a bus error, and a failed header write halts the ring with a sticky fatal error.
     - ``readout`` (``payload_errors_two_in_flight``, ``header_error_halts_ring``),
       ``top_payload_bus_errors``, ``top_header_slverr``, ``top_header_decerr`` and
       ``readout_publication.sby`` (slot rules proven without a bound)
   * - 5
     - Chip 101 of N = 256 slips and the elastic buffer sends bins 100 and 102 together, two
       accesses to the even bank in one cycle.
     - major
     - Slips drop whole bin-aligned units, which are {2i, 2i+1}, or bin N-1 alone for odd N.
     - ``resampler_slips`` (``test_slips_every_bin``, at period and capture boundaries too) and
       ``resampler_elastic.sby`` (unbounded)
   * - 6
     - N = 15, K = 1, P = 2 with no backpressure. Four contexts, each held from capture start
       to the last B response, run out and captures are dropped.
     - major
     - Eight contexts, each freed when the readout has copied the header fields.
     - ``control_sequencer`` (``eight_contexts``) and ``top_limit_15``
   * - 7
     - At N <= 128 the limit needs one tap a cycle, so any bubble downstream is fatal, and
       at N = 4 raw output needs more beats than AXI can carry.
     - major
     - The tap path runs at two taps a cycle, N is at least 15, the header is 2 + K beats,
       and the guarantee states the W acceptance and B latency it needs.
     - ``readout`` (``sustained_rate``, ``sustained_rate_window``, ``header_bursts_at_rate``),
       ``top_limit_15``, ``top_limit_15_four_codes``, ``top_limit_127`` and
       ``top_limit_15_long``, ``top_limit_15_long_seed2`` and ``top_limit_15_long_seed3`` (600
       captures at each of three seeds, with the burstiest W pattern the guarantee allows),
       ``top_gap_free_long_*`` and ``readout_pace_*`` (up to 10,000 captures at exactly that
       W share with B 64 cycles after the last W beat, the long ones under ``make test-long``)
   * - 8
     - N = 31, K = 2. Filling a full 128-chip shadow window takes 52 cycles against a
       16-cycle pass, so every code switch was late.
     - major
     - For N < 128 only min(N,128) + 1 chips are loaded.
     - ``postcorr_throughput``, ``postcorr_joint_short``, ``codegen``
       (``test_correlator_engines_take_three``), ``codegen_bandwidth``,
       ``top_limit_31_two_codes``, ``top_limit_31_four_codes``, ``top_limit_15_memory``,
       ``top_limit_31_memory``, ``top_limit_127_memory`` and ``top_limit_1024_memory``
   * - 9
     - Per-tap float of I = 16382, Q = 21. The carry of I moves e from 2 to 3, Q is rounded
       twice and decodes to 16, 0.625 ulp off.
     - major
     - The exponent is chosen from the unrounded values and each mantissa is rounded once.
     - ``compressor`` (``directed_carry_boundaries``, ``random_floats_bit_exact``) and
       ``top_float_formats``
   * - 10
     - Use case 1 with floor removal doubles the noise, so the processing gain is 45.2 dB
       against 48.1 +/- 0.5 dB.
     - major
     - Processing gain is specified on the plain correlation of the same code in a second
       slot. Floor removal stays exact for the noise-free error test.
     - The tracking study, ``top_processing_gain`` and ``top_processing_gain_minus`` (48.01
       and 48.42 dB against 48.15 dB)
   * - 11
     - Ranging with the first path 20 dB over the noise. Chip-spaced taps alone reach 52 to
       80% within 1/16 chip, not 95%.
     - critical
     - Mid-chip values are accumulated and correlated with the on-time taps, and the
       estimator works on the half-chip CIR, with the algorithm and roll-off fixed by a
       NumPy study first.
     - The first-path study, ``firstpath`` (``test_ranging``, the 200 channels through the
       RTL) and ``top_ranging_two_paths`` (20 channels). The study's figure sits just under the
       target, as the README's known issues say
   * - 12
     - The three-point interpolation window held no tap after the peak, so a dominant first
       path could not be interpolated.
     - minor
     - The snapshot keeps the next two taps.
     - ``firstpath`` (``test_single_paths``, at random fractional delays)
   * - 13
     - The -47 dB error budget was against total power. Against the peak tap it closes only
       if the peak carries enough of the energy, and one six-path channel gave -43.9 dB.
     - minor
     - Tighter allocations (-50.6 dB in all), a stated peak-energy condition on the model's
       channel, and a -55 dB Farrow.
     - The Farrow error and tracking studies, ``top_drift_plus`` and ``top_drift_minus``
       (-57.3 and -54.3 dB against the peak tap)
   * - 14
     - A mode change took effect at a tracking bin wrap with mu and carrier phase non-zero,
       so the next shared-reference capture was not exact, and in the other direction a
       tracking capture started before lock.
     - minor
     - A change of mode, N or codes ends the run and restarts the sequencer. Back-end-only
       changes apply at the next capture start.
     - ``control_sequencer`` (``restart_on_commit``), ``top_back_end_change``,
       ``top_run_level_change`` and ``top_tracking_mode_change`` (tracking to shared
       reference, the next record bit-exact)
   * - 15
     - A 45-degree rotation of a full-scale sample reaches 718, outside the 10-bit chip range.
     - minor
     - Clamp to +/-511 after the derotator and the Farrow as well.
     - ``derotator`` (``test_full_scale_offset_clamps``) and ``top_full_scale_65536``
       (``make test-long``)
   * - 16
     - Tracking mode, one path, a 255-chip m-sequence. The DC loop learns the code's own
       mean and removes it, so floor removal adds nothing and every off-peak tap sits at
       -48 dB of the peak, -24 dB over 254 taps.
     - major
     - The DC loop learns only while software sets ``DC_CONTROL.MEASURE`` with the
       transmitter off and holds its estimate otherwise.
     - ``ingress`` (``test_dc_loop_tracking``) and ``top_tracking_floor_dc`` (worst off-peak
       tap -76 dB)
   * - 17
     - Tracking mode, a signal at 45 degrees with peaks of 120 at the converter. The PLL
       turns it onto one rail at 679, the derotator clamps it to 511, and no clip is counted.
     - major
     - The derotator scales by 1/sqrt(2) in tracking mode, and every later clamp counts in
       the record's clip count.
     - ``derotator`` (``test_tracking_mode_corrections``), ``ingress``
       (``test_clip_rule_cases``) and ``top_derotator_scaling`` (no clip, -62 dB)
   * - 18
     - An abort, then a single capture 1,000 cycles later while the aborted buffer's
       clear-only pass waits behind a correlation. The capture finds no clean buffer and is
       dropped, and a single capture has no next record to report it.
     - major
     - A start is held in PENDING until a clean buffer and a free context exist, and a
       dropped capture does not count toward a counted run.
     - ``control_sequencer`` (``single_after_abort``), ``top_abort_accumulation`` and
       ``top_abort_correlation``
   * - 19
     - A payload burst fails while the original header is outstanding. The stub header goes
       out under another ID, memory may complete the original header last, and a torn
       record is published as good.
     - critical
     - The stub header is issued only after every earlier B response of its record, the
       original header's included, has returned.
     - ``readout`` (``payload_errors_two_in_flight``, with responses reordered) and
       ``top_payload_bus_errors`` (original header answered late and out of order)
   * - 20
     - Single capture at +40 ppm whose last slip unit is dropped. Nothing marks the end of
       the capture, the buffer never leaves ACCUMULATE and no record appears.
     - major
     - An explicit end-of-capture mark travels through the elastic buffer and moves to the
       youngest chip still buffered when its unit is dropped.
     - ``resampler_elastic`` (``test_elastic_whole_capture_slipped``) and
       ``resampler_elastic.sby`` (every capture end delivered once)

Acquisition and tracking
------------------------

Acquisition, the tracking loops and the tracking-mode sequencer were read in the same way once
they had been specified, while their RTL was being written. Findings 22 and 29 do not hold
against the design as specified, and the fix column says why.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 21
     - N = 255, U = 2 with the reset gains (PLL proportional shift 6, integral shift 12). The
       blocked finger sums see the error in the middle of a block, so a second-order loop is
       stable only with k2 < 2 k1. Here k1 = 1/64 and k2 = 0.5, and the phase error doubles
       every 26 periods. No one setting is stable from N = 15 to 1024 and U = 0 to 7.
     - critical
     - The stability rule and the PLL's k1 and k2 in terms of the shifts, N and U are in the
       specification, with a working example, and software sets the gains for its N and U.
       The reset values are a stable setting for N = 255 (U = 1, PLL shifts 1 and 14, DLL
       shifts 1 and 13, FLL shift 1).
     - ``top_drift_plus``, ``top_drift_minus`` (gains chosen by the rule) and the tracking
       study
   * - 22
     - A shared-reference run after a tracking run keeps the loops' frequency and rate
       corrections, so its CIRs are no longer exact.
     - critical
     - None needed. The derotator clears its corrections whenever the run is in
       shared-reference mode, and the resampler clears its own at every run start.
     - ``derotator``, ``resampler_alignment`` and ``top_tracking_mode_change``
   * - 23
     - The DLL does not run while the FLL pulls in. With an FLL shift of 8 at +250 kHz the FLL
       stage lasts about 600 periods of 255 chips, and 40 ppm moves the code by 6 chips.
     - major
     - Not changed. The FLL gain is programmable, and with a shift of 0 to 2 the FLL stage
       lasts a few periods, over which 40 ppm moves the code by a few hundredths of a chip.
     - ``top_drift_plus``, ``top_drift_minus`` (FLL on at +/-40 ppm)
   * - 24
     - U of 6 or 7. The FLL hands over at one threshold per period, which is up to a whole
       turn per update, so the prompt sums of the first PLL updates cancel.
     - major
     - The specification requires U to keep ``2^U`` times the carrier threshold well under an
       eighth of a turn.
     - none (a rule for the settings)
   * - 25
     - Lock is declared after 4 updates within the thresholds, which can happen while the
       loops still swing, so the first capture misses the error target.
     - major
     - The thresholds are programmable. The drift tests set them from the loop budget.
     - ``top_drift_plus``, ``top_drift_minus``
   * - 26
     - A second path one chip from the strongest one moves the DLL's null by up to 0.19 chip,
       so the CIR no longer sits on the ideal chip grid.
     - major
     - The use case 1 error is measured after fitting one common delay and one complex gain to
       the ideal CIR (see the verification plan), so the loops' choice of grid is not counted
       as error.
     - ``top_drift_plus``, ``top_drift_minus``
   * - 27
     - The signal goes in period 15 of a 16-period capture with a loss count of 3. That
       capture closes normally with two dead periods and no flag, and only the next one is
       flagged.
     - major
     - Every record counts its periods that missed the bit threshold, and flag 8 marks a
       capture that closed during a run of misses. A period belongs to the capture that holds
       its last chip, and its decision reaches the context before the record is copied (see
       the specification, Missed periods).
     - ``top_lock_lost`` (the flagged capture and the periods done), ``top_missed_periods``,
       ``control_missed_periods`` and ``acquisition_phases`` (``test_period_decisions``)
   * - 28
     - TIMING_STEP programmed for a known 40 ppm. The acquired phase assumes two samples a
       chip, so the alignment is off by 0.8 chip at N = 1023 when lock comes late.
     - major
     - A tracking run must use TIMING_STEP = 2.0, stated in the specification, and a commit
       of tracking mode with another step, or with BIN_OFFSET not below N, is refused.
     - ``control_registers`` (``commit_checks``) and ``top_tracking_commit_checks``
   * - 29
     - A code or N committed in the middle of a tracking capture reaches the fingers before
       the capture ends.
     - major
     - None needed. The run and loop settings are loaded when a run starts and hold for the
       whole run, so a commit acts only when RESTART starts the run again.
     - ``control_sequencer`` (``tracking_ends_before_run``)
   * - 30
     - At N = 15 a period lasts 7.5 cycles and a loop update comes tens of cycles later, so a
       high FLL or PLL gain is unstable.
     - minor
     - The update latency is given in the microarchitecture, so the gains can allow for it.
     - ``tracking_limits`` (N = 15, one update a period)
   * - 31
     - The dwell decision must be ready before the replica is advanced for the next dwell,
       about 8 cycles into the 16-cycle gap, and the decision path is 7 to 8 stages.
     - minor
     - A 64-chip replica buffer that skips 16 or 32 chips in one cycle lets the decision come
       late in the gap. The checker asserts that the decision precedes the next dwell's first
       chip. The margin is 2 cycles.
     - ``acquisition_search``, ``acquisition_phases``, ``acquisition_control``,
       ``acquisition_random`` (with the checker)
   * - 32
     - N = 15 at -5 dB SNR per chip. Each period misses the bit threshold with a probability
       of 0.34, so three misses in a row come after about 38 periods and lock is lost before
       pull-in ends.
     - minor
     - Not changed. ACQ_BIT and LOSS_COUNT are programmable, and the lock study gives
       settings for each N.
     - The lock study and ``top_lock_short_code`` (N = 15 at -5 dB with the study's settings,
       lock held)
   * - 33
     - The sequencer table gave no outcome for a loss in STOPPING or RESTART, for a counted run
       that loses lock, or for a run that never leaves PULL_IN.
     - minor
     - The specification gives each, and PULL_IN has no time-out (software can stop the
       run).
     - ``control_sequencer`` (``lock_lost_in_run``, ``lock_lost_meets_boundary``,
       ``random_tracking``)
   * - 34
     - A prompt sum of exactly zero gives the CORDIC angle 18,182, which the PLL and FLL take
       as an error.
     - minor
     - Not changed, and stated in the specification. A whole period of zero samples does not
       occur with a converter and noise.
     - ``tracking_cordic`` (zero vector)

Readout record storage
----------------------

Records that wait for first-path answers do not hold the readout's 16 bus-side record
entries, and the estimator takes codes of captures under 200 chips. This part of the plan
(wait entries, done queue, header buffers, give-up of the oldest waiting record) was read in the
same way while its RTL was being written. Finding 37 does not hold against the design, and the
fix column says why.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 35
     - N = 15, K = 1, raw, a 16-slot ring sized for P = 200, and software commits P = 2 in
       the run. Each waiting record keeps its ring slot for about 1,230 cycles, so 16 slots
       fill in 240 cycles and about 73 of every 89 records are discarded at the ring.
     - major
     - Not changed in the RTL. The specification gives the ring size that keeps every
       record at the run's shortest captures (as many slots as captures finish in 1,600
       cycles for one-code captures, 107 at N = 15, P = 2, and up to 2,700 cycles for three
       or four codes) and says that a smaller ring discards records. A give-up
       driven by ring occupancy would hang on the cycle in which software moves the consumer,
       so no model could tell which records lose their TOA.
     - ``readout`` (``period_change_in_run`` with a 200-slot ring,
       ``answers_late_beyond_sixteen``)
   * - 36
     - A header write fails at N = 15 while about 80 younger records wait for answers. They
       keep the readout busy until the last of them is answered, about 1,230 cycles, so
       RING_INIT is refused all that time and every capture is discarded.
     - minor
     - Once the ring has halted, every waiting record is given up. The readout is idle as
       soon as their payload B responses are back, and their late answers are dropped by
       count, so they cannot reach the new ring's records.
     - ``readout`` (``halt_gives_up_waiting``: idle 512 cycles after the halt with 82 old
       answers still to come)
   * - 37
     - RING_INIT is accepted in the cycle in which a first beat takes a slot from the old
       producer index, because busy counts only entries already held.
     - major
     - No fault in the block. Control also refuses RING_INIT while any capture context is
       allocated, and a capture holds its context across its first beat. The readout never
       decides a slot in a RING_INIT cycle, and the checker asserts it.
     - ``readout`` (``reset_mid_burst``, with the checker), ``top_ring_init_refused``
   * - 38
     - A refused capture frees its wait entry as soon as its answers are in, ahead of an
       older accepted record that waits for a header buffer. The next first beat takes that
       entry, and the awaiting queue, which holds no entry number, writes answers to the
       wrong place.
     - minor
     - The plan was worded wrongly. Entries are freed strictly in capture order, a refused
       capture leaving through the head of the closed queue with no build, so they form a
       ring. The awaiting side is a pointer with K and the tag per entry.
     - ``readout`` (``random_backpressure``, ``ring_full_discards``, with the checker's
       matching assertions)
   * - 39
     - Give-up is never reached at or below the gap-free limit, where at most 83 entries are
       held, and captures faster than the limit are dropped at the accumulator whatever the
       readout does. No test would reach it.
     - minor
     - The specification says give-up keeps the wait entries from holding the tap stream when
       answers come later than the estimator's bound. Tests hold answers back.
     - ``readout`` (``wait_store_overflow``, ``wait_store_overflow_four_codes``)

First-path snapshots
--------------------

To answer every code of a capture that arrives alone, the estimator has four snapshots, of
which codes of earlier captures may hold two, and it refuses a code only for want of room. This
part of the plan (the specification's first-path section and the internal contract of the
first-path results) was read in the same way after its RTL was written. Findings 40, 41 and
44 show no fault in the block, and the fix column says why.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 40
     - A record that leaves its wait entry early (give-up, bus-error stub, ring-full discard,
       fatal halt, RING_INIT) without consuming its own answers shifts every later match by
       one capture, so computed TOAs land in the wrong records.
     - critical
     - No fault in the block. A wait entry is freed only when all its answers have been
       matched or its capture was given up, and a give-up adds the missing answers to the
       skip count. Ring-full discards keep a wait entry and leave the same way, and RING_INIT
       leaves the wait entries, the skip count and the result queue alone.
     - ``readout`` (``bus_errors_while_waiting``, ``halt_gives_up_waiting``,
       ``wait_store_overflow``)
   * - 41
     - N = 15, K = 1, P = 2. A refused code with the tag and slot of a code that still holds
       a snapshot sends its noise mean, which replaces the held code's mean, so the held code
       can leave with a wrong TOA marked as computed.
     - major
     - No fault in the block. A snapshot listens for a mean only after its own last tap and
       keeps the first one with its tag and slot. Means come in code order, so the held
       code's own mean always arrives first. If a held code's own mean never came, a later one
       could still be taken, which the compressor's contract rules out (listed in the README).
     - ``firstpath`` (``test_refused_noise_mean``, ten back-to-back captures at N = 15 with the
       tag reused)
   * - 42
     - The room rule was stated as a necessary condition ("can be refused only when answers
       have not left"), so a verifier could not model which codes are refused, and it counted
       answers where the design counts held snapshots.
     - major
     - The specification gives the exact rule: a code is refused exactly when, as its first
       tap pair leaves the intake, no snapshot is free or two snapshots are held by codes of
       earlier captures, with a snapshot held from its first tap until the search back has
       read it.
     - ``firstpath`` and the other ``firstpath_*`` entries (with the bench's refusal check),
       ``top_firstpath_spaced`` and ``top_firstpath_spaced_four_codes``
   * - 43
     - The plan gave the estimator's time per code only as "at least 130 cycles", so neither
       the N thresholds nor the 1,200-cycle answer bound could be recomputed, and a stall of
       the tap stream at N = 129 could get the next capture's code refused.
     - major
     - The specification gives the measured latency of a lone two-path code (555 cycles at
       N = 15, 447 from N = 24) and the bound that follows from it, and states the N thresholds
       for an unstalled tap stream.
     - ``firstpath_latency``, ``firstpath_limit_short`` and ``firstpath_backlog``
   * - 44
     - Refused codes' answers wait in code order behind a held code. With four codes of one
       capture ahead of a run at the limit, 50 to 150 refused answers can wait, and storage that
       overflows must either stall the tap stream or lose an answer.
     - major
     - No fault in the block. The answer order queue holds 160 codes, refused ones included,
       and the checker asserts that it never fills.
     - ``firstpath_backlog`` (73 codes waiting, worst answer 1,088 cycles)
   * - 45
     - Waiting records keep their ring slots, so at N = 15, P = 2 a 16- or 32-slot ring
       discards records even when software keeps up.
     - major
     - As for finding 35. The specification gives the ring size that keeps every record.
     - ``readout`` (``period_change_in_run``), ``top_period_change_15`` (128-slot ring)
   * - 46
     - Four snapshots double the estimator's tap storage, and the plan did not cost it.
     - minor
     - A snapshot holds about 7.4 kbit, so four hold about 30 kbit. The extra two cost about
       97,000 cells, as the README gives.
     - ``make synth-tbs_firstpath``
   * - 47
     - The search-back window wraps modulo 2N, so at N = 31 a window of 31 chips starts on the
       strongest tap and searches nothing, and at N = 15 a window of 64 chips searches back
       only 4 chips.
     - minor
     - Not changed. The design, the model and the first-path study all wrap the window this
       way, and software should keep W below N. Changing it means changing the algorithm and
       the study, listed in the README.
     - none

Code memory banks
-----------------

The code memory is split into an even-word and an odd-word bank. The split was read from the
plan and the documents alone, covering the word-to-bank mapping, the reads needed from any
base, the load of four engines on each bank, the arbitration and the register-read bound. It
holds no fault of its own, and the three findings concern the rules around it.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 48
     - N = 255, K = 2 with slot 1 a memory code. CODE_COUNT = 1 is committed in mid-run and a
       CODE_MEM write follows. The written rule tested only the committed slots, so it took the
       write while live captures still read slot 1, and one CIR could be correlated half
       against the old word and half against the new. A committed change of slot 0 from memory
       to an LFSR in tracking mode left the same hole until the run restarted, because the
       acquisition and tracking streams restart only at a run start.
     - major
     - A write is refused while a live context uses a memory slot, and while a run is active
       or a trigger is armed and the committed set or the run set in force has a memory slot
       among slots 0..K-1. The design had refused by live context but not by the run set in
       force, so the tracking case was a real fault. The checker asserts the rule.
     - ``control_registers`` (``code_memory_in_force``), ``top_code_memory_count_dropped``,
       ``top_code_memory_writes``
   * - 49
     - The plan said a code switch costs no cycle except for code 1, but by its own restart and
       fill times a switch at N = 15 to 18 or 20 costs 2 cycles if the engine restarts at the
       swap, and 10 if both engines restart there as a group.
     - minor
     - The specification says which engine restarts (the one that fed code k - 1, alone and
       before the swap to code k), gives the cost of code 1 and of later switches at small N,
       and adds it to the slack. At N = 15 and K = 4 the switches cost at most 6 cycles
       against 24.
     - ``top_limit_15_memory``, ``top_limit_31_memory``, ``codegen_bandwidth``
       (``test_length_18_last_chip_base``)
   * - 50
     - The block is armed with a memory code committed, and software rewrites the code in 64
       writes. The trigger fires after the 20th, and the run uses a mix of old and new words.
     - minor
     - CODE_MEM writes are refused while the block is armed and a memory slot is committed or
       in force, so a code is always whole when a run starts on it. Software disarms before it
       rewrites a code.
     - ``control_registers`` (``code_memory_armed``), ``top_code_memory_armed``

Half-chip spacing and the ring stride
-------------------------------------

Half-chip tap spacing was read by an engineer who had no part in it, from the requirements,
the plan and the specification's new rules alone, without the RTL. The review recomputed every
record size and the gap-free table, and ran a cycle model of the bus side for raw half-chip
records at N = 15, 31, 127 and 255 with K = 1 and 4 at their limits, in which every buffer was
released 17 to 314 cycles before the next capture but one started. Finding 51 is a fault of
release 1.0 that the review of the plan for later work pointed out, and finding 52 turned up
while it was fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 51
     - Software writes COMMIT of a small record together with RING_INIT to a small stride in the
       cycle that a capture starts on a larger committed record. The start takes the old set,
       the write was accepted, and the capture's record ran into the next slot. A RING_INIT
       during accumulation was already refused, because every allocated context counted as
       busy, so the start cycle was the hole.
     - major
     - RING_INIT is checked against the largest record of the committed set and of every live
       capture context, a start in the same cycle included. ``STATUS.READOUT_BUSY`` now covers
       only records in flight, from the end of their capture, so a RING_INIT during
       accumulation is accepted when its stride holds the live records.
     - ``control_registers`` (``ring_init_against_live_contexts``,
       ``ring_init_meets_capture_start``), ``top_ring_stride_guard_bands``,
       ``top_ring_init_accumulating_chip``, ``top_ring_init_accumulating_half``,
       ``top_ring_init_correlating_half``
   * - 52
     - RING_INIT to a 192-byte stride after reset and START with no commit. The reset set's
       record (N = 255, raw, 2,352 bytes) was never checked against the stride and was
       written past its slot.
     - major
     - A record larger than the stride in force is discarded at the ring and counted like a
       record that finds the ring full.
     - ``readout`` (``oversize_records_discarded``, ``oversize_records_ring_full``,
       ``oversize_after_ring_init``), ``top_reset_set_over_stride``
   * - 53
     - COMMIT and RING_INIT in one write, the committed set raw, K = 4, half chip at N = 1023
       (73,824 bytes), the new set valid and 4,144 bytes, the stride 4,144. The write shrank
       both and was accepted while a capture of the old set could still start in its cycle,
       and a refused COMMIT in such a write did not set COMMIT_ERROR.
     - major
     - A RING_INIT that travels with a COMMIT is checked against the sets committed before
       and after the write, a refused RING_INIT refuses the whole write and the COMMIT sets
       COMMIT_ERROR. Software shrinks both in two writes.
     - ``control_registers`` (``ring_stride_checks``, ``ring_init_meets_capture_start``,
       ``trigger_start_meets_combined_write``)
   * - 54
     - Raw output in chip spacing at N = 33, K = 1. The first draft applied the bus bound
       (f at most 0.8) in both spacings, so P = 2 with W ready in 233 of 256 cycles, which
       release 1.0 guaranteed, needed P = 3. At N = 17 to 20 no bus can carry the records at
       P = 2 (21 beats in 17 cycles), which nothing said.
     - major
     - Chip spacing keeps the release 1.0 condition and the bus bound applies in half-chip
       spacing only. The specification names the shapes where f exceeds 1.
     - ``top_limit_21`` (W taking every cycle), ``top_limit_33``, model test
       ``test_gap_free_bus_bound_only_in_half_chip_spacing``
   * - 55
     - Block float, half chip, N = 17, K = 1: 15 beats in 17 cycles at P = 2. The draft said
       the float formats never reach the bus bound in half-chip spacing.
     - minor
     - The specification names the block-float shapes where the bus bound is one period above
       the correlator bound.
     - model test ``test_gap_free_bus_bound_only_in_half_chip_spacing``
   * - 56
     - Raw, half chip, N = 255, K = 4, P = 16, f = 0.57. W may be refused for 110 cycles in a
       row while the packer sends a beat a cycle, so 110 beats reach the 64-beat FIFO, against
       the argument that the W window alone keeps it from filling.
     - minor
     - The specification says that the FIFO can fill, the tap stream is then held and the
       correlator's margin absorbs the hold, and that the first-path timing claims for an
       unstalled tap stream do not cover raw half-chip records.
     - ``top_spacing_limit_raw_255_k4_long`` (``make test-long``),
       ``top_spacing_limit_raw_31_k4``, ``readout`` (``half_chip_raw_at_limit``),
       ``postcorr_half_chip_ready``
   * - 57
     - N = 15, K = 4, raw, P = 13 meets both spacings' limits, but W at the chip-spacing share
       (0.70) carries 68.6 beats per capture where half-chip records need 78. A spacing change
       under that W drops captures after about ten. Raising the stride for half-chip records
       during a run at the limit is impossible, because a record is always in flight.
     - minor
     - A spacing change needs P at both limits, W at the larger share and a stride that
       already holds the half-chip record.
     - ``top_spacing_change_raw_31``, ``top_spacing_change_tap_float_31_k4`` and
       ``top_spacing_change_block_float_127`` (``make test-long``),
       ``top_spacing_commit_refused``
   * - 58
     - The ring is full and a raw half-chip record of N = 1023, K = 4 is discarded on its first
       beat. Its context stays allocated until its last payload beat, 4,608 cycles later, so
       ``READOUT_BUSY`` stays high and a RING_INIT is refused where the draft said a discarded
       capture is not in flight.
     - minor
     - The specification keeps a discarded record in flight until its last payload beat has
       reached the readout, as the design does.
     - ``top_ring_init_discarded_beats``, ``top_ring_init_correlating_half``

Scrambled captures
------------------

Secure ranging with scrambled captures was read in the same way, from the requirements and the
plan alone, before any of its RTL was written. Findings 59 to 63 are that review's. Findings 64
to 72 turned up while the units were joined and run at the top level, each as a failing unit or
top-level test or a checker that fired, and each was fixed before the release.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 59
     - Tracking mode, N = 255, D = 32, D0 = 0, A = 1, P = 4, P_S = 1. Keystream chip j reaches
       the correlator as capture chip j + 32, so tap 32 sums only 223 of the 255 chips
       (-0.58 dB), and the burst's last 32 chips land in bins 0 to 31 of the next periodic
       capture, whose floor-removed taps are then no longer zero.
     - critical
     - A scrambled capture lasts ``P_S + G`` periods with ``G = ceil((D0 + 64) / N)`` guard
       periods in which the code is zero, and the next periodic capture starts after them.
     - ``top_scrambled_path_32`` (tap 32 sums every chip, the next captures' off-peak taps are
       exactly zero), ``resampler_pattern``, ``control_scramble`` (G, T and the burst length),
       ``top_scrambled_tracking_1023`` (tracking at N = 1023, P_S = 1, no missed period in any
       periodic record after the anchor).
   * - 60
     - Shared reference, N = 15, A = 1, P_S = 8. A scrambled capture is dropped for want of a
       context, or aborted. A keystream that follows the chips seen leaves every later capture
       120 chips behind, and a capture with no context has no kind, so the loops would track the
       burst.
     - critical
     - The kind comes from the pattern in the numberer. The capture at slot m starts at
       keystream chip ``m * P_S * N``, counted by an adder, kept or not, and a dropped capture's
       chips still pass the live correlator's code line.
     - ``top_scrambled_context_drop`` (18 drops, every later record bit-exact),
       ``top_scrambled_abort``, ``resampler_pattern``, ``livecorr_no_context_and_drop``
   * - 61
     - A = 0, N = 15, P_S = 1, slots 45 cycles apart, or A = 1 with a key commit in a periodic
       capture's last cycle. The first block of the new key takes 11 cycles or more, so the next
       capture would run on the old stream while its record gives the new position.
     - major
     - A scrambler commit is held for 128 cycles, in which the next slot's first blocks are
       buffered, and a start in the hold takes the whole previous set.
     - ``top_scrambled_commit_sweep_a0`` and ``top_scrambled_commit_sweep_a1`` (every offset
       from 0 to 40 cycles, every record bit-exact), ``keystream``, ``control_scramble``. The
       plan's second round rate (two cycles a round) was not built, because one round a cycle
       meets the clock, so it was not tested.
   * - 62
     - N = 31, K = 1, per-tap float, A = 1. The periodic record passes a 176-byte stride, but
       the scrambled record needs 320 bytes and writes into the next slot.
     - major
     - The commit and RING_INIT checks count the scrambled record whenever a pattern is
       committed, and a live scrambled context counts its own.
     - ``control_scramble`` (``scrambled_ring_stride``), ``top_scrambled_stride`` (refused
       with COMMIT_ERROR, no write outside a guarded slot)
   * - 63
     - N = 255, K = 4, P = 8, A = 1, P_S = 16, loss count 3, the transmitter's pattern already
       running. Coasting only inside the receiver's own scrambled captures means every burst
       during pull-in gives 16 misses and a return to ACQUIRE.
     - critical
     - With a pattern committed, runs of up to ``P_S + 1`` misses move neither the loops, the
       lock monitor nor the loss count in any tracking state, and the block reports every run of
       misses with its first run period, so software can anchor from one burst.
     - ``tracking_pattern``, ``acquisition_pattern``, ``top_scrambled_tracking_plus`` and
       ``top_scrambled_tracking_minus`` (8 patterns), ``top_scrambled_tracking_plus_full`` and
       ``top_scrambled_tracking_minus_full`` (100 patterns, ``make test-long``)
   * - 64
     - The numberer moves the keystream's next position to the following slot when it starts a
       slot, tens of cycles before the live correlator's start reaches the keystream, so the
       start would take the following slot's stream.
     - critical
     - The keystream names each stream by its position and the set's epoch, the live
       correlator's start carries the name it needs, and a slot announced at the numberer claims
       the prepared stream until its start.
     - ``keystream``, ``livecorr_queued_starts``
   * - 65
     - A scrambled capture followed by a one-period capture at N = 15. The live correlator
       offers its job 7 cycles after the last chip and the accumulator its own 2 cycles after
       the next capture's last chip, so in a tie the later capture's job could be taken first.
     - major
     - The live correlator raises a pending job in the cycle after the last chip, and the
       post-correlator orders the drain from it.
     - ``postcorr_scrambled`` (``scrambled_order_pending``), ``livecorr_job_pending``
   * - 66
     - An abort in the middle of a scrambled capture. The numberer sends no end mark, so the
       live correlator kept the open capture's sums into the next run's first scrambled capture.
     - major
     - The next capture start of either kind closes an open capture without a job, a drop or a
       pending job.
     - ``top_scrambled_abort``, ``livecorr_abandoned_then_scrambled``,
       ``livecorr_abandoned_by_periodic``
   * - 67
     - A periodic capture that starts on chip 1 of a pair whose chip 0 ends a scrambled capture.
       The accumulator's chip 1 arrives alone, against its port rule.
     - minor
     - The port rule allows a lone chip 1 that starts a capture. The accumulator treats each
       chip of the pair on its own, and its ownership proof now runs without the pair-order
       assumption.
     - ``top_scrambled_raw`` (the accumulator's checker), ``accumulator_ownership.sby``
   * - 68
     - A slot at run period 0. The numberer's tracker restarted at the run-start beat and the
       keystream dropped its prepared stream while no position was shown, so the first capture
       started without its code.
     - major
     - Between runs the numberer shows the first slot's position, the keystream keeps a
       prepared stream while none is shown, and a run whose first capture is scrambled waits in
       PENDING until its blocks are buffered.
     - ``top_scrambled_run_start``, ``resampler_pattern_timing``, ``keystream``
   * - 69
     - A key or counter commit 130 patterns after the anchor. The numberer's tracker restarted at
       the anchor and caught up one slot a cycle, so the next position stayed invalid past the
       hold and the keystream's count wrapped.
     - major
     - Only a change of the pattern fields restarts the tracker. A key or counter commit keeps
       the slot count.
     - ``top_scrambled_commit_sweep_a0``, ``top_scrambled_commit_sweep_a1``,
       ``resampler_pattern_timing``
   * - 70
     - A scrambler hold that ends between the numberer's decision of a start and control's load
       of its context. The payload was correlated under the old set and the header gave the new
       set's counter block.
     - major
     - A capture takes the whole set that was in force when the numberer decided its start.
       The start carries that set's epoch, control keeps the set in force before the last switch
       and loads the one whose epoch matches, and the pending set's epoch is always the other
       one than the set in force's, also after two commits in one hold.
     - ``top_scrambled_commit_sweep_a0``, ``top_scrambled_commit_sweep_a1``,
       ``resampler_pattern_timing`` (``test_hold_decision_set``), ``control_scramble``
       (``hold_end_meets_decided_epoch``, ``commit_during_hold``)
   * - 71
     - A burst during PULL_IN in tracking mode. Decisions were sent to control only inside a
       capture, so the burst was never reported as a miss run.
     - major
     - Acquisition sends every tested period with a flag that says whether its last chip lies
       in a capture, and only those count in a context.
     - ``acquisition_phases``, ``control_scramble``, ``top_scrambled_tracking_plus``
   * - 72
     - A commit just after a slot start finds the prepared stream claimed, and the new set's
       blocks are prepared only after that slot's start, up to 116 cycles after the commit
       against a hold of 96.
     - major
     - The hold is 128 cycles.
     - ``keystream`` (the preparation bound, checked in every test)
