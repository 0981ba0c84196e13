Tabernas-UWB interface specification
====================================

Tabernas-UWB runs on one clock, ``clk`` at 360 MHz, with one active-low reset. Each cycle
it takes four converter samples, which is two chips of a 720 Mchip/s code. It averages
P periods of a code of N chips into one of two buffers, correlates the average with up
to K = 4 codes, and writes one record per capture into a ring of slots in system memory.
Software programs it through 32-bit registers and reads the records. This document is
what an integrator, a driver writer and a verification engineer need, and the reference
model is written from it. Where it and any other document disagree, this one decides.

Two modes exist. In shared-reference mode the transmitter and the block run from one
reference, the DC, carrier and timing loops are off, and every integer up to compression
is exact. In tracking mode acquisition finds the code phase, and then the PLL and the DLL
follow the transmitter's carrier and chip clock while the block averages.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - description
   * - ``clk``
     - in
     - 360 MHz clock. Every port is synchronous to it except ``rst_n`` and ``trigger_in``.
   * - ``rst_n``
     - in
     - Asynchronous assert, deasserted inside the block through a two-flop synchronizer.
   * - ``adc_data[63:0]``
     - in
     - Four samples. Sample l sits in bits [16l+15:16l], with I in the low byte and Q in
       the high byte, two's complement. Sample 0 is the earliest.
   * - ``adc_valid``
     - in
     - The four samples are valid. There is no ready, because a converter cannot wait.
   * - ``trigger_in``
     - in
     - Asynchronous trigger. A rising edge starts a run when armed. It must be high and low for
       at least two ``clk`` cycles, and ``TRIGGER_TIME`` is exact to within one cycle, because
       the pin passes a two-flop synchronizer.
   * - ``s_axil_*``
     - slave
     - AXI4-Lite, 16-bit address, 32-bit data: ``awaddr awprot awvalid awready wdata
       wstrb wvalid wready bresp bvalid bready araddr arprot arvalid arready rdata rresp
       rvalid rready``.
   * - ``m_axi_aw*``
     - master
     - ``awid[3:0] awaddr[39:0] awlen[7:0] awsize[2:0] awburst[1:0] awlock awcache[3:0]
       awprot[2:0] awqos[3:0] awvalid awready``
   * - ``m_axi_w*``
     - master
     - ``wdata[127:0] wstrb[15:0] wlast wvalid wready``
   * - ``m_axi_b*``
     - master
     - ``bid[3:0] bresp[1:0] bvalid bready``. There is no read channel.
   * - ``irq``
     - out
     - Level interrupt, high while any enabled status bit is set.

The write master issues INCR bursts of 16-byte beats (``awsize`` = 4, ``awburst`` = 1) of
1 to 16 beats that never cross a 4 KB boundary, with every strobe set, ``awlock`` = 0,
``awcache`` = 4'b0011, ``awprot`` = 3'b000 and ``awqos`` = 0. At most 16 bursts are
outstanding. Burst IDs are the burst's position modulo 16 in issue order, so no two
outstanding bursts share an ID. W bursts follow AW order, and a burst's W beats can be sent
before its AW transfer, as AXI4 allows. W leads AW by at most six bursts.

Reset
-----

The block has one clock domain and one reset, so a reset always resets the whole block.
While ``rst_n`` is low and for the two cycles the synchronizer adds, every register and
every control flop holds its reset value, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid``,
``m_axi_wvalid`` and ``irq`` are low, ``m_axi_bready`` is low, and the sample port is
ignored. No port accepts a transfer while the logic behind it is in reset. A burst that was
in flight when reset arrived is abandoned, so the interconnect must be reset with the block.

After reset the accumulator clears both buffers, which takes 512 cycles, and the
sequencer sits in CLEAR. ``STATUS.READY`` rises when the clear is done. Register accesses
are served from the first cycle after reset ends, including during CLEAR. A START written
during CLEAR is held and acts when READY rises.

Sample chain
------------

Every stage below is exact integer arithmetic. ``>>>`` is an arithmetic right shift, which
rounds toward minus infinity. ``clamp(v)`` limits v to the symmetric range -511..+511.

Ingress
~~~~~~~

Each rail of each sample becomes a 10-bit chip sample with two fraction bits,
``c = clamp(4*s - dc)``. In shared-reference mode ``dc`` is the programmed
``DC_OFFSET`` value of that rail. In tracking mode it is the DC loop's estimate, which
only learns while ``DC_CONTROL.MEASURE`` is set and holds its value otherwise, so
software measures DC with the transmitter off and then holds it through acquisition,
tracking and capture. The loop keeps ``E`` per rail with 12 fraction bits. On every valid
cycle while measuring, with ``m`` the sum of the four values ``4*s`` of that rail,
``E <= E + ((m << 10) - E) >>> DC_SHIFT``, and the estimate is ``(E + 2048) >>> 12``.
MEASURE cleared to set holds E, it is not reset. The DC loop learns while MEASURE is set in
either mode, and outside a run the ingress uses the DC source of the last committed mode.

A cycle with ``adc_valid`` low does not advance anything downstream. If it falls inside a
capture, that capture's sample-gap flag is set. A gap between the last beat of one capture
and the first beat of the next flags neither.

The ingress also keeps free-running statistics: the power (sum over every valid sample of
``I^2 + Q^2`` in converter units over ``2^STAT_WINDOW`` valid cycles, snapshotted at the
end of each window), the peak (largest ``|I|`` or ``|Q|`` in the same window), and the total
clip count.

Clip counting
~~~~~~~~~~~~~

A beat's clips count in the capture that owns the beat's first chip, or in the open capture for
a beat that makes no chip. A beat that makes no chip between a capture's last chip and the next
capture's first chip counts in no capture. A rail value counts as clipped once at the ingress when it is -128 or
+127 at the converter or the ingress clamp changes it, once more when the derotator's clamp
changes it, and once more for each resampler output whose clamp changes it. The counts of every
stage add into the capture's clip count in its record. ``CLIP_TOTAL`` is free-running and counts
the converter and ingress clips of every valid sample since reset, inside captures or not.

Carrier NCO and derotator
~~~~~~~~~~~~~~~~~~~~~~~~~

The NCO phase is 32 bits, a full turn being 2^32. On the beat that starts a run, lane l
(sample l) gets ``theta = CARRIER_PHASE + l*CARRIER_FREQ``, and every later valid beat adds
``4*CARRIER_FREQ`` to every lane. ``CARRIER_FREQ`` is the phase step per sample, so a
carrier offset of f Hz is removed by ``round(f / 1.44e9 * 2^32)``.

The sine table is a quarter wave of 1025 entries,
``T[k] = round(8192 * sin(pi/2 * k/1024))``, so ``T[1024] = 8192`` represents 1.0 exactly.
With ``idx = theta[31:20]``, ``q = idx[11:10]`` and ``a = idx[9:0]``:

.. list-table::
   :header-rows: 1

   * - q
     - sin
     - cos
   * - 0
     - T[a]
     - T[1024-a]
   * - 1
     - T[1024-a]
     - -T[a]
   * - 2
     - -T[a]
     - -T[1024-a]
   * - 3
     - -T[1024-a]
     - T[a]

The rotation is ``yi = clamp((xi*cos + xq*sin + 4096) >>> 13)`` and
``yq = clamp((xq*cos - xi*sin + 4096) >>> 13)``. At phase 0 this passes the sample through
unchanged. In tracking mode both table values are first scaled by about 1/sqrt(2),
``v' = (v*5793 + 4096) >>> 13``, because the PLL turns a signal at 45 degrees onto one rail,
where it would otherwise clip by up to 3 dB. The table is a generated constant table.

Resampler
~~~~~~~~~

The timing NCO holds ``T``, the next chip instant in samples counted from sample 0 of the
current beat, with 32 fraction bits. Its step ``S`` is ``TIMING_STEP`` (3 integer and 32
fraction bits), the chip period in samples, nominally 2.0. On the beat that starts a run
``T = TIMING_PHASE / 2^32``. During every valid beat, each instant with ``T < 4`` produces a
chip and adds S to T, and at the end of the beat 4 is subtracted. A chip's on-time value is
taken at T and its mid-chip value at ``T + (S >> 1)``, which may fall in the next beat.
With offsets up to +/-200 ppm a beat produces one to three chips. Steps from 1.5 up to, not
including, 8 samples are supported.

The value at an instant ``t = n + mu`` (n the global sample index, 0 <= mu < 1) comes from
a cubic Farrow filter with eight taps per branch, applied to each rail::

  mu16 = floor(mu * 2^16)
  v_b  = sum over k = 0..7 of C[b][k] * x[n-3+k]        (b = 0..3)
  a3 = v_3
  a2 = ((a3 * mu16) >>> 16) + v_2
  a1 = ((a2 * mu16) >>> 16) + v_1
  a0 = ((a1 * mu16) >>> 16) + v_0
  y  = clamp((a0 + 8192) >>> 14)

``C`` is a generated table of signed 16-bit coefficients with scale 2^14, designed for the
model's pulse (see the first-path study). Branch 0 is the unit impulse
``[0, 0, 0, 16384, 0, 0, 0, 0]``, so mu = 0 reproduces the input sample exactly. In
shared-reference mode with ``TIMING_STEP`` = 2.0 and ``TIMING_PHASE`` = 0, chip k takes
sample 2k as its on-time value and sample 2k+1 as its mid-chip value, bit for bit. With any
other phase or step the Farrow window of a run's first chips reaches back to samples that
arrived before the run start, and those chips take whatever samples the chain held then.
Bit-exact captures therefore use ``TIMING_PHASE`` = 0.

Acquisition
~~~~~~~~~~~

In tracking mode a run begins by searching for the code phase. Acquisition reads the ingress
beats, ahead of the derotator, so a carrier offset costs it only the phase turned within one
31-chip segment. It correlates slot 0's code, which must be defined for a tracking run. Samples
are numbered ``n = 4b + l`` from the run-start beat (b = 0) over valid beats only, and
``x[n]`` is the complex chip sample of the ingress. A chip slot u is the sample pair 2u, 2u+1.

The search is a sequence of dwells. Dwell d starts at slot ``u_d``, with ``u_0 = 32``. It is
active for ``31 * M`` slots, where M is ``ACQ_CONTROL.SEGMENTS`` (0 acts as 1), and is followed
by a gap of 32 slots, so ``u_{d+1} = u_d + 31*M + 32``. The replica is a sequential run of slot
0's chips from chip 0, consumed one chip per active slot. During a gap that leads into a search
dwell the replica advances by 16 chips, so the lanes move on by 32 half chips. During a gap that
leads into a verification dwell it advances by 32 chips, one a slot, so the held phase stays put.
If ``R_d`` is the code index of the replica's first chip in dwell d, then ``R_0 = 0`` and
``R_{d+1} = (R_d + 31*M + g_d) mod N``, with g_d = 16 when dwell d+1 is a search dwell and 32
when it is a verification dwell.

Lane h (0..31) of dwell d pairs replica chip k (k = 0 .. 31M-1) with sample
``2(u_d + k) + h``. It sums each segment of 31 chips coherently and adds the squared magnitudes
of the M segment sums::

  S[h][j] = sum over k = 31j .. 31j+30 of x[2(u_d + k) + h] * c[(R_d + k) mod N]
  E[h]    = sum over j = 0 .. M-1 of Re(S[h][j])^2 + Im(S[h][j])^2

