First-path study
================

The model's transmit pulse is a raised cosine at 720 Mchip/s with a roll-off of 0.25,
truncated to +/-8 chips. This study picks that roll-off and the first-path algorithm that the
estimator implements, and measures both against the ranging target of the requirements (95%
of TOA estimates within 1/16 chip on two-path channels, the first path 20 dB above the noise
floor). It also designs the Farrow coefficient table for the same pulse. ``make study`` runs
both measurements (``dv/study/firstpath_study.py`` and ``dv/study/farrow_error.py``) on fixed
seeds in about a minute.

Roll-off 0.25 gives 94.7% within 1/16 chip, just short of the 95% target, and a two-path
least-squares fit started at the true delays does only 0.2% better. At 20 dB with independent
noise on every half-chip tap the target sits at the estimation limit, so no choice of
algorithm will meet it with margin.

Channel and noise
-----------------

The estimator sees the half-chip CIR: on-time tap t at delay t and mid-chip tap t at delay
t + 1/2, in chips. With a Nyquist pulse and floor removal, a path of complex amplitude a at
delay d gives the tap a p(t - d) at every half-chip delay t (times N + 1), so a path
exactly on a chip instant gives a single non-zero on-time tap.

Each study channel has two paths on a 255-chip code:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - value
   * - first path
     - amplitude 1, random phase, at chip 40 plus a uniform fraction of a chip
   * - later path
     - 6 dB stronger, random phase, 1 to 8 chips later (uniform)
   * - noise
     - complex Gaussian, independent on every on-time and mid-chip tap
   * - noise floor
     - the per-tap noise power of the correlated output, set to 20 dB below the first
       path's power (path power 1, noise power 0.01)
   * - taps
     - scaled by 2^20 and rounded to integers, as 36-bit correlator outputs would be
   * - noise mean
     - computed as the statistics compute it, over on-time taps 128 to 191
       (``NOISE_START`` = 128, ``NOISE_LOG2`` = 6)

A chip is 41.6 cm of path, so 1 to 8 chips covers excess path lengths of 0.4 m to 3.3 m,
which is what a ranging user meets indoors from the floor, the ceiling and nearby walls.
Separations under one chip cannot be resolved at this bandwidth and are left out.

Independent noise on every tap is what the plain correlation of white converter noise
gives: the on-time and mid-chip taps correlate disjoint sample sets, and an m-sequence makes
neighbouring taps nearly uncorrelated. Floor removal changes this. It adds the sum of all
bins to every tap, so half of each tap's noise power becomes common to all on-time taps
(and half to all mid-chip taps). A common offset hardly moves a delay estimate, so at the
same measured floor the floor-removed case is easier. It is reported separately below.

Estimator
---------

The estimator finds the strongest path, removes it, searches back from it for the earliest
tap over the threshold, locates that path to 1/64 chip against the known pulse shape, and
then refines the two paths in turn, each with the other removed. Everything below works on
g[n], the on-time and mid-chip taps interleaved (g[2t] = on-time tap t, g[2t+1] = mid-chip
tap t), indexed modulo 2N. Tap n lies at delay 32n in 1/64 chip.

