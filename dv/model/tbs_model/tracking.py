"""Behavioural closed-loop model of a tracking run: acquisition, loops, chips and captures.

The sample chain is the exact integer arithmetic of the front end, but the NCO words change
as the loops update them, so chips are produced period by period. Timing between the loops
and the chain is behavioural: an update takes effect a fixed number of beats after the beat
of the period's last chip. The elastic buffer counts its entries cycle by cycle.
"""

from collections import defaultdict, deque
from dataclasses import dataclass, field

import numpy as np

from . import acquisition
from .channel import SAMPLES_PER_BEAT, Channel, Path, converter_samples, pack_words, unpack_rails
from .core import accumulate, code_taps
from .frontend import PHASE_MASK, RunSettings, clamp, farrow, ingress, load_farrow_table, sin_cos
from .loops import STAGE_LOCKED, TrackingLoops, TrackSettings, fingers
from .pulse import raised_cosine

PAD = 16
LOOKAHEAD_BEATS = 3
FARROW_REACH = 5

# Six paths over ten chips, the first the strongest, with the peak tap at about half the CIR
# energy. The largest sample magnitude is about 90 LSB, which leaves room for noise.
SIX_PATHS = (
    Path(0.0, 27.0),
    Path(1.35, 19.5 * np.exp(1j * 2.1)),
    Path(2.8, 15.0 * np.exp(-1j * 0.7)),
    Path(4.45, 10.5 * np.exp(1j * 2.9)),
    Path(6.9, 6.75 * np.exp(-1j * 1.8)),
    Path(9.6, 4.5 * np.exp(1j * 0.4)),
)


def six_path_channel(**changes):
    return Channel(paths=list(SIX_PATHS), **changes)


class ElasticBuffer:
    """Entry counts of the elastic buffer under its registered admission rule.

    A chip offered in cycle c has its unit judged in cycle c + 1, is written in c + 2 and can
    leave from c + 3, at most two chips a cycle. Units that start in cycle c are judged in lane
    order against the free count at the start of c + 1, which does not yet hold the units
    judged a cycle earlier. Only the chips of open captures are offered.
    """

    ENTRIES = 39
    HELD_BACK = 7
    DEPARTURES = 2

    def __init__(self):
        self.cycle = None
        self.held = 0
        self.writes = defaultdict(int)
        self.split = set()
        self.offer_cycle = None
        self.offered = 0
        self.peak = 0

    def _advance(self, cycle):
        """Bring the held count to the start of `cycle`."""
        if self.cycle is None:
            self.cycle = cycle
        while self.cycle < cycle:
            written = self.writes.pop(self.cycle, 0)
            self.held -= min(self.DEPARTURES, self.held)
            self.held += written
            self.split.discard(self.cycle)
            self.cycle += 1
            self.peak = max(self.peak, self.held + self.writes.get(self.cycle, 0))

    def free(self, cycle):
        """F of the cycle: 39 less the held entries, less one while a pair waits for its second chip."""
        self._advance(cycle)
        return self.ENTRIES - self.held - (1 if cycle in self.split else 0)

    def offer(self, beats, length):
        """Judge one period of chips from bin 0, offered in cycles `beats`; returns the admitted mask."""
        admitted = np.zeros(length, dtype=bool)
        index = 0
        while index < length:
            size = 1 if index == length - 1 else 2
            cycle = int(beats[index])
            if cycle != self.offer_cycle:
                self.offer_cycle = cycle
                self.offered = 0

            # A slipped unit still counts in the sum of its cycle
            self.offered += size
            if self.free(cycle + 1) - self.HELD_BACK >= self.offered:
                admitted[index:index + size] = True
                for chip in range(index, index + size):
                    self.writes[int(beats[chip]) + 2] += 1
                if size == 2 and int(beats[index + 1]) != cycle:
                    self.split.add(cycle + 3)
            index += size
        return admitted


@dataclass
class TrackingCapture:
    """One capture: accumulated bins of the admitted chips and the slips it took."""

    first_period: int
    bins: tuple
    clean_bins: tuple = None
    slips: list = field(default_factory=list)
    chip_noise: float = None
    periods_done: int = 0
    lock_lost: bool = False
    missed: int = 0
    miss_run: bool = False