Every value is an exact integer. E[h] is at most 7.6e9, so it takes 33 bits. Lane h tests the
half-chip phase ``p = (2 u_d + h - 2 R_d) mod 2N``, the hypothesis that code chip 0 begins at
every sample n with ``n mod 2N = p``.

The noise estimate Z has 8 fraction bits. Dwell 0 only sets ``Z = A_0 << 8``, where
``A_d = (E[0] + ... + E[31]) >> 5`` is the dwell's mean energy, and makes no decision. Every
later search dwell first compares and then updates
``Z <= Z + (((A_d << 8) - Z) >>> ACQ_COUNTS.NOISE_SHIFT)``. Verification dwells leave Z alone.
A lane detects when ``E[h] * 2^16 > ACQ_DETECT * Z``, with ``ACQ_DETECT`` an unsigned 8.8
factor, so the comparison is exact and needs no divider.

In a search dwell the detecting lane with the largest E[h] wins, the lowest h on a tie. Its phase
is held, and the following dwells are verification dwells on the same lane, whose phase the
verification gap leaves unchanged. Each dwell on the held phase that detects adds one to the run
count, the search dwell counting as the first. When the run count reaches
``ACQ_COUNTS.LOCK_COUNT`` (0 acts as 1) code lock is declared with phase p. A verification
dwell that misses clears the run count and returns to the search, whose next dwell tests the 32
phases after those of the dwell that detected. The phases therefore advance by 32 half chips a
search dwell and wrap modulo 2N, so ``ceil(2N/32)`` search dwells sweep the whole period.

Note that each lane is compared with the mean energy of its own dwell, and a dwell sees 31-chip
segments rather than whole periods. A strong signal can therefore pass detection and every
verification dwell at a phase where the code partly matches a shifted copy of itself, and lock
is then declared at that phase, also on a full m-sequence. With the reset values and no noise
this happens at 2 of the 82 half-chip delays of a degree-6 m-sequence cut to 41 chips, at 20 of
the 126 of the 63-chip m-sequence and at none of 102 delays of the 255-chip one. A higher
``ACQ_DETECT`` makes such locks rarer, at a cost in sensitivity at low SNR.

Lock takes effect a few tens of cycles after the deciding dwell, once the phase has been reduced
and the bit threshold is ready. ACQ_STATUS shows the locked state, ACQ_PHASE the phase p and
``STATUS.CODE_LOCK`` the lock from the same cycle on, so a read of any of them that sees the lock
is followed by reads that see all three. Until then ACQ_STATUS keeps the state and run count it
had before the deciding dwell.

At lock the acquired phase is handed to the resampler as an alignment: the half-sample bit is
``p mod 2`` and the bin delta is ``(N - floor(p/2)) mod N``. From then on every chip instant
lies ``p mod 2`` samples later than the timing NCO alone would put it, and every chip's bin is
increased by the delta modulo N. In tracking mode with ``TIMING_PHASE`` = 0 this makes a
chip's bin ``(m + D) mod N``, where m is the code chip it sits on to within half a chip. The
acquisition measures p and the resampler numbers chips from the same run-start beat, so the
latency between the two does not enter. The alignment counts two samples a chip, so a tracking
run must use ``TIMING_STEP`` = 2.0 and leave the rate to the DLL, and a commit of tracking mode
with another step is refused (see Configuration and commit). With another step the chip
grid has moved away from the sample grid by the time lock is declared (0.8 chip at 40 ppm
after 21,000 chips).

In lock the acquisition stops dwelling and counts losses. For every code period the tracking
loops report the prompt power ``Q = Re(P1)^2 + Im(P1)^2`` of the period's prompt sum P1 (see
Tracking loops). A period misses when ``Q * 31 * M * 2^16 <= ACQ_BIT * Z * N``, which scales the
bit threshold from a segment of 31 chips to N chips. Note that P1 is taken after the
derotator, whose tracking-mode scaling by about 1/sqrt(2) halves the prompt power against the
acquisition's energies, and ``ACQ_BIT`` must allow for that. A hit clears the miss count. When
``ACQ_COUNTS.LOSS_COUNT`` (0 acts as 1) consecutive periods miss, lock is lost. The acquisition
then waits for the next run start, and Z keeps its last value until then.

The bit threshold and the loss count must suit the code length, because the prompt power of a
period grows with N while Z does not. At -5 dB SNR per chip with the reset values, a 15-chip
code misses about two periods in three and loses lock within a few periods of pull-in. The
settings below hold lock at -5 dB. With each of them the lock study found both a false loss
within 65,536 periods and a lock still held 4,096 chips after the transmitter stops less likely
than 0.1%. Codes under 127 chips were pulled in with the FLL off, because at those lengths its
discriminator is mostly noise, and with the integral shifts that the loops' update latency asks
for (see Tracking loops).

.. list-table::
   :header-rows: 1

   * - N
     - ``ACQ_BIT``
     - ``LOSS_COUNT``
   * - 15 to 30
     - 0x0030 (0.1875)
     - 4
   * - 31 to 126
     - 0x0030 (0.1875)
     - 2
   * - 127 to 1024
     - 0x0200 (2.0, the reset value)
     - 3

A run start, an abort and reset return acquisition to its idle state, and a run start in
tracking mode begins a new search with dwell 0. In shared-reference mode acquisition stays
idle.

A trial of the cold-acquisition test locks in time when lock is declared within
``2 * ceil(2N/32) + 2 * LOCK_COUNT + 1`` dwells of the run start, and it locks correctly when
the acquired phase is within one half chip of the true one, modulo 2N. SNR per chip is
``A^2 / sigma^2``, where A is the magnitude of the received pulse at the chip's on-time instant
and sigma^2 is the complex noise variance ``E|n|^2`` of one converter sample.

Tracking loops
~~~~~~~~~~~~~~

Once the code phase is acquired, a second-order PLL steers the derotator and a second-order DLL
steers the resampler's timing NCO. The loops read the resampler's chip stream ahead of the
elastic buffer, so slips never reach them, and they only use chips numbered after the run's
alignment. Chip k of the stream has an on-time value ``o[k]``, a mid-chip value ``m[k]`` half a
chip later and a code phase ``(bin - D) mod N``. The first period starts at the first aligned
chip of code phase 0, and a period is the N chips from there. Its three finger sums are::

  P1 = sum of o[k] * c[phase(k)]            prompt
  E1 = sum of m[k-1] * c[phase(k)]          early, the previous chip's mid-chip value
  L1 = sum of m[k] * c[phase(k)]            late

with c slot 0's code. For the first chip of the first period, ``m[k-1]`` is the mid-chip value
of the chip before it in the stream. The update sums P, E and L add ``2^U`` periods, where U is
``TRACK_CONTROL.LOG2_PERIODS`` (values above 7 act as 7). Every sum is exact, 28 bits per rail.

Before the CORDIC the three vectors of an update share one shift: ``s`` is the smallest value
at which every rail of P, E and L shifted right arithmetically by s lies in -16384..16383, and
each rail is taken as ``v >>> s``. The frequency loop uses P1 on its own, with its own shift by
the same rule.

The CORDIC works in vectoring mode on a vector (x, y) of 16-bit signed values. If x < 0 the vector
is turned by half a turn, ``(x, y) <- (-x, -y)`` and ``z = 32768``, otherwise ``z = 0``. With
``X = x << 4`` and ``Y = y << 4``, for i = 0 .. 15: if ``Y >= 0`` then
``X, Y, z <- X + (Y >>> i), Y - (X >>> i), z + A[i]``, otherwise
``X, Y, z <- X - (Y >>> i), Y + (X >>> i), z - A[i]``, all at once. ``A[i]`` is
``round(atan(2^-i) * 65536 / (2 pi))``. The angle is ``z mod 2^16``, read as a signed 16-bit
value in units of 1/65,536 turn, and the magnitude is ``X >> 4``, which carries the CORDIC gain
of about 1.6468.

Discriminators, each computed once per update (the FLL once per period):

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - loop
     - discriminator
   * - FLL
     - ``df = wrap16(angle(P1_n) - angle(P1_{n-1}))``, the angle of the cross product of
       successive prompts. It is unambiguous for carrier offsets up to 1/(2T), T being one
       period.
   * - PLL
     - ``dp = angle(P)``.
   * - DLL
     - ``dd = sat16(((|L| - |E|) << 14) >>> q)``, where q is the position of the leading one
       of ``|P|`` (``floor(log2 |P|)``, and dd = 0 when ``|P|`` is 0). A positive dd means the
       chip instants are early.

``sat16`` limits to -32768..32767. The loop filters act at once on each discriminator.
``L2`` is ``ceil(log2(2N))``:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - loop
     - update
   * - FLL
     - ``F <- F + ((df << 16) >>> (L2 + FLL_GAIN.SHIFT))``
   * - PLL
     - ``F <- F + ((dp << 16) >>> PLL_GAINS.INTEGRAL)``, and the carrier phase gets
       ``(dp << 16) >>> PLL_GAINS.PROPORTIONAL`` once.
   * - DLL
     - ``R <- R + ((dd << 16) >>> DLL_GAINS.INTEGRAL)``, and the timing phase gets
       ``(dd << 16) >>> DLL_GAINS.PROPORTIONAL`` once.

F is the frequency correction in ``CARRIER_FREQ`` units, added to the programmed frequency, and
R the rate correction in units of 2^-32 sample per chip, added to ``TIMING_STEP``. Both are
32-bit two's complement and wrap. A phase correction is added once to the derotator's phase
(in ``CARRIER_PHASE`` units) or to the timing NCO's next instant (in units of 2^-32 sample).
Every loop output leaves with a single update that carries F (or R) and the phase correction
together.

The gains are shifts, so software chooses them for the code length and the update interval.
The finger sums see the error in the middle of their block while a correction lands at its end,
and a second-order loop of proportional gain k1 and integral gain k2 per update is then stable
only when ``k2 < 2 * k1``. For the PLL ``k1 = 2^-PROPORTIONAL`` and
``k2 = 2N * 2^U * 2^-INTEGRAL``, so INTEGRAL must exceed ``PROPORTIONAL + L2 + U - 1`` with
margin. For example, at N = 255 and U = 0 the settings PROPORTIONAL = 2 and INTEGRAL = 12
give k1 = 1/4 and k2 = 1/8. The DLL follows the same rule with its discriminator's slope.

The rule assumes that a correction lands soon after its block ends. In the block a PLL or DLL
correction lands 62 to 68 converter beats after the beat that holds the block's last chip (26
through the sample chain and 36 to 42 in the loops, while the replica does not stall). That is
small against a block of N = 255 chips (128 beats) but not against short codes, where INTEGRAL
must be larger than the rule gives. At N = 15 and U = 3 (a block of 60 beats) the largest k2
that settles well falls from 0.44 with no delay to 0.12 at 68 beats, so INTEGRAL = 12 is needed
where the rule gives 10.
The reset values (U = 1 with the FLL on and an FLL shift of 1, PLL shifts 1 and 14, DLL shifts
1 and 13) were chosen for N = 255 with the model's six-path channel at +/-40 ppm and
+/-250 kHz, where they lock in about 50 periods. The
FLL hands over to the PLL at ``|df| <= CARRIER`` per period, which is ``2^U * CARRIER`` per
update, so U must keep that well under an eighth of a turn (8192). A prompt sum of exactly zero
gives the CORDIC angle 18,182 (the sum of the A[i]), which the PLL and FLL take as an error.