Tables
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - table
     - content
   * - P[k]
     - round(2^14 p(k/64)) for -512 <= k <= 512, zero outside (the pulse)
   * - D[k]
     - round(2^12 p'(k/64)), the pulse's slope in 1/chip, over the same range. Only
       \|k\| <= 304 is ever read
   * - E
     - the sum of P[32m]^2 / 2^14 over all m, a constant
   * - M[j]
     - sidelobe mask for j = 3..16, powers of two with exponents -3, -5, -5, -7, -8, -9,
       -10, -12, -14, -18, -16, -16, -15, -16

M[j] bounds the power ratio between a tap and the tap j half-chips later when both belong to
one path and the later tap is within a quarter chip of the path (the pulse's sidelobe
level), doubled to allow for noise and rounded up to a power of two. A tap under the mask
is a sidelobe and is never taken for a path, so the comparisons are shifts.

Steps
~~~~~

1. Peak. n_p is the first tap of largest power \|g[n]\|^2.
2. Normalize. With s = max(0, bits(max(\|Re g[n_p]\|, \|Im g[n_p]\|)) - 14), every tap is
   shifted right by s (floor) and the noise mean by 2s. Taps then fit in 16 bits.
3. Strongest path. d_s = delay(g, 32 n_p, conj(g[n_p])) and a_s = amplitude(g, d_s).
   r = g with the strongest path removed.
4. Search back. Over n = n_p - 2W .. n_p - 2 (W is the window in chips), tap n is a
   candidate when \|r[n]\|^2 is over the threshold, max(F x noise mean,
   \|g[n_p]\|^2 / 2^12), and \|r[n]\|^2 >= M[j] \|r[n+j]\|^2 for every j = 3..16. The
   earliest candidate wins. With no candidate the strongest path is the first path and its
   delay d_s is the result.
5. Lobe top. Up to three times: if n + 1 < n_p - 1 and \|r[n+1]\|^2 > \|r[n]\|^2, move to
   n + 1. This climbs from a rising edge or a near sidelobe to the top of the lobe.
6. Earliest path. d_e = delay(r, 32 n, conj(r[n])) and a_e = amplitude(r, d_e).
7. Refine, four rounds. With the earliest path removed from g:
   d_s = delay(., d_s, conj(a_s)) and a_s = amplitude(., d_s). Then, with the strongest
   path removed from g: d_e = delay(., d_e, conj(a_e)) and a_e = amplitude(., d_e).
8. Result. TOA = capture timestamp + (d_e mod 64N), which is 64 x tap + fraction.

The three operations, for a tap array x, a start delay d0 in 1/64 chip and a phase reference
c (a complex number whose magnitude does not matter):

* delay(x, d0, c) takes the 17 taps n = m-8 .. m+8 around m = round(d0/32). The slope at a
  candidate delay d is S(d) = Re(c x sum x[n] D[32n - d]) and the correlation is
  C(d) = Re(c x sum x[n] P[32n - d]). A bisection starts from low = d0 - 32 and
  high = d0 + 32 and runs six times: with mid = (low + high)/2, low = mid if S(mid) < 0,
  otherwise high = mid. The result is low if C(low) >= C(high), otherwise high.
* amplitude(x, d) = round(sum x[n] P[32n - d] / E) over the 35 taps n = floor(d/32) - 17 ..
  floor(d/32) + 17. E is a constant, so this is a multiplication.
* Removing a path (d, a) subtracts round(a P[32n - d] / 2^14) from the same 35 taps.

The floor at 36 dB under the peak matters only when the noise is far below the signal. It
keeps out what is left of the strongest path after removal (its delay is only known to 1/64
chip, which leaves about -39 dB), so paths more than 36 dB under the peak are not searched
for. No step divides by a signal. The threshold factor F and the window W are the
``FP_CONTROL`` fields. The study used F = 24.0 and W = 32 chips
(``FP_CONTROL`` = 0x00201800). F = 24 is 13.8 dB over the noise mean. That keeps noise out
of a 64-tap window (about 10^-9 false alarms per tap with a 64-tap noise mean) and still
leaves 5 dB of margin under the weakest lobe top of a 20 dB path.

The behavioural reference is ``tbs_model.firstpath.FirstPathEstimator`` in the NumPy model,
which the study runs with ``fixed_point=True`` (normalized taps and rounded tables, as
above). One code costs about 4,200 real multiplications (ten delay searches of eight
17-tap products, ten amplitudes and nine removals of 35 taps). How the RTL spends them is
described under Hardware cost below.

Results
-------

Each roll-off was run on the same 3,000 seeded channels, so the rows differ by the pulse
and not by the draw of channels. The Farrow column is the model error of each roll-off's
own quantized table (see below). The last column is the Cramér-Rao bound on the delay of a
lone path at 20 dB from the half-chip taps, averaged over the fractional delay.

.. list-table:: Roll-off sweep, 3,000 channels each
   :header-rows: 1

   * - roll-off
     - within 1/16 chip
     - Farrow error (dB)
     - lone-path bound (chip rms)
   * - **0.25**
     - **94.7%** (2842)
     - -61.1
     - 0.0300
   * - 0.30
     - 94.6% (2838)
     - -61.7
     - 0.0304
   * - 0.35
     - 94.3% (2830)
     - -60.7
     - 0.0308
   * - 0.40
     - 94.2% (2825)
     - -59.5
     - 0.0311
   * - 0.45
     - 93.9% (2817)
     - -57.9
     - 0.0314
   * - 0.50
     - 93.7% (2810)
     - -56.0
     - 0.0317

We chose 0.25, the best hit rate, whose Farrow table also has the most margin after 0.30.
The 95% interval on 94.7% is +/-0.8%. The requirement's test size of 200 channels
(channels 0 to 199) gave 191 hits, 95.5%, and the study prints those nine misses. Every one
of them is within 0.09 chip of the truth. The rms error of the hits is 0.028 chip.

A smaller roll-off loses less to noise for the same peak amplitude, as the bound shows,
and that outweighs its stronger sidelobes once the later path is removed. A Gaussian error
of 0.030 chip rms already puts only 96% within 1/16 chip, and the 1/64-chip output grid
costs a little more.

.. list-table:: Roll-off 0.25 by separation
   :header-rows: 1

   * - separation (chips)
     - channels
     - within 1/16 chip
   * - 1.0 - 1.5
     - 220
     - 82.7%
   * - 1.5 - 2.0
     - 226
     - 94.7%
   * - 2.0 - 3.0
     - 395
     - 96.5%
   * - 3.0 - 4.0
     - 424
     - 94.8%
   * - 4.0 - 6.0
     - 874
     - 95.9%
   * - 6.0 - 8.0
     - 861
     - 95.8%

Below 1.5 chips the two main lobes overlap and every estimator loses accuracy. Above that
the estimator comes close to its figure for a lone path (95.4%, below). The study also runs a
two-path least-squares fit of both delays and amplitudes, started at the true values and
rounded to 1/64 chip, on channels 0 to 999. It scores 94.2% where the estimator scores
94.0%, so the estimator gives away about 0.2% to a full joint fit.

.. list-table:: Further cases at roll-off 0.25, 500 channels each
   :header-rows: 1

   * - case
     - within 1/16 chip
     - errors over half a chip
   * - first path alone, 20 dB
     - 95.4%
     - 0
   * - two paths, first at 30 dB
     - 99.2%
     - 0
   * - two paths, first at 40 dB
     - 99.8%
     - 0
   * - two paths, floor-removal noise at the same measured floor
     - 98.6%
     - 2
   * - two paths, floating-point taps and tables
     - 94.6%
     - 0

The 30 dB and 40 dB rows check the sidelobe mask. At these levels the first path's own
sidelobes, 1.5 to 2.5 chips early, are over the threshold, and the mask keeps them out of
the search. With floor removal the common half of the noise also moves the noise mean from
capture to capture, so the threshold is less steady. Two channels in 500 then gave gross
errors, one a sidelobe taken for the first path and one a first path 1.05 chips ahead of the
later one that was not found. The fixed-point and floating-point versions agree within
sampling noise.

The study leaves out the Farrow filter and the tracking loops, which pass samples unchanged
in shared-reference mode and add an error about 57 dB down in tracking mode, and channels
of three or more paths.

Hardware cost
-------------

The estimator runs the algorithm on one array of 35 lanes, each a 38 x 19-bit product made of
two multipliers, that takes one micro-op a cycle. A micro-op forms 17 phase-referenced taps,
two slope or correlation sums of the delay search, one rail of an amplitude or one rail of a
removal. A location takes 11 micro-ops (one for the phase-referenced taps, eight for the
bisection and two for the amplitude) and each removal two more. A code with an earlier path
takes ten locations and ten removals, 130 micro-ops, and a code without one takes 13. Two
engine contexts share the array, and four snapshots hold the taps around each code's peak.
Codes of other captures may hold only two of them when a code arrives, so the other two serve
the later codes of a capture.

The gap-free limit gives a code N x ceil(N/128) cycles. That covers 130 micro-ops from
N = 129 up, and below it no schedule of this array can keep up with a stream of two-path
codes. At N = 15 the limit leaves 15 cycles a code, so answering every code would take about
4,200 / 15 = 280 multipliers, four times the array's 70, or a far shorter refinement. We kept
the array and the algorithm, and codes that find no room are answered as not computed.

Answers leave in code order, so a slow answer also holds up the answers behind it. The unit
bench (entry ``firstpath_latency``) measures the answer latency from a code's last tap with the
noise mean 64 cycles late, the longest search back (64 chips) and two-path codes whose
earlier path is found, once with each code alone and once with codes arriving while the other
snapshot is busy:

.. list-table:: Answer latency of two-path codes (cycles)
   :header-rows: 1

   * - N
     - alone
     - behind another code
   * - 15
     - 555
     - 1,061
   * - 20
     - 501
     - 894
   * - 31
     - 447
     - 781
   * - 63
     - 447
     - 742
   * - 127
     - 447
     - 674
   * - 255
     - 447
     - 455

The older code has the array and the scan first, so a code behind another waits at most for the
other code's noise mean and work and then its own work. Twice the worst lone latency plus the
64-cycle noise wait bounds that at 64 + 2 x 555 = 1,174 cycles, and we budget 1,200. The readout
keeps the headers that wait for answers apart from the records on the bus, so a slow answer
costs no capture, and the estimator refuses a code only when two codes of earlier captures, or
four codes in all, are held as the code's first tap arrives. A capture that finds the estimator
idle has every code answered, whatever K, P and N are. The bound above is for a code behind one
code of another capture. A later code of a capture can also wait for the earlier codes of its
own capture. At most three other codes hold snapshots ahead of it (one of an earlier capture and
up to K - 1 of its own), so we bound its answer at 64 + 555 x min(K + 1, 4) cycles after its
capture's last tap, 2,284 cycles for K of 3 or 4. The bound counts only codes that hold
snapshots, and it is argued rather than measured. The longest such wait in the block's long runs
at N = 15, K = 4 was 1,463 cycles. Captures of four two-path codes, each alone, are answered at
most 767 cycles after a code's taps in the unit bench (entry ``firstpath_lone_captures``, N = 15
to 255).

