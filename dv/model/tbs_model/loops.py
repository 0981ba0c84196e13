"""Tracking-loop arithmetic: fingers, CORDIC, discriminators, loop filters and the lock monitor."""

import math
from dataclasses import dataclass

import numpy as np

CORDIC_ANGLES = [round(math.atan(2.0 ** -i) * 65536 / (2 * math.pi)) for i in range(16)]
CORDIC_LIMIT = 16384
HALF_TURN = 32768
LOCK_UPDATES = 4
LOG2_PERIODS_MAX = 7

STAGE_OFF = 0
STAGE_FLL = 1
STAGE_PULL = 2
STAGE_LOCKED = 3


def wrap(value, bits):
    mask = (1 << bits) - 1
    value &= mask
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def rails(vector):
    if isinstance(vector, tuple):
        return int(vector[0]), int(vector[1])
    return int(vector.real), int(vector.imag)


def cordic(x, y):
    """Vectoring CORDIC on 16-bit signed (x, y): (signed 16-bit angle, magnitude X >> 4)."""
    x, y = int(x), int(y)
    z = 0
    if x < 0:
        x, y, z = -x, -y, HALF_TURN
    big_x, big_y = x << 4, y << 4
    for i, step in enumerate(CORDIC_ANGLES):
        if big_y >= 0:
            big_x, big_y, z = big_x + (big_y >> i), big_y - (big_x >> i), z + step
        else:
            big_x, big_y, z = big_x - (big_y >> i), big_y + (big_x >> i), z - step
    return wrap(z, 16), big_x >> 4


def normalize(vectors):
    """Common right shift that brings every rail into -16384..16383, and the shifted vectors."""
    pairs = [rails(v) for v in vectors]
    shift = 0
    for re, im in pairs:
        for value in (re, im):
            while not -CORDIC_LIMIT <= value >> shift < CORDIC_LIMIT:
                shift += 1
    return shift, [complex(re >> shift, im >> shift) for re, im in pairs]


def fingers(ontime, midchip, previous_midchip, code):
    """Prompt, early and late sums of one period. Chip k of the inputs sits on code phase k."""
    code = np.asarray(code, dtype=np.int64)
    ontime = np.asarray(ontime)
    midchip = np.asarray(midchip)
    early_source = np.concatenate([np.asarray([previous_midchip]), midchip[:-1]])

    def finger(values):
        re = int(np.dot(np.real(values).astype(np.int64), code))
        im = int(np.dot(np.imag(values).astype(np.int64), code))
        return complex(re, im)

    return finger(ontime), finger(early_source), finger(midchip)


@dataclass
class TrackSettings:
    log2_periods: int = 2
    fll_enable: int = 1
    pll_proportional: int = 6
    pll_integral: int = 12
    dll_proportional: int = 6
    dll_integral: int = 12
    fll_shift: int = 8
    carrier_threshold: int = 0x200
    code_threshold: int = 0x800

    @classmethod
    def from_registers(cls, regs):
        """From a {offset: value} map of written registers; others take reset values."""
        def reg(offset, reset):
            return regs.get(offset, reset)

        control = reg(0x180, 0x11)
        pll = reg(0x184, 0xE01)
        dll = reg(0x188, 0xD01)
        threshold = reg(0x190, 0x08000200)
        return cls(
            log2_periods=control & 0xF, fll_enable=(control >> 4) & 1,
            pll_proportional=pll & 0x1F, pll_integral=(pll >> 8) & 0x1F,
            dll_proportional=dll & 0x1F, dll_integral=(dll >> 8) & 0x1F,
            fll_shift=reg(0x18C, 0x1) & 0x1F,
            carrier_threshold=threshold & 0xFFFF, code_threshold=(threshold >> 16) & 0xFFFF)

    def registers(self):
        """The register writes that program these settings."""
        return {
            0x180: (self.log2_periods & 0xF) | ((self.fll_enable & 1) << 4),
            0x184: (self.pll_proportional & 0x1F) | ((self.pll_integral & 0x1F) << 8),
            0x188: (self.dll_proportional & 0x1F) | ((self.dll_integral & 0x1F) << 8),
            0x18C: self.fll_shift & 0x1F,
            0x190: (self.carrier_threshold & 0xFFFF) | ((self.code_threshold & 0xFFFF) << 16),
        }