Pull-in runs in stages. With ``TRACK_CONTROL.FLL`` set the FLL runs first, once per period,
until ``|df|`` has stayed at or below ``LOCK_THRESHOLD.CARRIER`` for 4 consecutive periods. The
PLL and DLL then run, once per update, and the first update block starts with the first period
after the FLL stage ends (or with the first period when the FLL is off). Carrier lock is set
after 4 consecutive updates with ``|dp| <= LOCK_THRESHOLD.CARRIER`` and cleared after 4
consecutive updates above it. Code lock is set after 4 consecutive updates with
``|dd| <= LOCK_THRESHOLD.CODE`` and cleared likewise. The run moves from PULL_IN to RUN when
both are set. The PLL and DLL keep running through every capture, and the FLL does not run again
in the run.

The prompt power of every period, ``Re(P1)^2 + Im(P1)^2``, goes to acquisition for its loss
count from the first period on. A run start clears F, R, the finger sums and the lock flags, and
the loops send one update with zero corrections so that the derotator and the timing NCO run
on their programmed words. In shared-reference mode the loops stay off and send nothing.

Chip numbering and captures
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Chips are numbered from 0 at the run start. A chip's bin is ``(k + D) mod N``, where D is
0 in shared-reference mode and ``BIN_OFFSET`` in tracking mode. A period starts at bin 0.
A capture always starts at bin 0 and takes its configuration, its tag and its timestamp
there. It ends after P periods, or at the end of the current period when control asks it
to end (lock lost), and the next capture, if the run continues, starts on the very next
chip. The capture timestamp is the time of its first chip's on-time instant at the
converter port: the time of the beat's sample 0 plus ``floor(32 * t)``, where t is the
instant within the beat in samples. A ``TIME_LO`` read returns the count of the cycle after its
AR handshake, and a beat's time is the count of the cycle in which it is on ``adc_data``.

Missed periods
~~~~~~~~~~~~~~

In tracking mode every period that acquisition tests against the bit threshold in lock is a
decided period (see Acquisition). The tests start with the first prompt after code lock and stop
after the period that declares a loss, which is the last one decided. A decided period belongs
to the capture that holds its last chip, the chip of code phase N-1, whose bin is
``(D - 1) mod N``. Each period of a capture holds exactly one such chip, so a capture of P periods
owns at most P decided periods. With D = 0 they are its own periods. With D > 0 the tracking
period that straddles the capture's start belongs to it, and the one that straddles its end
belongs to the capture after it. A period whose last chip lies in no capture that took a context
belongs to no record. That covers PULL_IN, a dropped capture, and the chips between the end of a
capture that a loss closed and the next run.

The record of a capture carries two results of its own decided periods:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - value
   * - missed periods (beat 0, bits 95:81)
     - the number of them that missed, saturating at 32,767
   * - flag 8 (beat 0, bit 104)
     - set when the last of them missed, so the capture closed during a run of misses that may
       go on into the next capture

A capture with no decided period has a count of 0 and flag 8 clear, and so has every capture
in shared-reference mode. For example, with D = 0, P = 4 and ``LOSS_COUNT`` = 5, let periods 3
and 4 of one capture and periods 1 and 2 of the next miss and all others hit. The first record
has a count of 2 and flag 8 set, the second a count of 2 and flag 8 clear, and no loss is
declared.

The period that declares a loss counts as a miss of the capture that holds its last chip. The
open capture then ends at its next period boundary with the lock-lost flag (see Capture
sequencer). It normally owns the losing period and so carries flag 8 as well, but the periods it
completes after the loss are not decided. A capture discarded by ABORT has no record. A run
start, including the restart after a loss or a run-level commit, begins a new search, and no
period is decided again before the new lock. Every decision of a capture reaches its record,
whatever the readout's timing.

Elastic buffer and slips
~~~~~~~~~~~~~~~~~~~~~~~~

The elastic buffer sits between the chip numberer and the accumulator. It takes the chips of
accepted captures, up to three a cycle, and hands the accumulator up to two consecutive chips
a cycle. Chips outside a capture never enter it, and between captures it keeps draining. It
has 39 entries: 32 for chips, six held back for the chips of one cycle that are not yet
counted, and one spare entry for a capture end. It admits or slips whole slip units, which
are the bin pairs {2i, 2i+1} and, for odd N, the single bin N-1.

A chip goes through the buffer in fixed steps, counted from the cycle c in which the
numberer offers it:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - step
   * - c
     - offered, together with up to two further chips of the same cycle
   * - c + 1
     - its unit is judged, admitted or slipped
   * - c + 2
     - the admitted chip or a spare end entry is written, a slipped unit is logged, and marks
       move
   * - c + 3
     - earliest cycle in which it leaves. It appears on the accumulator port one cycle
       after it leaves.

In every cycle the oldest held chip leaves, and the next oldest leaves with it when it lies in
different storage (even bank, odd bank or wrap register). A chip counts as held from the
cycle after it is written until the cycle in which it leaves, that one included.

The free count F(j) is 39 less the held entries at the start of cycle j, and less one more
while the youngest written chip is the first chip of an admitted pair whose second chip is
not yet written. In cycle j the units offered in cycle j - 1 are judged against F(j). That
count does not yet include the units judged in cycle j - 1, which are written during cycle j,
and that is why six entries are held back for them. Take the kept units that start in cycle
j - 1 in lane order. The unit that starts in lane i is admitted when

  F(j) - 7 >= the sum of the sizes of the units that start in lanes 0 to i of that cycle

and slipped otherwise. A unit's own size counts in the sum, and so does the size of an
earlier unit of the cycle that slipped, so once a unit slips, every later unit that starts in
the same cycle slips too. The second chip of a pair that arrives in the next cycle follows
its first chip. For example, with F(j) = 10 and a cycle that offers a pair in lanes 0 and 1
and the first chip of the next pair in lane 2, the first pair needs 2 and is admitted, and the
second pair needs 4, more than 3, so it slips whole, its second chip in the next cycle too.

With these counts a unit slips when the held chips, less those of the cycle before, and the
units ahead of it in its cycle would pass 32, so the buffer absorbs the same drift as 32
entries with an exact count. In shared-reference mode with ``TIMING_STEP`` = 2.0 the buffer
never slips.