The entries ``firstpath_limit_short`` (N = 15, 31 and 127) and ``firstpath_limit`` (N = 129
and 255) measure the outcome at the limit with K = 1 to 4 (30 codes of each length, random
one- and two-path channels), with P = 2K x ceil(N/128):

.. list-table:: Codes at the gap-free limit
   :header-rows: 1

   * - N
     - cycles a code
     - codes with a TOA
     - worst answer after the code's taps (cycles)
   * - 15
     - 15
     - 10 of 30
     - 141
   * - 31
     - 31
     - 12 of 30
     - 752
   * - 127
     - 127
     - 26 of 30
     - 699
   * - 129
     - 258
     - 30 of 30
     - 444
   * - 255
     - 510
     - 30 of 30
     - 423

Short codes and long windows need no special case in the algorithm, because every index is
taken modulo 2N. The hardware keeps the taps of the code's half-chip CIR in snapshot slots
counted back from the peak, and the search back reads them eight a cycle. When the window
reaches past 2N slots, the slots turn round like the CIR as the scan shifts them, so slot q
always holds tap (lead - q) mod 2N. Below 24 chips the 45-tap working windows also hold the
CIR more than once, and the snapshot copies each slot of the window's range from the slot one
period nearer before the engine loads it. A path's removal can then reach a working window
through two or three images of the CIR (N = 15 has 30 half-chip taps against a 79-lane reach),
and the engine applies each image in turn, which adds two micro-ops for each extra image.

