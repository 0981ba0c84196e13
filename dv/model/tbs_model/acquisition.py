"""Code-phase acquisition: segmented half-chip search, verification, lock and loss counts."""

from dataclasses import dataclass, field

import numpy as np

from .channel import unpack_rails

LANES = 32
SEGMENT_CHIPS = 31
FIRST_SLOT = 32
GAP_SLOTS = 32
SLIP_CHIPS = 16
FACTOR_ONE = 1 << 8
NOISE_FRACTION = 8
NOISE_READ_MAX = (1 << 32) - 1
CHIP_MAX = 511

# Register reset values
ACQ_CONTROL_RESET = 0x00000004
ACQ_DETECT_RESET = 0x00000400
ACQ_BIT_RESET = 0x00000200
ACQ_COUNTS_RESET = 0x00040303

# ACQ_STATUS state field
STATE_IDLE = 0
STATE_SEARCH = 1
STATE_VERIFY = 2
STATE_LOCKED = 3


@dataclass
class AcqSettings:
    segments: int = 4
    detect: int = 0x400
    bit: int = 0x200
    lock_count: int = 3
    loss_count: int = 3
    noise_shift: int = 4

    @classmethod
    def from_registers(cls, regs):
        """Settings from register values keyed by name; a missing register takes its reset value."""
        control = regs.get("ACQ_CONTROL", ACQ_CONTROL_RESET)
        detect = regs.get("ACQ_DETECT", ACQ_DETECT_RESET)
        bit = regs.get("ACQ_BIT", ACQ_BIT_RESET)
        counts = regs.get("ACQ_COUNTS", ACQ_COUNTS_RESET)
        return cls(segments=control & 0xF, detect=detect & 0xFFFF, bit=bit & 0xFFFF,
                   lock_count=counts & 0xFF, loss_count=(counts >> 8) & 0xFF,
                   noise_shift=(counts >> 16) & 0xF)

    def registers(self):
        return {
            "ACQ_CONTROL": self.segments & 0xF,
            "ACQ_DETECT": self.detect & 0xFFFF,
            "ACQ_BIT": self.bit & 0xFFFF,
            "ACQ_COUNTS": (self.lock_count & 0xFF) | (self.loss_count & 0xFF) << 8
            | (self.noise_shift & 0xF) << 16,
        }

    @property
    def segments_used(self):
        return (self.segments & 0xF) or 1

    @property
    def lock_used(self):
        return (self.lock_count & 0xFF) or 1

    @property
    def loss_used(self):
        return (self.loss_count & 0xFF) or 1

    @property
    def active_slots(self):
        return SEGMENT_CHIPS * self.segments_used

    @property
    def dwell_slots(self):
        return self.active_slots + GAP_SLOTS


@dataclass
class Dwell:
    index: int
    kind: str
    first_slot: int
    replica_start: int
    energy: list
    mean: int
    noise_before: object
    noise_after: int
    detected_lane: object
    run_count: int

    def phase(self, lane, code_length):
        return (2 * self.first_slot + lane - 2 * self.replica_start) % (2 * code_length)


@dataclass
class AcqResult:
    dwells: list = field(default_factory=list)
    locked: bool = False
    lock_dwell: object = None
    phase: object = None
    noise: object = None
    held_lane: object = None

    @property
    def state(self):
        """ACQ_STATUS state after the last dwell."""
        if self.locked:
            return STATE_LOCKED
        if not self.dwells:
            return STATE_SEARCH
        last = self.dwells[-1]
        return STATE_VERIFY if last.detected_lane is not None and last.index > 0 else STATE_SEARCH

    @property
    def run_count(self):
        return self.dwells[-1].run_count if self.dwells else 0

    @property
    def noise_register(self):
        return min(self.noise >> NOISE_FRACTION, NOISE_READ_MAX) if self.noise is not None else 0