A slipped unit is counted in the capture that owns its period and logged (``SLIP_LAST``
holds the period within the capture and the bin of the unit's first chip). Its period-start
and capture-start marks move to the next admitted chip of the capture. A capture-end mark on
a slipped unit moves, in the unit's write cycle c + 2, to the last chip of the capture
written in that cycle. When no chip of the capture is written in that cycle, it moves to the
capture's youngest held chip if that chip does not leave in the same cycle. Otherwise the
spare entry is written with the end chip's bin and tag, zero on-time and mid-chip values and
the end mark, so a capture always ends. It carries the capture-start and period-start marks
too when they have not yet found an admitted chip, and it adds nothing to the accumulator.

Accumulation
~~~~~~~~~~~~

Every bin starts a capture at zero. Each chip adds its on-time value to ``B[bin]`` and its
mid-chip value to ``Bm[bin]``, as 26-bit signed integers per rail. Because every chip
sample lies in -511..+511, 65,536 periods cannot overflow, and nothing is rounded or
saturated.

Correlation
~~~~~~~~~~~

Code chips take the values +1, -1 and 0. For a code c of period N the on-time tap t and
the mid-chip tap t + 1/2, for t = 0..N-1, are::

  R[t] = sum over m = 0..N-1 of B[(t+m) mod N] * c[m]
  M[t] = sum over m = 0..N-1 of Bm[(t+m) mod N] * c[m]

Both are 36-bit signed. With floor removal enabled for the code's slot, let S be the sum of
the code's N chips. When S is +1 or -1 the taps leave as ``R[t] + S * sum(B)`` and
``M[t] + S * sum(Bm)``. For an m-sequence this equals (N+1) times the channel tap, so a
single path leaves every other tap exactly zero. When S is neither, the taps leave
unchanged and the record's floor-not-applied flag is set. Floor-removed taps stay inside 36
bits.

Compression
~~~~~~~~~~~

Each code's taps are written in the capture's format and tap spacing. In chip spacing
(``TAP_SPACING`` = 0) a code has N taps, tap t being R[t]. In half-chip spacing (1) it has 2N
taps in tap order, tap 2t being R[t] and tap 2t+1 being M[t], so a record shows the CIR at
every half chip. Floor removal applies to both kinds of tap as given under Correlation.
``rne(v / 2^e)`` rounds to the nearest integer with ties to even.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - format
     - value of a tap
   * - raw (0)
     - I and Q as 36-bit two's complement.
   * - per-tap float (1)
     - The exponent e is the smallest value in 0..31 at which ``rne(I / 2^e)`` and
       ``rne(Q / 2^e)`` both fit in 13-bit signed (-4096..4095). Each mantissa is
       ``rne(v / 2^e)``, rounded once. The decoded value is m * 2^e and lies within half
       an ulp (2^(e-1)) of the tap.
   * - block float (2)
     - One exponent for each block of 16 taps (16g..16g+15 of a code, counted in the tap
       order of the spacing, a last partial block counting only its taps), chosen by the
       same rule over all its values. In half-chip spacing a block holds eight on-time and
       eight mid-chip taps, and the last block of a code holds 2N mod 16 taps when that is
       not zero (14 at N = 15, 31 and 127, and 2 at N = 17).

The exponent is always chosen from the unrounded values. Rounding first and renormalizing
on a carry would round twice, for example I = 16382, Q = 21, where the carry moves e from
2 to 3 and a twice-rounded Q decodes to 16.

Statistics are gathered per code on the on-time taps alone, in both spacings, as they leave
the correlator, so a capture gives the same noise mean, peak and first-path answer in either
spacing. They are the tap power ``p[t] = I^2 + Q^2``, the noise mean
``(sum of p[t] for t = NOISE_START .. NOISE_START + 2^NOISE_LOG2 - 1, stopping at N-1) >> NOISE_LOG2``,
and the peak ``max p[t]``. The header carries both as IEEE 754 single precision rounded
toward zero: 0 stays 0, otherwise the exponent is 127 + floor(log2 v) and the mantissa is
the 23 bits below the leading one.

First path
~~~~~~~~~~

The first-path estimator answers every code of every capture with a time of arrival in
1/64 chip, ``TOA = capture timestamp + 64 * tap + fraction``. It works on the half-chip CIR
(the on-time and mid-chip taps interleaved) and follows the algorithm of the first-path
study exactly, with its tables, its fixed-point normalization and its bisection to 1/64
chip. ``FP_CONTROL`` gives the threshold factor F (unsigned 8.8, times the code's noise mean
from the statistics above) and the search-back window W in chips, values above 64 acting as
64. The settings and the capture timestamp are taken at a code's first tap.

The CIR is circular, so tap t and tap t + N are the same tap, and every tap index of the
algorithm is taken modulo 2N on the half-chip CIR. A search-back window longer than the code
therefore wraps round the CIR and meets taps again, and the earliest position in the window
still wins. For example, with N = 31 and W = 32 the window starts 64 half-chips before the
strongest tap, which on the 62 half-chip taps is the tap two half-chips before it, and runs
once round the whole CIR to end there again.

A code is answered as not computed (TOA word 0, flag 6 set in the header) in three cases:

* its noise mean has not arrived 255 cycles after its last tap,
* a path amplitude, after normalization, falls outside the 18-bit signed range,
* it finds no room in the estimator.

The estimator holds the taps of up to four codes in snapshots and answers codes in code order. A
code is refused for want of room exactly when, as its first tap pair leaves the estimator's
8-stage intake (8 cycles after the port), no snapshot is free or at least two snapshots are held
by codes of earlier captures. A snapshot is held from its code's first tap until the search back
has read it, which comes before the code's answer leaves, and a refused code holds none. The
codes of the current capture are those that arrived since the last tap pair with
``capture_last``. Seen at the ports, a refused code therefore always found, at its first tap,
the answers of at least two codes of earlier captures, or of four codes in all, not yet left,
while a code that finds fewer answers outstanding is always given room. The later codes of a
capture can wait behind the earlier ones of the same capture, while codes of other captures keep
the estimator to two codes. For example, a capture of K = 4 at N = 15 whose first tap
finds no earlier answer outstanding has all four codes answered, although they leave the
correlator only eight cycles apart. Locating both paths of a two-path code takes at least 130
micro-ops on the estimator's one multiplier array, which issues one a cycle, and a lone two-path
code with a 64-chip window and its noise mean 64 cycles late is answered at most 555 cycles
after its last tap for N up to 17, 501 cycles up to N = 23 and 447 cycles from N = 24. Every
code is answered at the gap-free limit for N of 129 and more, and back to back at the
correlator's rate for N of 200 and more, both with an unstalled tap stream. Raw output in
half-chip spacing stalls the tap stream by design, so these two figures do not hold for it. A
holding-bank stall
that brings the codes of two captures closer together can leave a code without room under the
rule above. Below N = 129 the gap-free limit leaves N cycles a code, fewer than a two-path code
needs, so some codes are refused there. A refused code is never given a wrong TOA. When captures
come one trigger at a time, the estimator is idle when each arrives, so every code of every
capture is answered whatever K, P and N are.

A computed code of a one-code capture is answered at most 1,200 cycles after its last tap,
which happens when it arrives while another code of an earlier capture is a two-path code still
in the estimator. The older code has the array and the search back first, so the bound is the
64-cycle noise wait plus two lone latencies (64 + 2 x 555 = 1,174 cycles). A later code of a
capture can also wait for the earlier codes of its own capture. A code is given room only while
at most one snapshot is held by codes of earlier captures, and there are four snapshots, so at
most min(K + 1, 4) codes, the capture's last code included, take the array before that code's
answer leaves. The last answer of a capture of K codes therefore comes at most
64 + 555 x min(K + 1, 4) cycles after the capture's last tap, which is 1,729 cycles for K = 2
and 2,284 for K = 3 and 4. A capture of K codes at the gap-free limit lasts K times as long, so
fewer records wait behind it. Because answers leave in code order, the answers of later codes
wait as well. The readout keeps the headers of records that wait for answers apart from their
payload (see Records and the ring), so a late answer delays only the publication of records and
never holds the correlator. The readout also gives a code up when too many records wait (see
Waiting for first-path answers), and it then carries flag 6 and TOA word 0 like a refused code.

A code with no path over the threshold before its strongest one gets the strongest path's
TOA. A header-only stub carries flag 6, since it holds no TOA.

Records and the ring
--------------------

Records are written into a ring of ``RING_COUNT`` slots of ``RING_STRIDE`` bytes from
``RING_BASE``. Slot i starts at ``RING_BASE + i * RING_STRIDE``. A record is a header of
2 + K beats at the slot start followed by the payload, code after code. Beats are 16
bytes, little-endian (byte 0 holds bits 7:0). In the table below T is the number of taps of a
code, N in chip spacing and 2N in half-chip spacing, and tap i is the i-th tap in the tap order
given under Compression.

.. list-table:: Payload beats per code
   :header-rows: 1

   * - format
     - beats
     - packing
   * - raw
     - 9 * ceil(T/16)
     - 16 taps in 9 beats. Tap i of a group is at bits [72i+35:72i] (I) and [72i+71:72i+36]
       (Q) of the group's 1152 bits. The last group is padded with zeros.
   * - per-tap float
     - ceil(T/4)
     - Four taps a beat. Tap 4j+i is word i (bits [32i+31:32i]) of beat j, laid out as
       mI in bits 12:0, mQ in 25:13, e in 30:26, bit 31 zero. The last beat is padded with
       zeros.
   * - block float
     - 4 * ceil(T/16)
     - 16 taps in 4 beats. Tap i is at bits [26i+12:26i] (mI) and [26i+25:26i+13] (mQ) of
       the group's 512 bits, the exponent at bits [420:416], the rest zero.

A record therefore takes ``16 * (2 + K + K * beats)`` bytes, and ``RING_STRIDE`` must be at
least that and a multiple of 16. For example, a per-tap float record of N = 255 and K = 1 takes
1,072 bytes in chip spacing and 2,096 bytes in half-chip spacing, and a raw record of N = 1023
and K = 4 takes 36,960 and 73,824 bytes.

.. list-table:: Header
   :header-rows: 1
   :widths: 12 18 70

   * - beat
     - bits
     - field
   * - 0
     - 31:0
     - sequence number of the capture (counts every capture started, dropped ones too,
       from 0 after reset)
   * - 0
     - 42:32
     - N
   * - 0
     - 50:48
     - K
   * - 0
     - 53:52
     - format
   * - 0
     - 56
     - mode
   * - 0
     - 57
     - tap spacing: 0 chip, 1 half chip
   * - 0
     - 58
     - kind: 0 periodic, 1 scrambled (see Scrambled captures)
   * - 0
     - 59
     - match flag of a scrambled capture, 0 in a periodic record
   * - 0
     - 80:64
     - periods done (1..65,536)
   * - 0
     - 95:81
     - missed periods of this capture (saturating at 32,767, see Missed periods)
   * - 0
     - 103:96
     - flags: 0 lock lost, 1 sample gap, 2 slips, 3 captures dropped, 4 records
       discarded, 5 bus error, 6 TOA not computed, 7 floor not applied. Flags 3 and 4 are set
       when the header's counts of dropped captures and of discarded records are non-zero
   * - 0
     - 104
     - flag 8, the capture closed during a run of missed periods (see Missed periods)
   * - 0
     - 111:105
     - keystream bit of a scrambled capture's chip 0, 0 in a periodic record
   * - 0
     - 127:112
     - captures dropped since the previous record (saturating)
   * - 1
     - 63:0
     - capture timestamp, 1/64 chip
   * - 1
     - 79:64
     - slips in this capture (saturating)
   * - 1
     - 95:80
     - records discarded since the previous record (saturating)
   * - 1
     - 127:96
     - clip count of this capture (saturating)
   * - 2 + k
     - 63:0
     - TOA of code k, 1/64 chip (0 when not computed)
   * - 2 + k
     - 95:64
     - noise mean of code k, float32
   * - 2 + k
     - 127:96
     - peak tap power of code k, float32

The readout writes the payload first and the header last. It publishes records strictly in
order: ``RING_PRODUCER`` moves past a record, and ``IRQ_STATUS.RECORD`` is set, only after
every B response of that record and of all earlier records has returned. Software owns
``RING_CONSUMER`` and advances it past the records it has read. The ring is full when the
next slot to allocate is the one before ``RING_CONSUMER``, so it holds at most
``RING_COUNT - 1`` records. With ``RING_COUNT`` 0 every record is discarded.
``RING_CONSUMER`` must be below ``RING_COUNT``.

The readout decides when a record's first payload beat arrives whether a slot is free. If the
ring is full the whole record is discarded, never written in part, counted in the next record's
header and in ``RECORDS_DISCARDED``, and ``IRQ_STATUS.DISCARD`` is set. A record larger than
the stride in force is discarded in the same way. The commit and RING_INIT checks keep every
committed record within the stride, so this happens only to a run on the reset configuration,
which no commit has checked, after a RING_INIT to a stride below its 2,352 bytes. A consumer
write that frees a slot is seen by the next record's decision. A slot is held from that beat
until software frees it after the record is published, which includes the wait for its
first-path answers, so a ring of a few slots can discard records even when software keeps up
with the captures. For example, at N = 31, P = 8 a ring of 4 slots keeps about half the
records. A ring should hold at least as many slots as captures finish, at the shortest captures
of the run, in 1,600 cycles for K = 1, 2,200 for K = 2 and 2,700 for K = 3 or 4. These cover
the last first-path answer of a capture (1,174, 1,729 and 2,284 cycles after its last tap, see
First path) and 400 cycles for the header's build, one refusal of W, the B response and
publication. At N = 15, P = 2 that is 107 slots, and at N = 15, K = 4, P = 8 it is 45. A ring
sized for long captures discards records after a change of P to shorter ones. For example, a
ring of 16 slots that suits P = 200 at N = 15 keeps only about 16 of every 89 records once
P = 2, because each record holds its slot for about 1,230 cycles while it waits for its
answers.

If a payload burst returns SLVERR or DECERR, the record becomes a header-only stub: its
header, with flag 5 set, no payload promised and the TOA and statistics words zero, is
written only after every earlier B response of that record has returned, so the stub can
never be overtaken by the original header. It is published in its turn with
``IRQ_STATUS.RECORD`` and ``IRQ_STATUS.BUS_ERROR``. If a header write fails, the ring halts:
``STATUS.RING_HALTED`` and ``IRQ_STATUS.FATAL`` are set, nothing more is published, and every
later record, including one whose header was already written, is discarded and counted until
software writes ``CTRL.RING_INIT``. The record whose header write failed is neither published
nor counted as discarded. Only the first failure raises FATAL. A record that is never published
hands its counts of dropped captures and discarded records on to the next published header,
and a discarded record counts itself there too.

``CTRL.RING_INIT`` loads ``RING_BASE``, ``RING_STRIDE`` and ``RING_COUNT``, sets producer and
consumer to 0 and clears the halt. It is refused with SLVERR while a record is in flight
(``STATUS.READOUT_BUSY``). A record is in flight from the end of its capture until it is
published, or, when it is discarded at the ring, until its last payload beat has reached the
readout. A record that waits for its first-path answers is in flight, and a capture discarded
at the ring is not once its beats have passed, even while its answers are still to come.

Waiting for first-path answers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The payload of a record is written as its beats arrive, and only the header waits for the
first-path answers of the record's codes. From its first payload beat until its header has been
built, every capture holds one of 128 wait entries of the readout, and so does a capture that
was discarded at the ring, because its answers still come and must be matched. The first beat
of a capture waits while all 128 are held. Answers are matched to captures by order, one per
code in capture and code order, and never by tag.

When 120 or more captures are held and the oldest of them has had its last payload beat but
still misses answers, that capture is given up. Its codes that have no answer yet are reported
as not computed (TOA word 0, flag 6 set), its codes answered before keep their TOA, and its
record goes on to its header and publication in turn. The answers of the given-up codes, which
still come later, are dropped, and they change nothing whatever tag they carry by then. For
example, if the estimator holds the answer of capture 0 while captures 1 to 159 arrive one every
15 cycles, the first beat of capture 119 makes 120 held and capture 0 is given up, capture 120
gives up capture 1, and so on. Captures 0 to 40 are published with flag 6, and captures 41 to
159 with their answers once the held answer comes.

A capture is held for at most about 1,220 cycles when the estimator keeps up with its own
limits (8 cycles of correlation at N = 15, the 1,200 cycles of the latest answer, and the
header). At N = 15, K = 1, P = 2, the shortest captures at the gap-free limit, that is 83
captures. With more codes the last answer can come later (see First path), but the captures
last K times as long, so at most about 60 captures are held (K = 2 at N = 15, with captures of
30 cycles and answers up to 1,729 cycles late). No code is therefore given up at or below the
gap-free limit. Give-up is there for answers that come later than that, and it keeps a late
answer from ever holding the tap stream. Note that captures faster than the gap-free limit are
dropped at the accumulator whatever the readout does.

Once the ring has halted after a failed header write, no header will be written, so every
record that waits is given up as soon as its last beat is in. The readout is then idle once
the payload B responses of those records are back, and software can write ``CTRL.RING_INIT``
without waiting for their answers. The late answers are dropped as above and never reach the
records of the new ring.

Gap-free capture
~~~~~~~~~~~~~~~~

Capture has no gaps, so no period is dropped, whenever all of the following hold:

* ``P >= P_min``. In chip spacing ``P_min`` is the correlator bound ``2 * K * ceil(N/128)``. In
  half-chip spacing it is the larger of the correlator bound and the bus bound
  ``ceil(5 * B / (2 * N))``. Here ``B = 2 + K + K * beats`` is the number of beats of the
  record in its format and tap spacing (see Records and the ring).
* ``wready`` is high in at least ``ceil(256 * f)`` cycles of every window of 256 consecutive
  cycles, where ``f = B / (P_min * N / 2)``.
* Every B response returns within 64 cycles of its burst's last W beat.
* Software keeps at least one slot free.
* Where a record has one code and at most 11 beats, ``RING_STRIDE`` is not a multiple of
  512 bytes, or no header crosses a 4 KB boundary. Those are the one-code records in per-tap
  and block float at N up to 32 in chip spacing and up to 16 in half-chip spacing.

A capture at the limit lasts ``P_min * N / 2`` cycles and leaves one record, so f is the share
of cycles the W channel must take on average. For example, raw output at N = 127, K = 1 in chip
spacing needs 75 beats in 127 cycles (f = 0.59), and raw at N = 15, K = 1 needs 12 beats in 15
cycles (f = 0.8). The correlator spends ``ceil(N/2) * ceil(N/128)`` cycles on each code. Where f
comes out above 1, no bus can carry the records and nothing is guaranteed at that P. In chip
spacing that is raw output at N = 17 to 20 with K = 1 and N = 17 to 19 with K = 2 to 4.

In half-chip spacing the bus bound keeps f at or below 0.8, the share that raw output at N = 15
asks for in chip spacing. Raw output is bus-bound there up to N = 128 for every K. Its
compressor takes four taps a cycle but packs 16 taps into 9 beats, which would need 2.25 beats
a cycle, so it holds the taps back, the holding bank fills and the correlator slows to the bus.
The float formats take one beat a cycle and keep the chip-spacing limit, except block float at
N = 17 and 18 with K = 1 and at N = 17 with K = 2 and 3, where the bus bound is one period
above the correlator bound.
The table gives ``P_min`` and f. The per-tap and block float formats take the same number of
beats at these N, so one column serves both.

.. list-table:: Gap-free limit, P_min and f
   :header-rows: 1

   * - N
     - K
     - raw, chip
     - float, chip
     - raw, half chip
     - float, half chip
   * - 15
     - 1
     - 2, 0.80
     - 2, 0.47
     - 4, 0.70
     - 2, 0.73
   * - 15
     - 4
     - 8, 0.70
     - 8, 0.37
     - 13, 0.80
     - 8, 0.63
   * - 31
     - 1
     - 2, 0.68
     - 2, 0.35
     - 4, 0.63
     - 2, 0.61
   * - 31
     - 4
     - 8, 0.63
     - 8, 0.31
     - 13, 0.74
     - 8, 0.56
   * - 127
     - 1
     - 2, 0.59
     - 2, 0.28
     - 3, 0.77
     - 2, 0.53
   * - 127
     - 4
     - 8, 0.58
     - 8, 0.26
     - 12, 0.76
     - 8, 0.52
   * - 255
     - 1
     - 4, 0.29
     - 4, 0.13
     - 4, 0.57
     - 4, 0.26
   * - 255
     - 4
     - 16, 0.29
     - 16, 0.13
     - 16, 0.57
     - 16, 0.25
   * - 1023
     - 1
     - 16, 0.07
     - 16, 0.03
     - 16, 0.14
     - 16, 0.06
   * - 1023
     - 4
     - 64, 0.07
     - 64, 0.03
     - 64, 0.14
     - 64, 0.06

A change of ``TAP_SPACING`` during a run takes effect at the next capture start with no gap when
P meets the limit of both spacings, wready meets the larger of the two values of f, and the
stride in force already holds the half-chip record. The commit of half-chip spacing is refused
otherwise, and during a run at the limit a record is always in flight, so the stride cannot be
enlarged there without stopping the run.

The window is what gives the readout its margin. The rule allows W to be refused for at most
``(1 - f) * 256`` cycles in one stretch, and in that time at most ``f * (1 - f) * 256`` beats,
never more than 64, reach the readout, whose payload FIFO holds 64 beats, when the beats come
at the average rate. The same average over a window of 1,024 cycles would allow a refusal of
205 cycles at N = 15, in which 164 beats arrive, and captures are then dropped. Beats can also
come faster than the average, up to one a cycle for a float record in half-chip spacing. A long
refusal then fills the FIFO and holds the tap stream, and the correlator catches up later
within the same window, because it needs only the share of the capture that the correlator
bound leaves it.

The last condition is there for the burst IDs. Where a 4 KB boundary cuts a record, each part
goes as a burst of its own. With at most 16 bursts outstanding, W at most six bursts ahead of
AW and B as late as 64 cycles after a burst's last beat, a burst can start on W only about 71
cycles after the burst 22 places before it ended. At the limit W must carry a beat in nearly
every ready cycle, so any 22 bursts in a row must carry about 71 beats, 3.3 on average. A
record of one code in block float at N = 16 has a header of 3 beats and a payload of 4. With
every header cut, it goes as bursts of 2, 1 and 4 beats, 2.3 on average, so W carries only
about 51 beats in 71 cycles and falls further behind with every capture. Every header is cut
only when the stride is a multiple of 4 KB and the base puts the header across the boundary.
A stride that is not a multiple of 512 bytes cuts at most one header in 16 at any base, which
keeps the average above 3.3. Records of 12 beats or more, and records of two or more codes,
keep up at the limit even with every header cut.

The first-path answers set no further condition. A record waits for them in a wait entry
that holds no bus resource, and 83 of the 120 entries cover the latest answers at N = 15,
K = 1, P = 2 (see Waiting for first-path answers). A committed change of P takes effect at the
next capture start in either direction and drops no capture at the limit, because the records
of the shorter captures simply wait behind the last answers of the longer ones. Note that every
waiting record holds its ring slot, so the ring must be sized as given under Records and the
ring for software to keep a slot free.

Scrambled captures
------------------

A scrambled capture averages nothing. Its code is a keystream of AES-128 in counter mode, so
every period has its own code, and a live correlator correlates its chips against that
keystream as they arrive. It serves secure ranging: a receiver that does not hold the key
cannot predict the code, and the record says whether the burst was found.

Keystream
~~~~~~~~~

The keystream is AES-128 (FIPS-197) of a 128-bit counter block under the committed key.
Block b is ``AES(key, (SCR_COUNTER + b) mod 2^128)``, where the counter block is the big-endian
integer of its 16 bytes, byte 0 most significant. Keystream bit j is bit ``7 - (j mod 8)``
of byte ``(j div 8) mod 16`` of block ``j div 128``, so the bits of a block are taken from
its byte 0 down, most significant bit first. Bit 0 gives chip +1 and bit 1 gives chip -1, as in
the code memory and the LFSRs. The key is ``SCR_KEY0`` to ``SCR_KEY3``, key byte 4w + i in bits
``[31 - 8i : 24 - 8i]`` of ``SCR_KEYw``, and the counter is ``SCR_COUNTER0`` to
``SCR_COUNTER3`` in the same order. With the key and plaintext of FIPS-197 Appendix C.1
(key ``000102...0f``, counter ``00112233...eeff``) block 0 is ``69c4e0d8...c55a`` and the
keystream starts with chips +1, -1, -1, +1 (bits 0110 of byte 0x69).

The key registers are write-only and read as 0. No key bit reaches a record, a status
register or the bus.

Pattern, anchor and slots
~~~~~~~~~~~~~~~~~~~~~~~~~

``SCR_CONTROL.ENABLE`` commits a pattern. The transmitter sends its periodic code with bursts of
``P_S`` scrambled periods (``SCR_BURST``) in a fixed pattern, and the receiver's pattern is
``A`` periodic captures of P periods (``SCR_CONTROL.PERIODIC``) and then one scrambled capture
of ``P_S + G`` periods, over and over. G is ``ceil((D0 + 64) / N)``, the guard periods in which
the window's last tap still sees the burst's last chip, and D0 is the window start
(``SCR_WINDOW``). The pattern lasts ``T = A * P + P_S + G`` periods.

The block counts run periods: run period 0 starts with chip 0 of the run (bin 0), and the count
steps at every later bin 0. It restarts at every run start, the restart after a loss included,
and in tracking mode it is exact from the alignment on. ``RUN_PERIOD`` reads it.
``SCR_ANCHOR`` is the run period at which a scrambled capture starts, and the later ones start
every T periods. The run periods ``SCR_ANCHOR + m * T`` for m >= 0 are the scrambled slots,
and slot m spans ``P_S + G`` periods from there.

A capture that starts at a slot is scrambled and lasts ``P_S + G`` periods. Every other capture
is periodic and lasts P periods, or ends at the next slot if that comes first, and its record
gives the periods done. A capture that would start inside a slot's span after its first period
waits for the span's end, so no periodic capture holds burst chips. The kind of each capture
comes from the pattern alone, not from its context, so a scrambled capture that is dropped for
want of a context or ends with the run still counts as slot m. Without ``ENABLE`` every
capture is periodic and nothing here applies. ``A = 0``, every capture scrambled, is allowed
only in shared-reference mode.

In shared-reference mode software knows the transmitter's schedule from the run start and
commits the anchor before START or during the run. In tracking mode software finds it from the
miss runs that the block reports (see Miss runs). When the committed anchor lies behind the
current run period, the block moves to the first slot after it, one slot a cycle, so an anchor
up to about 35 patterns behind settles within 40 cycles. An anchor equal to the current run
period counts as passed. While the block catches up, captures are periodic and last P periods, or up
to the next slot, and which periods they take is free. In tracking mode
the count goes on through the alignment: a bin 0 that the alignment jump skips is not counted,
and from the alignment on each transmitter period steps it once.

Keystream position
~~~~~~~~~~~~~~~~~~

The capture at slot m starts at keystream chip ``pos = m * P_S * N``, counted by an adder from
the anchor, whether or not the capture of an earlier slot was kept. Its chip-0 position is
block ``SCR_COUNTER + floor(pos / 128)`` and bit ``pos mod 128``. The position never follows the
chips seen, so a dropped, aborted or slipped capture does not move the later ones. A commit of a
new anchor starts m from 0 again.

Live correlation
~~~~~~~~~~~~~~~~

A scrambled capture takes no accumulator buffer. Chip k of the capture, counted from bin 0 of
its first period, is correlated against keystream chip ``k - d`` of the capture's stream, with
``s[j]`` the chip of keystream position ``pos + j`` for ``0 <= j < P_S * N`` and 0 outside.
The window holds 64 on-time taps d = D0 + i and their mid-chip taps d + 1/2, i = 0..63:

  R[i] = sum over k of o[k] * s[k - D0 - i],   M[i] = sum over k of m[k] * s[k - D0 - i]

where o[k] and m[k] are chip k's on-time and mid-chip samples. The sums are exact in 36 bits
and have no floor removal. In tracking mode the tracked path sits at tap D, as in a periodic
capture. A slipped unit's chips are missing from the sums, and the code stays aligned with the
chips that follow, so tap d of the capture still holds the paths at delay d.

A scrambled capture's result waits in a result bank until the correlator's output has taken it.
A scrambled capture that ends while the bank still holds the previous one is dropped, and counted
as a dropped capture.

Record of a scrambled capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compressor, the first-path estimator and the readout treat a scrambled capture as a capture
of one code of 64 taps, in tap order R[0], R[1], ... in chip spacing and R[0], M[0], R[1], ...
(128 taps) in half-chip spacing, in the committed format and spacing. Floor removal does not
apply and flag 7 stays clear. The record has three fixed header beats and one per-code beat:

.. list-table:: Header fields of a scrambled record
   :header-rows: 1
   :widths: 12 18 70

   * - beat
     - bits
     - field
   * - 0
     - 50:48
     - K = 1
   * - 0
     - 58
     - kind: 0 periodic, 1 scrambled
   * - 0
     - 59
     - match: the peak on-time tap power is at least ``SCR_MATCH`` times the noise mean
   * - 0
     - 111:105
     - keystream bit of chip 0, ``pos mod 128``
   * - 2
     - 127:0
     - keystream counter block of chip 0, ``SCR_COUNTER + floor(pos / 128)``
   * - 3
     - 127:0
     - TOA, noise mean and peak of the code, as beat 2 + k of a periodic record

All other fields are those of a periodic record: N is the committed N, periods done is
``P_S + G``, and bits 58, 59 and 111:105 are 0 in a periodic record. A scrambled record
therefore takes ``16 * (4 + beats(T))`` bytes, T = 64 or 128: 640 and 1,216 bytes raw,
320 and 576 bytes in either float format.

The statistics use their own window: the noise mean is the mean on-time power of the
``2^SCR_WINDOW.NOISE_LOG2`` taps from tap ``SCR_WINDOW.NOISE_START`` of the window, and the peak
is the largest on-time tap power of the 64. Match is ``peak >= (SCR_MATCH / 256) * mean``,
compared exactly on the 72-bit powers. The first-path estimator sees the window as a line with
zeros outside it. Removing a path also subtracts its pulse from the zeros outside the window,
and later steps read those taps. It searches back from the peak no further than tap 0 of the window, never
wrapping, and the TOA is the capture timestamp plus ``64 * (D0 + tap) + fraction``, which can lie
up to half a chip before tap D0. Near either end of the window half of the pulse lies outside
it, so D0 should place the expected paths a few chips inside. For example, a lone noise-free
path at tap 0 reads 11/64 chip late, and a lone path at tap 63.5 gains a false earlier path
3.4 chips before it.

A payload bus error turns a scrambled record into a stub as for a periodic one. The stub keeps
beats 0 to 2 with the kind, the match flag and the keystream position, and only beat 3 (TOA and
statistics) is zero.

Tracking with a pattern
~~~~~~~~~~~~~~~~~~~~~~~

While a pattern is committed, a run of at most ``P_S + 1`` consecutive missed periods (a burst
touches ``P_S + 1`` receiver periods when D > 0) updates neither the loops nor the lock monitor
and adds nothing to the loss count, in every tracking state. A longer run counts toward loss
from its first period. In a scrambled capture the loops coast: the NCOs keep their last
frequencies, the loop filters and fingers do not update, and the lock monitor and the loss count
pause. Tracking resumes at the next periodic capture.

A tracking period coasts when any of its N chips lies in a scrambled capture, which the pattern
decides whether or not the capture took a context. The loops send no prompt power for it, so it
is not a decided period: it has no decision, counts in no record, and neither extends nor ends a
run of misses. Its finger sums are dropped, and an update block that was open goes on with the
next period that reaches the loops. The FLL takes no difference across a coasting span, so the
first period after it only sets the FLL's reference angle. With D > 0 a scrambled capture of
``P_S + G`` run periods touches ``P_S + G + 1`` tracking periods.

The loops cannot tell at a miss whether its run will stay within ``P_S + 1``, so while a
pattern is committed every missed period is withheld from them, whatever the length of its run.
A withheld period is left out of its update block, which takes the next period in its place,
and the FLL uses neither its difference nor the next period's. The lock monitor follows the
updates, so it pauses too. A withheld period is still decided: it counts in its record's missed
periods and in the miss runs. Because a period now waits for acquisition's verdict before it
joins an update block, a PLL or DLL update leaves 16 cycles later than without a pattern.
Without a pattern the loops use every period as before.

Acquisition keeps the length r of the current run of misses. While a pattern is committed, a
miss with ``r <= P_S + 1`` leaves the loss count at 0. From ``r = P_S + 2`` on the loss count is
r (ACQ_STATUS shows it saturated at 255), and lock is lost once ``r >= LOSS_COUNT``. Lock is
therefore lost at miss ``max(P_S + 2, LOSS_COUNT)`` of a run. For example, with ``P_S`` = 3
and ``LOSS_COUNT`` = 3, runs of 3 and 4 misses keep lock with a count of 0, and a run of 5 loses
it at its fifth miss. With ``LOSS_COUNT`` = 7 the count jumps from 0 to 5 at the fifth miss and
lock is lost at the seventh.

ACQUIRE decides dwells rather than periods. While a pattern is committed, a verification dwell
that misses keeps the held phase and the run count, and the next dwell verifies again, as long
as it starts less than ``(P_S + 1) * N + 31 * M`` slots after the first missed dwell of its run.
Missed dwells of one run are ``31 * M + 32`` slots apart. A detection ends the run, and the first
miss past that span returns to the search as any miss does without a pattern. At N = 127,
M = 2 and ``P_S`` = 1 the span is 316 slots, so four consecutive missed verification dwells are
set aside and the fifth returns to the search. Note that a false detection can then hold the
search for up to that span.

Miss runs
~~~~~~~~~

In tracking mode the block reports each run of consecutive decided periods that missed the bit
threshold, with or without a pattern: when a run ends (a decided period hits, or a loss ends the
decisions) ``MISS_RUN_START`` takes the run period of its first missed period,
``MISS_RUN_LENGTH`` its length, and ``IRQ_STATUS.MISS_RUN`` is set. A decided period's run period
is that of its last chip. A burst shows as a run of ``P_S`` or ``P_S + 1`` misses, and software
computes the anchor from its start. Every tested period counts, also
in PULL_IN and outside a capture, so a burst during pull-in is reported. A run start clears the
count of reports and drops an open run unreported.

Committing the scrambler
~~~~~~~~~~~~~~~~~~~~~~~~

The key, the counter and the pattern fields (``SCR_CONTROL``, ``SCR_BURST``, ``SCR_WINDOW``,
``SCR_MATCH``, ``SCR_ANCHOR``) are capture-level. A commit that changes any of them, or that
changes N while ``ENABLE`` is set, starts a hold of 128 cycles, in which the block finds the next
slot under the new set and buffers its first keystream blocks. The previous capture set stays
in force in the cycle of the commit and the 128 cycles after it, and the new set from the 129th
cycle on. A capture takes the whole set that was in force when the block decided its start,
which is two cycles before its first chip is numbered. Its kind, length, keystream position,
window, counter block and match rule, and every other capture field in its record, come from
that one set, even when the hold ends between the decision and the load of its context. So no
capture sees half a configuration and none starts without its code. ``STATUS.COMMIT_PENDING``
stays set through the hold and until a capture start takes the new set. A commit during a hold that changes no scrambler field joins
the held set, and a second scrambler commit restarts the hold. A run does not start or restart
during a hold, and a start waits in PENDING until it has ended. A commit that changes no
scrambler field takes effect as before.

The commit checks, besides the others: ``1 <= P_S <= 65,536``, ``NOISE_START +
2^NOISE_LOG2 <= 64``, and while ``ENABLE`` is set ``A >= 1`` in tracking mode and a stride that
holds the scrambled record. T then never exceeds ``255 * 65,536 + 65,536 + 73``, so it needs no
check of its own. The ring-stride checks at commit and at RING_INIT use the largest record that
the committed set or any live capture context can produce, and a committed pattern counts its
scrambled record besides its periodic one. A live scrambled context counts its scrambled record.

A scrambled capture needs a free context but no clean accumulator buffer. A capture that finds no
free context is dropped as a periodic one is, and so is one that ends while the result bank is
full. Either drop counts in ``CAPTURES_DROPPED`` and ``IRQ_STATUS.DROP``, and in the next
record like every drop. A dropped scrambled capture still takes its slot, so
the next one starts at the next slot's position.

Gap-free scrambled captures
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The post-correlator serves its jobs in the order in which the captures end, so a scrambled
capture's drain waits for the correlation of the periodic capture before it, which takes
``C = K * ceil(N/2) * ceil(N/128)`` cycles, and then moves the bank in 32 cycles. A scrambled
capture is therefore never dropped for want of the result bank when
``(P_S + G) * N / 2 >= C + 64``, the periodic captures around it meet their own gap-free limit,
and the readout keeps up.
The bus must carry ``4 + beats(T)`` beats a scrambled capture. The records of one pattern take
``A * B + 4 + beats(T)`` beats in ``T * N / 2`` cycles, and f is that ratio.

Capture sequencer
-----------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - state
     - meaning
   * - CLEAR
     - After reset, until both buffers are clear.
   * - IDLE
     - No run.
   * - PENDING
     - A start is held until the block is ready, a clean buffer exists, a context is free
       and 32 cycles have passed since the last capture start, end or abort, so a start is
       never lost to a drop. When the run's first capture is scrambled, the first keystream
       blocks of position 0 must be buffered instead of a clean buffer. A start is also held
       until the first beat of the previous run has reached the resampler, which delays it
       only when ``adc_valid`` has been low since that run began.
   * - ACQUIRE
     - Tracking mode only. The run has started and acquisition searches for the code phase.
   * - PULL_IN
     - Tracking mode only. Code lock is declared and the loops pull in.
   * - RUN
     - Captures follow each other with no gap.
   * - STOPPING
     - The current capture completes, then IDLE.
   * - RESTART
     - A committed run-level change: the current capture completes, the back end finishes
       every capture of the old run, then the run restarts as if from a start. RESTART also
       waits until the old run's first beat has reached the resampler, which takes about 30
       cycles with ``adc_valid`` high, so a commit just after ACQUIRE begins shows RESTART
       until then.

``CTRL.START`` (or a trigger edge while armed) begins a run of the kind in ``RUN_CONTROL``:
single (one capture), counted (``CAPTURE_COUNT`` captures) or continuous. In
shared-reference mode capture 0 starts on the first cycle after PENDING ends, with bin 0 on
sample 0 of that cycle's beat (or of the next valid beat), and the NCO phases restart from
their programmed values. A trigger edge that starts a run clears ARMED. A dropped capture does
not count toward a counted run. A counted run keeps its count through RESTART and makes
``CAPTURE_COUNT`` captures in all.

In tracking mode the run start leads to ACQUIRE instead, and captures start only in RUN, at
the first chip of bin 0 after the sequencer enters it. The transitions of a tracking run are:

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - state
     - event
     - outcome
   * - PENDING
     - start allowed
     - ACQUIRE. A run-start beat restarts the chain, acquisition and the loops.
   * - ACQUIRE
     - code lock declared
     - PULL_IN. The alignment reaches the resampler and the loops start.
   * - PULL_IN
     - carrier lock and code lock from the loops
     - RUN. Captures are enabled.
   * - PULL_IN
     - lock lost
     - PENDING, and from there a new run start and ACQUIRE. ``IRQ_STATUS.LOCK_LOST`` is set.
   * - RUN
     - lock lost
     - The open capture ends at its next period boundary with the lock-lost flag and the
       periods done, and no capture follows. When it has ended, PENDING and a new ACQUIRE.
       ``IRQ_STATUS.LOCK_LOST`` is set. A counted run still owes its missing captures.
   * - ACQUIRE, PULL_IN
     - STOP or ABORT
     - IDLE, with ``RUN_DONE``.
   * - ACQUIRE, PULL_IN
     - committed run-level change
     - RESTART, which restarts the run through PENDING and ACQUIRE.
   * - RUN
     - STOP, ABORT, run-level change
     - as in shared-reference mode.

Loss of the loops' carrier or code lock in RUN is reported in ``STATUS`` and
``TRACK_STATUS`` but does not end a capture. Only the acquisition's loss count does. A loss in
STOPPING, or in RESTART with a capture still open, ends that capture in the same way with the
lock-lost flag, and the sequencer then goes on to IDLE or PENDING as it would have. A capture
ended by a loss counts toward a counted run. PULL_IN has no time-out: software that sees a run
stay in PULL_IN can stop it. Note that the loss count needs ``LOSS_COUNT`` missed periods, so
the periods that missed before the loss was declared may already sit in a capture that closed
normally without the flag. That capture's record counts them and carries flag 8 (see Missed
periods).