@dataclass
class TrackingRun:
    alignment: tuple
    lock_sample: int
    periods: list = field(default_factory=list)
    run_period: int = None
    loss_period: int = None
    captures: list = field(default_factory=list)
    acquisition: object = None


class Chain:
    """Ingress, derotator and Farrow resampler of one run, driven by loop updates."""

    def __init__(self, words, run, code_length, table, clean_words=None):
        self.run = run
        self.code_length = code_length
        self.table = table
        self.streams = [self._ingress(words)]
        if clean_words is not None:
            self.streams.append(self._ingress(clean_words))
        self.samples = self.streams[0][0].size
        self.rotated = [(np.zeros(self.samples + 2 * PAD, np.int64), np.zeros(self.samples + 2 * PAD, np.int64))
                        for _ in self.streams]

        self.theta = run.carrier_phase
        self.freq = 0
        self.rotated_beats = 0
        self.derotator_updates = deque()

        self.beat = 0
        self.instant = run.timing_phase
        self.rate = 0
        self.resampler_updates = deque()
        self.chip = 0
        self.half_sample = 0
        self.bin_delta = 0
        self.align_chip = None

    def _ingress(self, words):
        si, sq = unpack_rails(words)
        ci, _ = ingress(si, self.run.dc_offset_i)
        cq, _ = ingress(sq, self.run.dc_offset_q)
        return ci, cq

    @property
    def beats(self):
        return self.samples // SAMPLES_PER_BEAT

    def schedule(self, events, beat):
        for event in events:
            if 'derotator' in event:
                if beat < self.rotated_beats:
                    raise RuntimeError("update later than the derotated samples")
                self.derotator_updates.append((beat, *event['derotator']))
            if 'resampler' in event:
                self.resampler_updates.append((beat, *event['resampler']))

    # Derotator
    def _rotate_until(self, end):
        end = min(end, self.beats)
        while self.rotated_beats < end:
            beat = self.rotated_beats
            while self.derotator_updates and self.derotator_updates[0][0] <= beat:
                _, self.freq, correction = self.derotator_updates.popleft()
                self.theta += correction
            stop = end
            if self.derotator_updates:
                stop = min(stop, self.derotator_updates[0][0])
            step = (self.run.carrier_freq + self.freq) & PHASE_MASK
            count = stop - beat
            lanes = np.arange(count * SAMPLES_PER_BEAT, dtype=np.int64)
            theta = (self.theta + lanes * step) & PHASE_MASK
            first, last = beat * SAMPLES_PER_BEAT, stop * SAMPLES_PER_BEAT
            for (ci, cq), (ri, rq) in zip(self.streams, self.rotated):
                sin, cos = sin_cos(theta, tracking=True)
                xi, xq = ci[first:last], cq[first:last]
                ri[PAD + first:PAD + last] = clamp((xi * cos + xq * sin + 4096) >> 13)
                rq[PAD + first:PAD + last] = clamp((xq * cos - xi * sin + 4096) >> 13)
            self.theta = (self.theta + count * SAMPLES_PER_BEAT * step) & PHASE_MASK
            self.rotated_beats = stop

    # Timing NCO
    def align(self, beat, half_sample, bin_delta):
        """Acquired alignment: chips produced from this beat on are shifted and renumbered."""
        while self.beat < beat:
            self.next_instant()
        self.half_sample = half_sample
        self.bin_delta = bin_delta
        self.align_chip = self.chip

    def next_instant(self):
        """(chip number, beat, on-time instant, mid-chip instant), instants in samples << 32."""
        while self.instant >= SAMPLES_PER_BEAT << 32:
            self.instant -= SAMPLES_PER_BEAT << 32
            self.beat += 1
            while self.resampler_updates and self.resampler_updates[0][0] <= self.beat:
                _, self.rate, correction = self.resampler_updates.popleft()
                self.instant += correction
        step = self.run.timing_step + self.rate
        at = ((self.beat * SAMPLES_PER_BEAT + self.half_sample) << 32) + self.instant
        out = (self.chip, self.beat, at, at + (step >> 1))
        self.instant += step
        self.chip += 1
        return out

    def bin_of(self, chip):
        return (chip + self.bin_delta) % self.code_length

    def values(self, instants):
        """Farrow outputs at the instants, one (ontime, midchip) complex array per stream."""
        instants = np.asarray(instants, dtype=np.int64)
        last = int(instants.max() >> 32) + FARROW_REACH
        if (last // SAMPLES_PER_BEAT) + 1 > self.beats:
            raise EOFError("converter stream ends")
        self._rotate_until(last // SAMPLES_PER_BEAT + 1)
        n = (instants >> 32) + PAD
        mu16 = (instants & 0xFFFFFFFF) >> 16
        out = []
        for ri, rq in self.rotated:
            yi, _ = farrow(self.table, ri, n, mu16)
            yq, _ = farrow(self.table, rq, n, mu16)
            out.append(yi + 1j * yq)
        return out


def acquire_alignment(words, code, acq_settings, run):
    """Acquisition on the ingress samples: (half sample, bin delta, last sample read, result)."""
    si, sq = unpack_rails(words)
    ci, _ = ingress(si, run.dc_offset_i)
    cq, _ = ingress(sq, run.dc_offset_q)
    result = acquisition.acquire(ci + 1j * cq, code, acq_settings)
    if not result.locked:
        raise RuntimeError("acquisition did not lock")
    half, delta = acquisition.alignment(result.phase, code.size)
    return half, delta, acquisition.dwell_last_sample(result.lock_dwell, acq_settings), result


def run_tracking(words, code, track=None, run=None, acq_settings=None, periods=256, captures=1, latency=24,
                 alignment=None, lock_sample=None, clean_words=None, max_pull_in=2000, table=None):
    """Closed-loop tracking run on a converter word stream (one valid word a cycle from the run start).

    Returns a TrackingRun with a log entry per period and up to `captures` captures of
    `periods` periods back to back from the first bin 0 after both locks. clean_words is an
    optional noise-free twin that follows the same NCO trajectory.
    """
    code = np.asarray(code, dtype=np.int64)
    length = code.size
    track = track or TrackSettings()
    run = run or RunSettings(tracking=True)
    acq_settings = acq_settings or acquisition.AcqSettings()
    table = load_farrow_table() if table is None else table

    result = None
    noise = None
    if alignment is None:
        half, delta, lock_sample, result = acquire_alignment(words, code, acq_settings, run)
        noise = result.noise
    else:
        half, delta = alignment
        lock_sample = lock_sample or 0
    out = TrackingRun(alignment=(half, delta), lock_sample=lock_sample, acquisition=result)

    if latency <= LOOKAHEAD_BEATS:
        raise ValueError("an update must land after the samples the period's last chip reads")
    chain = Chain(words, run, length, table, clean_words)
    chain.align(lock_sample // SAMPLES_PER_BEAT + 1 + latency, half, delta)
    loops = TrackingLoops(track, length)
    chain.schedule(loops.start(), chain.beat)

    # Chips up to the first aligned chip of code phase 0, keeping the previous mid-chip value
    previous = chain.next_instant()
    while chain.bin_of(previous[0] + 1) != 0 or previous[0] + 1 < chain.align_chip:
        previous = chain.next_instant()
    previous_mid = chain.values([previous[2], previous[3]])[0][1]

    elastic = ElasticBuffer()
    misses = 0
    open_capture = None
    period = 0
    try:
        while len(out.captures) < captures:
            if out.run_period is None and period > max_pull_in:
                raise RuntimeError("no lock within the pull-in limit")

            chips = [chain.next_instant() for _ in range(length)]
            _, beat, ontime_at, mid_at = (np.array(v, dtype=np.int64) for v in zip(*chips))
            values = chain.values(np.concatenate([ontime_at, mid_at]))
            ontime, midchip = values[0][:length], values[0][length:]

            prompt, early, late = fingers(ontime, midchip, previous_mid, code)
            events = loops.period(prompt, early, late)
            chain.schedule(events, int(beat[-1]) + latency)
            merged = {k: v for e in events for k, v in e.items()}
            out.periods.append(dict(merged, freq=loops.freq, rate=loops.rate, stage=loops.stage,
                                    carrier_lock=loops.carrier_lock, code_lock=loops.code_lock,
                                    first_beat=int(beat[0]), last_beat=int(beat[-1])))

            # Elastic buffer, one unit per bin pair, for the chips of an open capture
            admitted = np.ones(length, dtype=bool)
            if open_capture is not None:
                admitted = elastic.offer(beat, length)
                for index in range(0, length, 2):
                    if not admitted[index]:
                        open_capture['slips'].append((period - open_capture['first'], index))

            if open_capture is not None:
                for key, stream in zip(('sums', 'clean'), values):
                    part = [stream[:length][admitted], stream[length:][admitted]]
                    bins = np.nonzero(admitted)[0]
                    add = accumulate(bins, part[0].real, part[0].imag, part[1].real, part[1].imag, length)
                    open_capture[key] = tuple(a + b for a, b in zip(open_capture[key], add))
                if len(values) > 1:
                    open_capture['noise'] += float(np.sum(np.abs(values[0][:length] - values[1][:length]) ** 2))
                open_capture['done'] += 1

            # Loss count of the acquisition, on the prompt power of every period
            if noise is not None:
                missed = acquisition.period_misses(merged['prompt_power'], noise, length, acq_settings)
                out.periods[-1]['missed'] = missed
                misses = misses + 1 if missed else 0
                if open_capture is not None and missed:
                    open_capture['missed'] += 1
                if misses >= acq_settings.loss_used:
                    out.loss_period = period

            if open_capture is not None and (open_capture['done'] == periods or out.loss_period is not None):
                done = open_capture['done']
                out.captures.append(TrackingCapture(
                    first_period=open_capture['first'], bins=open_capture['sums'],
                    clean_bins=open_capture['clean'] if len(values) > 1 else None,
                    slips=open_capture['slips'],
                    chip_noise=open_capture['noise'] / (done * length) if len(values) > 1 else None,
                    periods_done=done, lock_lost=out.loss_period is not None, missed=open_capture['missed'],
                    miss_run=misses > 0))
                open_capture = None
            if out.loss_period is not None:
                break

            period += 1
            if out.run_period is None and loops.stage == STAGE_LOCKED:
                out.run_period = period
            if out.run_period is not None and open_capture is None and len(out.captures) < captures:
                zero = tuple(np.zeros(length, np.int64) for _ in range(4))
                open_capture = dict(first=period, sums=zero, clean=zero, slips=[], noise=0.0, done=0, missed=0)

            previous_mid = midchip[-1]
    except EOFError:
        pass
    return out


def period_at(run, beat):
    """Fractional period index of the chip stream at a beat from the run start."""
    starts = np.array([entry['first_beat'] for entry in run.periods], dtype=float)
    return float(np.interp(beat, starts, np.arange(starts.size)))


# Scenario helpers
def converter_stream(code, channel, beats):
    """Noisy and noise-free converter words for the channel, the same apart from the noise."""
    noisy = pack_words(converter_samples(code, channel, SAMPLES_PER_BEAT * beats))
    if channel.noise_rms == 0:
        return noisy, None
    quiet = Channel(paths=channel.paths, roll_off=channel.roll_off, carrier_offset_hz=channel.carrier_offset_hz,
                    carrier_phase=channel.carrier_phase, clock_ppm=channel.clock_ppm)
    return noisy, pack_words(converter_samples(code, quiet, SAMPLES_PER_BEAT * beats))


def beats_needed(code_length, periods, captures=1, pull_in=400):
    return (code_length * (periods * captures + pull_in)) // 2 + 20000


def floor_removed_taps(bins, code):
    r_i, r_q, _, _, _ = code_taps(bins, code, True)
    return r_i + 1j * r_q


def plain_taps(bins, code):
    r_i, r_q, _, _, _ = code_taps(bins, code, False)
    return r_i + 1j * r_q


def half_chip_taps(bins, code, floor_removal=True):
    """The half-chip CIR R[0], M[0], R[1], M[1], ... of one code."""
    r_i, r_q, m_i, m_q, _ = code_taps(bins, code, floor_removal)
    out = np.empty(2 * r_i.size, dtype=complex)
    out[0::2] = r_i + 1j * r_q
    out[1::2] = m_i + 1j * m_q
    return out


# Error metric
def ideal_cir(paths, code_length, delay, roll_off=None, step=1.0):
    """Noise-free channel, circular over the period, tap t at t * step + delay chips.

    step is 1 for the chip grid, giving code_length taps, and 0.5 for the half-chip grid,
    giving twice as many.
    """
    taps = np.arange(round(code_length / step), dtype=float) * step
    out = np.zeros(taps.size, dtype=complex)
    for path in paths:
        local = taps - path.delay - delay
        local = (local + code_length / 2) % code_length - code_length / 2
        out += path.amplitude * (raised_cosine(local) if roll_off is None else raised_cosine(local, roll_off))
    return out


def plain_cir(ideal):
    """Correlation without floor removal of an m-sequence capture, per period, for a CIR h."""
    return (ideal.size + 1) * ideal - ideal.sum()


def fit_cir(taps, paths, plain=False, search=(-1.0, 1.0), spacing=1.0):
    """Least-squares fit of one common delay and one complex gain to the ideal CIR.

    Returns (delay, gain, error ratio, residual energy). The error ratio is the residual
    energy over the peak tap power of the measured CIR. With plain set the ideal is taken
    through the correlation without floor removal. spacing is the tap spacing in chips (0.5
    for a half-chip CIR).
    """
    if plain and spacing != 1.0:
        raise ValueError("the plain correlation is modelled on the chip grid only")
    taps = np.asarray(taps, dtype=complex)
    length = round(taps.size * spacing)
    peak = np.max(np.abs(taps) ** 2)
    strongest = max(paths, key=lambda path: abs(path.amplitude))
    centre = int(np.argmax(np.abs(taps))) * spacing - strongest.delay

    def residual(delay):
        model = ideal_cir(paths, length, delay, step=spacing)
        if plain:
            model = plain_cir(model)
        gain = np.vdot(model, taps) / np.vdot(model, model)
        return float(np.sum(np.abs(taps - gain * model) ** 2)), gain

    grid = np.linspace(centre + search[0], centre + search[1], 81)
    best = min(grid, key=lambda d: residual(d)[0])
    step = grid[1] - grid[0]
    for _ in range(40):
        step /= 2
        best = min((best - step, best, best + step), key=lambda d: residual(d)[0])
    error, gain = residual(best)
    return best, gain, error / peak, error


def chip_amplitude(removed, paths, periods):
    """Amplitude per chip of the strongest path, from a floor-removed capture of an m-sequence."""
    delay, gain, _, _ = fit_cir(removed, paths)
    ideal = ideal_cir(paths, removed.size, delay)
    return float(np.max(np.abs(gain * ideal))) / (periods * (removed.size + 1))


def processing_gain(plain, paths, periods, chip_noise, reference_amplitude):
    """Processing gain in dB on a plain (no floor removal) capture of an m-sequence.

    The output SNR is the strongest path's fitted peak over the per-tap noise left after the
    fit. The input SNR is the zero-offset reference amplitude per chip over the noise per
    chip of the chip stream.
    """
    plain = np.asarray(plain, dtype=complex)
    length = plain.size
    delay, gain, _, residual = fit_cir(plain, paths, plain=True)
    tap_noise = residual / (length - 2)
    amplitude = float(np.max(np.abs(gain * ideal_cir(paths, length, delay)))) / periods
    snr_out = (periods * length * amplitude) ** 2 / tap_noise
    snr_in = reference_amplitude ** 2 / chip_noise
    return 10 * np.log10(snr_out / snr_in)


def farrow_noise_gain(table=None, points=256):
    """Noise gain of the Farrow filter, sum of squared taps, averaged over mu."""
    table = load_farrow_table() if table is None else table
    mu = (np.arange(points) + 0.5) / points
    taps = (mu[:, None] ** np.arange(4)[None, :]) @ table / 16384.0
    return float(np.mean(np.sum(taps ** 2, axis=1)))


def peak_tap_share(paths, code_length, delay=0.0):
    cir = ideal_cir(paths, code_length, delay)
    power = np.abs(cir) ** 2
    return float(power.max() / power.sum())