Farrow interpolation
--------------------

The resampler's cubic Farrow filter evaluates four 8-tap branch filters on x[n-3+k] and
combines them in mu by Horner's rule (see the interface specification). Branch 0 is the unit
impulse, so mu = 0 returns the input sample exactly. ``rtl/gen/gen_farrow_table.py`` designs
the other 24 coefficients for the model's pulse and writes ``rtl/tbs_farrow_table_pkg.sv``.

The signal model is one rail of a random +/-1 code shaped by the pulse and sampled twice a
chip, which is what the converter delivers at 1440 MS/s. Its autocorrelation at any lag
follows from the pulse by numerical integration. For a given table the mean-square
interpolation error at each mu is then a quadratic form, and the coefficients are the
weighted least-squares solution over 256 values of mu. We reweight 30 times, raising the
weight where the error is largest, because the target is the worst mu and not the average.
The table is then rounded to 16 bits with scale 2^14. Its largest coefficient is -28,336.

``dv/study/farrow_error.py`` reads the committed table and measures the error at
mu = k/64, k = 0..63, in the resampler's exact integer arithmetic. The test signal is eight
rails of a pulse-shaped random code at random timing phases, 2,048 chips each, scaled to a
peak of 500 (rms 252) and rounded to chip samples. The reference is the continuous signal
at n + mu.

.. list-table:: Interpolation error, dB below the signal power
   :header-rows: 1

   * - measure
     - worst over mu = 1/64 .. 63/64
   * - table (floating-point arithmetic, unrounded input)
     - -60.9
   * - integer (exact arithmetic, less the input's own rounding)
     - -56.7 (at mu = 52/64)
   * - total (exact arithmetic on the rounded input)
     - -54.8

The integer figure is the filter's own, which contains the table's error and the rounding of
every output to a chip sample. It meets the -55 dB target at every mu. At this level the
output rounding alone is -58.8 dB, so a smaller signal will show a larger figure. The total
also contains the converter-side rounding of the input (-58.8 dB at mu = 0), which the error
budget counts separately as converter quantization. At mu = 0 the output equals the input
bit for bit.