def allowed_dwells(code_length, settings):
    """Dwells from the run start within which a cold-acquisition trial must lock."""
    sweep = -(-2 * code_length // LANES)
    return 2 * sweep + 2 * settings.lock_used + 1


def dwell_first_slot(index, settings):
    return FIRST_SLOT + index * settings.dwell_slots


def dwell_last_sample(index, settings):
    """Latest sample a dwell reads (lane 31 of its last chip)."""
    return 2 * (dwell_first_slot(index, settings) + settings.active_slots - 1) + LANES - 1


def replica_gap(next_kind):
    # The search gap slips the replica 16 chips behind the samples, which moves the lanes on by
    # 32 half chips. Ahead of a verification dwell the replica keeps running, so the phase holds.
    return GAP_SLOTS - SLIP_CHIPS if next_kind == "search" else GAP_SLOTS


def _rails(samples):
    if isinstance(samples, tuple):
        real, imag = samples
    else:
        values = np.asarray(samples)
        real, imag = values.real, values.imag
    real = np.asarray(real)
    imag = np.asarray(imag)
    if real.dtype.kind == "f":
        real = np.rint(real)
        imag = np.rint(imag)
    return real.astype(np.int64), imag.astype(np.int64)


def dwell_energy(real, imag, code, first_slot, replica_start, segments):
    """E[h] for the 32 lanes of one dwell, as Python ints."""
    length = code.size
    chips = SEGMENT_CHIPS * segments
    k = np.arange(chips)
    index = 2 * (first_slot + k)[:, None] + np.arange(LANES)[None, :]
    replica = code[(replica_start + k) % length][:, None]
    sum_i = (real[index] * replica).reshape(segments, SEGMENT_CHIPS, LANES).sum(axis=1)
    sum_q = (imag[index] * replica).reshape(segments, SEGMENT_CHIPS, LANES).sum(axis=1)
    energy = (sum_i * sum_i + sum_q * sum_q).sum(axis=0)
    return [int(value) for value in energy]


def acquire(samples, code, settings, max_dwells=None):
    """Run the search on chip samples x[n] numbered from the run-start beat.

    Stops at lock, after max_dwells dwells, or when the samples run out before a dwell ends.
    """
    real, imag = _rails(samples)
    code = np.asarray(code, dtype=np.int64)
    length = code.size
    segments = settings.segments_used
    result = AcqResult()

    noise = None
    kind = "search"
    held_lane = None
    run_count = 0
    first_slot = FIRST_SLOT
    replica_start = 0
    index = 0
    while max_dwells is None or index < max_dwells:
        if dwell_last_sample(index, settings) >= real.size:
            break
        energy = dwell_energy(real, imag, code, first_slot, replica_start, segments)
        mean = sum(energy) >> 5
        noise_before = noise
        detected = None

        # Noise set, compare, update
        if index == 0:
            noise = mean << NOISE_FRACTION
            next_kind = "search"
        elif kind == "search":
            threshold = settings.detect * noise
            hits = [lane for lane in range(LANES) if energy[lane] << 16 > threshold]
            if hits:
                detected = max(hits, key=lambda lane: (energy[lane], -lane))
                held_lane = detected
                run_count = 1
            noise = noise + (((mean << NOISE_FRACTION) - noise) >> settings.noise_shift)
            next_kind = "verify" if hits else "search"
        else:
            if energy[held_lane] << 16 > settings.detect * noise:
                detected = held_lane
                run_count += 1
                next_kind = "verify"
            else:
                run_count = 0
                next_kind = "search"

        result.dwells.append(Dwell(index, kind, first_slot, replica_start, energy, mean, noise_before,
                                   noise, detected, run_count))

        # Lock
        if detected is not None and run_count >= settings.lock_used:
            result.locked = True
            result.lock_dwell = index
            result.held_lane = held_lane
            result.phase = (2 * first_slot + held_lane - 2 * replica_start) % (2 * length)
            break

        replica_start = (replica_start + settings.active_slots + replica_gap(next_kind)) % length
        first_slot += settings.dwell_slots
        kind = next_kind
        index += 1

    result.noise = noise
    return result


def alignment(phase, code_length):
    """Half-sample bit and bin delta handed to the resampler for an acquired phase."""
    return phase % 2, (code_length - phase // 2) % code_length


def period_misses(prompt_power, noise, code_length, settings):
    return (int(prompt_power) * SEGMENT_CHIPS * settings.segments_used << 16
            <= settings.bit * int(noise) * code_length)


def miss_factor(prompt_power, noise, code_length, segments):
    """Smallest ACQ_BIT factor (unsigned 8.8 as a real) at which a period of this prompt power misses."""
    return int(prompt_power) * SEGMENT_CHIPS * segments * 256 / (int(noise) * code_length)


def run_probability(miss, run_length, periods):
    """Probability that `periods` independent periods, each missing with probability `miss`,
    hold at least one run of `run_length` consecutive misses."""
    # State i counts the consecutive misses so far, and state run_length absorbs
    step = np.zeros((run_length + 1, run_length + 1))
    step[:run_length, 0] = 1.0 - miss
    for count in range(run_length):
        step[count, count + 1] = miss
    step[run_length, run_length] = 1.0
    state = np.linalg.matrix_power(step, periods)[0]
    return float(state[run_length])


def loss_period(prompt_powers, noise, code_length, settings):
    """Index of the period at which the loss count drops lock, or None."""
    misses = 0
    for period, power in enumerate(prompt_powers):
        if period_misses(power, noise, code_length, settings):
            misses += 1
            if misses >= settings.loss_used:
                return period
        else:
            misses = 0
    return None


def ingress_chips(words, dc=(0, 0)):
    """Ingress chip samples clamp(4s - dc) of converter words, four a word."""
    i, q = unpack_rails(words)
    chip_i = np.clip(4 * i - dc[0], -CHIP_MAX, CHIP_MAX)
    chip_q = np.clip(4 * q - dc[1], -CHIP_MAX, CHIP_MAX)
    return chip_i + 1j * chip_q