A capture that finds no clean buffer or no free context later in a run is dropped whole.
Its chips are discarded at full rate for its P periods, the next capture starts on the
period boundary after it, and the drop is counted in ``CAPTURES_DROPPED`` and in
``IRQ_STATUS.DROP``. It is also counted in the next record, which is that of the next capture to
start after the dropped one, or of a later one if that capture gives no record either. This holds
however late the drop is known, for example when the accumulator finds no clean buffer only after
the next capture has started at the numberer. In a counted run the capture that takes the place of
a dropped one can start only once the drop is known, because until then the count is spent. When
the drop of the run's last counted capture is known after the period boundary that ends it, the
capture that replaces it starts at the first bin 0 after the drop is known, which can be one or more
periods later. With a pattern committed that start takes the kind and length that the pattern gives
it, so it can be a scrambled capture at a slot.

A counted run with ``CAPTURE_COUNT`` = 0 starts nothing and raises ``RUN_DONE`` at once.
``RUN_DONE`` is raised whenever the sequencer returns to IDLE, including after a STOP or an
ABORT that arrives in PENDING.

``CTRL.STOP`` ends the run after the current capture, and in CLEAR it cancels a held
start. ``CTRL.ABORT`` ends it at once: the
capture being accumulated is discarded and its buffer gets a clear-only pass, captures
already correlating still produce their records, and the sequencer goes to IDLE.

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