class LockCounter:
    """Set after four consecutive updates inside the threshold, cleared after four outside."""

    def __init__(self):
        self.locked = False
        self.run = 0

    def update(self, inside):
        if inside != self.locked:
            self.run += 1
            if self.run >= LOCK_UPDATES:
                self.locked = inside
                self.run = 0
        else:
            self.run = 0
        return self.locked


class TrackingLoops:
    """Loops of one run, fed with the finger sums of each aligned period in order.

    period() returns the period's events in the order they happen. Every event is a dict:
    'prompt_power' for each period, then for an FLL period with a discriminator 'df' with
    'derotator' (F, 0), or at the end of an update block 'dp', 'dd', 'derotator' (F, phase)
    and 'resampler' (R, phase), then any of 'stage', 'carrier_lock' and 'code_lock' that
    changed.
    """

    def __init__(self, settings, code_length):
        self.settings = settings
        self.code_length = code_length
        self.log2_bins = (2 * code_length - 1).bit_length()
        self.start()

    def start(self):
        """Run start: clear the state. Returns the zero-correction update the loops send."""
        self.freq = 0
        self.rate = 0
        self.stage = STAGE_FLL if self.settings.fll_enable else STAGE_PULL
        self.previous_angle = None
        self.fll_run = 0
        self.sums = [0j, 0j, 0j]
        self.summed = 0
        self.carrier = LockCounter()
        self.code = LockCounter()
        self.last_dp = 0
        self.last_dd = 0
        return [{'derotator': (0, 0), 'resampler': (0, 0), 'stage': self.stage}]

    @property
    def carrier_lock(self):
        return self.carrier.locked

    @property
    def code_lock(self):
        return self.code.locked

    @property
    def periods_per_update(self):
        return 1 << min(self.settings.log2_periods, LOG2_PERIODS_MAX)

    def period(self, prompt, early, late):
        re, im = rails(prompt)
        events = [{'prompt_power': re * re + im * im}]
        before = (self.stage, self.carrier.locked, self.code.locked)

        if self.stage == STAGE_FLL:
            events += self._fll(prompt)
        else:
            self.sums = [total + complex(*rails(v)) for total, v in zip(self.sums, (prompt, early, late))]
            self.summed += 1
            if self.summed == self.periods_per_update:
                events += self._update()

        changed = {}
        for key, old, new in zip(('stage', 'carrier_lock', 'code_lock'), before,
                                 (self.stage, self.carrier.locked, self.code.locked)):
            if old != new:
                changed[key] = new
        if changed:
            events.append(changed)
        return events

    def _fll(self, prompt):
        _, (shifted,) = normalize([prompt])
        angle, _ = cordic(shifted.real, shifted.imag)
        previous, self.previous_angle = self.previous_angle, angle
        if previous is None:
            return []

        df = wrap(angle - previous, 16)
        self.freq = wrap(self.freq + ((df << 16) >> (self.log2_bins + self.settings.fll_shift)), 32)
        self.fll_run = self.fll_run + 1 if abs(df) <= self.settings.carrier_threshold else 0
        if self.fll_run >= LOCK_UPDATES:
            self.stage = STAGE_PULL
        return [{'df': df, 'derotator': (self.freq, 0)}]

    def _update(self):
        settings = self.settings
        _, (prompt, early, late) = normalize(self.sums)
        self.sums = [0j, 0j, 0j]
        self.summed = 0

        dp, prompt_magnitude = cordic(prompt.real, prompt.imag)
        _, early_magnitude = cordic(early.real, early.imag)
        _, late_magnitude = cordic(late.real, late.imag)
        if prompt_magnitude == 0:
            dd = 0
        else:
            leading = prompt_magnitude.bit_length() - 1
            dd = saturate(((late_magnitude - early_magnitude) << 14) >> leading, 16)

        self.freq = wrap(self.freq + ((dp << 16) >> settings.pll_integral), 32)
        carrier_phase = (dp << 16) >> settings.pll_proportional
        self.rate = wrap(self.rate + ((dd << 16) >> settings.dll_integral), 32)
        timing_phase = (dd << 16) >> settings.dll_proportional
        self.last_dp, self.last_dd = dp, dd

        self.carrier.update(abs(dp) <= settings.carrier_threshold)
        self.code.update(abs(dd) <= settings.code_threshold)
        self.stage = STAGE_LOCKED if self.carrier.locked and self.code.locked else STAGE_PULL
        return [{'dp': dp, 'dd': dd, 'derotator': (self.freq, carrier_phase),
                 'resampler': (self.rate, timing_phase)}]