Configuration registers are shadowed. Software writes the shadow set, then ``CTRL.COMMIT``,
which checks it and copies it into the committed set in one cycle. A capture start loads the
committed set atomically into a new capture context, so a capture never sees half a
configuration. A commit that fails its checks is refused whole: the committed set is unchanged
and ``STATUS.COMMIT_ERROR`` and ``IRQ_STATUS.COMMIT_ERROR`` are set. ``STATUS.COMMIT_ERROR``
stays set until the next accepted commit clears it. The checks are 15 <= N <=
1024, 1 <= K <= 4, 1 <= P <= 65,536, a defined format, slots 0..K-1 defined with LFSR degrees
4..10, and a ring stride in force (the one loaded by the last RING_INIT) of at least the new
set's record size, which counts its tap spacing. In tracking mode the commit also requires
``TIMING_STEP`` = 2.0 exactly (``TIMING_STEP_HI`` = 2 and ``TIMING_STEP_LO`` = 0) and
``BIN_OFFSET`` < N, because the acquired alignment counts two samples a chip and the tracked
path must sit on a bin of the code.
Shared-reference mode checks neither.

A RING_INIT whose new stride is below the largest record that the block can still write is
refused with SLVERR. That is the largest of the committed set's record size and the record
size of every live capture context, from its capture start until its capture ends, when its
record is in flight and a RING_INIT is refused anyway. A capture that was committed with a
larger record (raw, more codes, a longer code or half-chip spacing) and is still accumulating
therefore keeps the stride it needs, although the committed set has since shrunk. Before the
first accepted commit the committed record size counts as zero.

A write with both COMMIT and RING_INIT checks the commit against the new stride, and the
RING_INIT against the record sizes of both the set committed before the write and the new set,
and against every live context. The set committed before counts because a capture start in the
same cycle takes it, and because it stays committed if the COMMIT is refused. A refused
RING_INIT refuses the whole write, so the COMMIT is refused with it and sets COMMIT_ERROR. To
shrink both the committed record and the stride, software therefore commits first and writes
RING_INIT once no live capture has the larger record. Because every accepted commit and every accepted RING_INIT keeps the stride at or above
every record that a live context or the committed set can produce, no record is ever written
outside its slot.

Registers marked C below are capture-level: a committed change takes effect at the next
capture start with no gap. Registers marked R are run-level: a committed change ends the
run at the next capture boundary and the sequencer goes through RESTART. Registers marked I
act at once.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - shadow write and capture start
     - Shadow writes never reach a capture. Only COMMIT does.
   * - COMMIT in the same cycle as a capture start
     - The start loads the set committed before, and the new set applies from the next
       start. ``STATUS.COMMIT_PENDING`` shows that a committed set has not yet been
       taken.
   * - code-memory write while a memory slot can be read
     - Refused with SLVERR and no change. A memory slot can be read while a live capture
       context has one among its slots 0..K-1, and while a run is active (any state but
       CLEAR and IDLE) or ``STATUS.ARMED`` is set and a memory slot is among slots 0..K-1 of
       the committed set or of the run set in force. The run set in force is the one loaded
       at the last run start, and a run-level commit does not replace it before the run
       starts again. Software must write the whole code before it starts or arms a run that
       uses it. A code that is being rewritten word by word is then never used by a run, and
       a trigger cannot start one halfway through the rewrite.
   * - consumer write and publication in the same cycle
     - Both take effect. The ring-full decision of the next record uses the new consumer.
   * - trigger edge while not armed or not IDLE
     - Timestamped in ``TRIGGER_TIME`` and sets ``IRQ_STATUS.TRIGGER``, otherwise ignored.
   * - START while a run is active
     - Ignored.
   * - ABORT while captures are correlating
     - Only the capture being accumulated is discarded. Correlating captures finish.
   * - RING_INIT while a record is in flight
     - Refused with SLVERR.
   * - RING_INIT with a smaller stride while a capture with a larger record is live
     - Refused with SLVERR, as given under Configuration and commit. The RING_INIT is checked
       against the contexts live in the cycle of the write, and a capture start in that cycle
       counts, because its record size is that of the set in force.
   * - COMMIT and RING_INIT in one write, with a capture start in the same cycle
     - The start takes the set committed before the write, whose record size the RING_INIT is
       checked against, so the new stride holds that capture's record or the whole write is
       refused.
   * - RING_INIT in the cycle a capture ends
     - The capture's context is still live and its record size counts, so a stride below it is
       refused. A stride that holds it may be accepted or refused as in flight, and the order
       is free.
   * - several CTRL bits in one write
     - COMMIT acts before START, so a write of both starts with the new set. ABORT or STOP
       in the same write cancels START, and DISARM wins over ARM. A refused RING_INIT
       refuses the whole write. CTRL acts only when ``wstrb[0]`` is set.
   * - ABORT in IDLE, or in CLEAR with a start held
     - No effect in IDLE. In CLEAR the held start is cancelled.
   * - two AXI4-Lite writes
     - Served in order of arrival, one at a time. The write and read channels are
       independent, and a read in the cycle of a write to the same register returns either
       value (order free).
   * - accepted ``CODE_MEM`` write and a code stream reading that word
     - A stream read in the same cycle as the write gets the old word, and every later one
       the new word. A stream that is already running may show the word's old chips until
       it restarts, because it buffers up to 64 chips and keeps the code's first and last
       words. The correlator restarts its streams for every code of every capture, but the
       acquisition and tracking streams restart only at a run start. The refusal rule above
       covers both, so every capture and every run sees exactly one version of its code.
   * - ``CODE_MEM`` read and ``CODE_MEM`` write
     - The register port makes one code-memory access at a time. A write that is ready in
       the same cycle as a read goes first, and a read returns the word as written by every
       write that completed before it. A write with some ``wstrb`` bits clear reads the word,
       merges it and writes it back whole, so a stream sees either the old or the new word.

Registers
---------

Every register is 32 bits. Unused bits read 0 and writes to them are ignored. A write-only
register reads 0, and a write to a read-only register is ignored, both with OKAY. A register
write changes only the bytes whose ``wstrb`` bit is set. An address outside the map returns
DECERR. Shadowed registers read back the shadow value. A value wider
than 32 bits (``TIME``, ``TRIGGER_TIME``, ``STAT_POWER``) is read low word first: reading the
low word latches the high word, so the pair is never torn by an update between the two
reads. The event counters (``CAPTURES_STARTED`` to ``SLIP_TOTAL``) wrap at 2^32, and a read
returns the whole count of one cycle, also in the cycle of a carry between its halves.

.. list-table::
   :header-rows: 1
   :widths: 9 20 9 8 54

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x54425355
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010002
     - major [31:16], minor [15:0], version 1.2
   * - 0x008
     - CTRL
     - WO, I
     - 0
     - write 1 to act: 0 START, 1 STOP, 2 ABORT, 3 COMMIT, 4 ARM, 5 DISARM, 6 RING_INIT
   * - 0x00C
     - STATUS
     - RO
     - 0
     - 0 READY, 1 COMMIT_PENDING, 2 COMMIT_ERROR, 3 ARMED, 4 RING_HALTED, 5 READOUT_BUSY,
       6 CODE_LOCK (acquisition's code lock), 7 CARRIER_LOCK (the loops' carrier lock),
       8 CORRELATING, [14:12] state (0 CLEAR, 1 IDLE, 2 PENDING, 3 ACQUIRE, 4 PULL_IN, 5 RUN,
       6 STOPPING, 7 RESTART)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - 0 RECORD, 1 DISCARD, 2 DROP, 3 BUS_ERROR, 4 FATAL, 5 LOCK_LOST, 6 SLIP,
       7 COMMIT_ERROR, 8 TRIGGER, 9 RUN_DONE, 10 MISS_RUN
   * - 0x014
     - IRQ_ENABLE
     - RW, I
     - 0
     - one enable per IRQ_STATUS bit
   * - 0x018
     - RUN_CONTROL
     - RW, I
     - 0
     - [1:0] run kind: 0 single, 1 counted, 2 continuous. Sampled at START.
   * - 0x01C
     - CAPTURE_COUNT
     - RW, I
     - 1
     - [31:0] captures of a counted run. Sampled at START.
   * - 0x020
     - TIME_LO
     - RO
     - 0
     - timestamp counter [31:0], 128 counts a cycle
   * - 0x024
     - TIME_HI
     - RO
     - 0
     - timestamp [63:32], as latched by the last TIME_LO read
   * - 0x028
     - TRIGGER_TIME_LO
     - RO
     - 0
     - time of the last trigger edge at the pin [31:0], corrected for the synchronizer
   * - 0x02C
     - TRIGGER_TIME_HI
     - RO
     - 0
     - [63:32], as latched by the last TRIGGER_TIME_LO read
   * - 0x030
     - CAPTURES_STARTED
     - RO
     - 0
     - captures started, dropped ones included
   * - 0x034
     - CAPTURES_DROPPED
     - RO
     - 0
     - captures dropped
   * - 0x038
     - RECORDS_PUBLISHED
     - RO
     - 0
     - records published
   * - 0x03C
     - RECORDS_DISCARDED
     - RO
     - 0
     - records discarded
   * - 0x040
     - SLIP_TOTAL
     - RO
     - 0
     - slip units dropped
   * - 0x044
     - SLIP_LAST
     - RO
     - 0
     - [9:0] bin, [26:10] period within its capture, counted from 0
   * - 0x048
     - DC_CONTROL
     - RW, I
     - 0
     - 0 MEASURE
   * - 0x050
     - STAT_POWER_LO
     - RO
     - 0
     - power snapshot [31:0]
   * - 0x054
     - STAT_POWER_HI
     - RO
     - 0
     - power snapshot [39:32], as latched by the last STAT_POWER_LO read
   * - 0x058
     - STAT_PEAK
     - RO
     - 0
     - [7:0] peak magnitude in the last window
   * - 0x05C
     - CLIP_TOTAL
     - RO
     - 0
     - converter and ingress clips since reset (saturating)
   * - 0x060
     - STAT_DC
     - RO
     - 0
     - [11:0] DC in use, I, [27:16] Q: DC_OFFSET in shared-reference mode, the loop's estimate in
       tracking mode
   * - 0x064
     - STAT_WINDOW
     - RW, I
     - 10
     - [4:0] log2 of the power window in valid cycles
   * - 0x100
     - MODE
     - RW, R
     - 0
     - 0 mode: 0 shared reference, 1 tracking
   * - 0x104
     - CODE_LENGTH
     - RW, R
     - 255
     - [10:0] N
   * - 0x108
     - CODE_COUNT
     - RW, C
     - 1
     - [2:0] K
   * - 0x10C
     - PERIODS
     - RW, C
     - 1
     - [16:0] P
   * - 0x110
     - FORMAT
     - RW, C
     - 0
     - [1:0] format
   * - 0x114
     - FLOOR_REMOVAL
     - RW, C
     - 0
     - [3:0] one enable per slot
   * - 0x118
     - BIN_OFFSET
     - RW, R
     - 0
     - [9:0] D, tracking mode
   * - 0x11C
     - NOISE_WINDOW
     - RW, C
     - 0
     - [9:0] start tap, [19:16] log2 length
   * - 0x120
     - CARRIER_FREQ
     - RW, R
     - 0
     - phase step per sample
   * - 0x124
     - CARRIER_PHASE
     - RW, R
     - 0
     - phase at the run start
   * - 0x128
     - TIMING_STEP_LO
     - RW, R
     - 0
     - step fraction [31:0]
   * - 0x12C
     - TIMING_STEP_HI
     - RW, R
     - 2
     - [2:0] step integer part
   * - 0x130
     - TIMING_PHASE
     - RW, R
     - 0
     - first chip instant, fraction of a sample
   * - 0x134
     - DC_SHIFT
     - RW, R
     - 8
     - [3:0] DC loop shift
   * - 0x138
     - DC_OFFSET
     - RW, R
     - 0
     - [11:0] I, [27:16] Q, signed, chip-sample units
   * - 0x140
     - FP_CONTROL
     - RW, C
     - 0x00201800
     - [15:0] threshold factor, unsigned 8.8; [22:16] search-back window in chips, values
       above 64 acting as 64
   * - 0x144
     - TAP_SPACING
     - RW, C
     - 0
     - 0 spacing: 0 chip, 1 half chip
   * - 0x148
     - SCR_CONTROL
     - RW, C
     - 0
     - 0 ENABLE (a pattern is committed), [15:8] A, periodic captures per pattern
   * - 0x14C
     - SCR_BURST
     - RW, C
     - 1
     - [16:0] P_S, scrambled periods per burst (1..65,536)
   * - 0x150
     - SCR_WINDOW
     - RW, C
     - 0x05200000
     - [9:0] D0, window start; [21:16] noise start tap in the window; [26:24] log2 noise length
   * - 0x154
     - SCR_MATCH
     - RW, C
     - 0x00001000
     - [15:0] match factor, unsigned 8.8
   * - 0x158
     - SCR_ANCHOR_LO
     - RW, C
     - 0
     - anchor run period [31:0]
   * - 0x15C
     - SCR_ANCHOR_HI
     - RW, C
     - 0
     - [15:0] anchor run period [47:32]
   * - 0x160
     - ACQ_CONTROL
     - RW, R
     - 0x00000004
     - [3:0] segments per dwell M
   * - 0x164
     - ACQ_DETECT
     - RW, R
     - 0x00000400
     - [15:0] detect threshold factor, unsigned 8.8
   * - 0x168
     - ACQ_BIT
     - RW, R
     - 0x00000200
     - [15:0] bit threshold factor, unsigned 8.8
   * - 0x16C
     - ACQ_COUNTS
     - RW, R
     - 0x00040303
     - [7:0] lock count, [15:8] loss count, [19:16] noise smoothing shift
   * - 0x170
     - ACQ_STATUS
     - RO
     - 0
     - [1:0] state (0 idle, 1 search, 2 verify, 3 locked), [15:8] run count in verification,
       or consecutive misses in lock, and 0 in idle and search
   * - 0x174
     - ACQ_PHASE
     - RO
     - 0
     - [10:0] acquired half-chip phase p
   * - 0x178
     - ACQ_NOISE
     - RO
     - 0
     - noise estimate ``Z >> 8``, saturating at 2^32 - 1
   * - 0x17C
     - ACQ_DWELLS
     - RO
     - 0
     - dwells since the run start, saturating
   * - 0x180
     - TRACK_CONTROL
     - RW, R
     - 0x00000011
     - [3:0] log2 periods per update, 4 FLL enable
   * - 0x184
     - PLL_GAINS
     - RW, R
     - 0x00000E01
     - [4:0] proportional shift, [12:8] integral shift
   * - 0x188
     - DLL_GAINS
     - RW, R
     - 0x00000D01
     - [4:0] proportional shift, [12:8] integral shift
   * - 0x18C
     - FLL_GAIN
     - RW, R
     - 0x00000001
     - [4:0] shift
   * - 0x190
     - LOCK_THRESHOLD
     - RW, R
     - 0x08000200
     - [15:0] CARRIER, carrier-lock threshold in 1/65,536 turn; [31:16] CODE, code-lock
       threshold on the DLL discriminator
   * - 0x194
     - ACQ_EVENTS
     - RO
     - 0
     - [15:0] dwells that detected, [31:16] periods that missed in lock, both since the run
       start and saturating
   * - 0x198
     - TRACK_STATUS
     - RO
     - 0
     - [1:0] stage (0 off, 1 FLL, 2 PLL and DLL, 3 PLL and DLL with both locks set), 2 carrier
       lock, 3 code lock
   * - 0x19C
     - TRACK_FREQ
     - RO
     - 0
     - F, the carrier frequency correction
   * - 0x1A0
     - TRACK_RATE
     - RO
     - 0
     - R, the timing rate correction
   * - 0x1A4
     - TRACK_ERRORS
     - RO
     - 0
     - [15:0] last dp, [31:16] last dd
   * - 0x1B0 + 4w
     - SCR_KEYw
     - WO, C
     - 0
     - AES-128 key bytes 4w..4w+3, byte 4w in [31:24]; reads 0
   * - 0x1C0 + 4w
     - SCR_COUNTERw
     - RW, C
     - 0
     - initial counter block bytes 4w..4w+3, byte 4w in [31:24]
   * - 0x1D0
     - RUN_PERIOD_LO
     - RO
     - 0
     - run period [31:0]
   * - 0x1D4
     - RUN_PERIOD_HI
     - RO
     - 0
     - [15:0] run period [47:32], as latched by the last RUN_PERIOD_LO read
   * - 0x1D8
     - MISS_RUN_START_LO
     - RO
     - 0
     - run period of the first miss of the last reported miss run [31:0]
   * - 0x1DC
     - MISS_RUN_START_HI
     - RO
     - 0
     - [15:0] [47:32], as latched by the last MISS_RUN_START_LO read
   * - 0x1E0
     - MISS_RUN_LENGTH
     - RO
     - 0
     - [15:0] length of the last reported miss run (saturating), [31:16] miss runs reported
       since the run start (wrapping)
   * - 0x200 + 16s
     - SLOT_KIND
     - RW, R
     - 3
     - [1:0] 0 m-sequence, 1 Gold, 2 memory, 3 unused
   * - 0x204 + 16s
     - SLOT_LFSR_A
     - RW, R
     - 0
     - [9:0] taps, [19:10] seed, [27:24] degree
   * - 0x208 + 16s
     - SLOT_LFSR_B
     - RW, R
     - 0
     - same, second LFSR of a Gold code
   * - 0x20C + 16s
     - SLOT_MEM_BASE
     - RW, R
     - 0
     - [9:0] first chip of a memory code
   * - 0x300
     - RING_BASE_LO
     - RW
     - 0
     - [31:4] base, 16-byte aligned
   * - 0x304
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] base [39:32]
   * - 0x308
     - RING_STRIDE
     - RW
     - 0
     - [23:4] stride in bytes, a multiple of 16
   * - 0x30C
     - RING_COUNT
     - RW
     - 0
     - [15:0] slots
   * - 0x310
     - RING_PRODUCER
     - RO
     - 0
     - [15:0] next slot to be published
   * - 0x314
     - RING_CONSUMER
     - RW, I
     - 0
     - [15:0] next slot software will read
   * - 0x1000
     - CODE_MEM
     - RW
     - 0
     - 64 words, 0x1000..0x10FC, 16 chips a word

Ring registers take effect at ``CTRL.RING_INIT``. The ring stride is also checked at commit.

Codes
-----

A slot holds an m-sequence (LFSR A), a Gold code (LFSR A and LFSR B added modulo 2) or a
span of the code memory. An LFSR of degree k has stages s[0..k-1]. Bit j of the taps field
is the coefficient of stage j and bit j of the seed is the initial s[j]. Each step outputs
s[k-1], forms the feedback as the XOR of the tapped stages, shifts s[j] into s[j+1] and puts
the feedback into s[0]. Output bit 0 is chip +1 and bit 1 is chip -1. With taps 0b1100
(stages 2 and 3) and seed 0b0001 a degree-4 LFSR gives 000100110101111, and with taps
0b1001 it gives 000111101011001, the two 15-chip sequences of section 2.4 of the reference
thesis. Under this mapping an m-sequence's chips sum to -1.

Every code of a capture has period N. A generator restarts from its seed or base address
after N chips, so N need not equal 2^k - 1. Chip c of the code memory is bits
[2(c mod 16)+1 : 2(c mod 16)] of word c/16, with 01 = +1, 11 = -1 and 00 = 0 (10 reads as
0). A memory slot's code is chips ``MEM_BASE``, ``MEM_BASE + 1``, ... modulo 1024.

Interrupt
---------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. Each status bit is set by its
event and cleared by writing 1. An event in the same cycle as the clearing write leaves the
bit set.

Known issues
------------

The project's list of known issues is in the README.
