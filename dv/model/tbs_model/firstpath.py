"""First-path estimator on the half-chip CIR, the behavioural reference of the study's algorithm."""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .pulse import ROLL_OFF, SPAN_CHIPS, raised_cosine, raised_cosine_slope

FRACTION = 64
HALF = FRACTION // 2
SPAN = SPAN_CHIPS * FRACTION
TABLE_REACH = 2 * SPAN
PULSE_SCALE = 1 << 14
SLOPE_SCALE = 1 << 12
TAP_BITS = 14
MASK_FIRST = 3
RANGE_SHIFT = 12
MASK_LAST = 2 * SPAN_CHIPS
AMPLITUDE_HALF_WIDTH = 2 * SPAN_CHIPS + 1


@lru_cache(maxsize=None)
def sidelobe_mask(roll_off=ROLL_OFF):
    """Power-of-two sidelobe mask for a tap j = 3..16 half-chips before a later tap.

    Entry j bounds p(j/2 + u)^2 / p(u)^2 for a path within a quarter chip of the later tap,
    doubled for noise on the sidelobe and rounded up to a power of two.
    """
    u = np.linspace(-0.25, 0.25, 33)
    mask = []
    for j in range(MASK_FIRST, MASK_LAST + 1):
        ratio = np.max(raised_cosine(j / 2 + u, roll_off) ** 2 / raised_cosine(u, roll_off) ** 2)
        mask.append(2.0 ** np.ceil(np.log2(max(2.0 * ratio, 2.0 ** -30))))
    return np.array(mask)


@lru_cache(maxsize=None)
def pulse_tables(roll_off=ROLL_OFF, fixed_point=False):
    """Pulse and slope at offsets -TABLE_REACH..TABLE_REACH in 1/64 chip, zero past the span."""
    offsets = np.arange(-TABLE_REACH, TABLE_REACH + 1) / FRACTION
    pulse = raised_cosine(offsets, roll_off)
    slope = raised_cosine_slope(offsets, roll_off) * (np.abs(offsets) <= SPAN_CHIPS)
    if fixed_point:
        pulse = np.round(pulse * PULSE_SCALE)
        slope = np.round(slope * SLOPE_SCALE)
    return pulse, slope


@dataclass
class FirstPath:
    """Result for one code: delays in 1/64 chip from on-time tap 0."""

    delay: int
    earlier_path: bool
    peak_delay: int


class FirstPathEstimator:
    """Threshold, search back, pulse-shape interpolation and two-path refinement.

    factor and window_chips are FP_CONTROL's threshold factor and search-back window.
    half_width is the number of half-chip taps each side of a path that the delay search
    uses, iterations the number of refinement rounds. With fixed_point set the taps are
    normalized to TAP_BITS and the pulse tables rounded, as hardware would hold them.
    """

    def __init__(self, roll_off=ROLL_OFF, factor=24.0, window_chips=32, half_width=8,
                 iterations=4, fixed_point=False):
        self.factor = factor
        self.window = window_chips
        self.half_width = half_width
        self.iterations = iterations
        self.fixed_point = fixed_point
        self.pulse, self.slope = pulse_tables(roll_off, fixed_point)
        self.mask = sidelobe_mask(roll_off)
        self.energy = float(np.sum(self.pulse[TABLE_REACH % HALF::HALF] ** 2))
        if fixed_point:
            self.energy /= PULSE_SCALE
        self.candidates = np.arange(-HALF, HALF + 1)

    def _lookup(self, table, offset):
        return table[offset + TABLE_REACH]

    def _delay(self, cir, start, reference):
        """Bisection on the slope of the pulse-matched correlation, over start +/- half a chip."""
        centre = (start + HALF // 2) // HALF
        index = np.arange(centre - self.half_width, centre + self.half_width + 1)
        taps = cir[index % cir.size]
        offsets = index[None, :] * HALF - (start + self.candidates)[:, None]
        slope = np.real(reference * (self._lookup(self.slope, offsets) @ taps))

        # The slope is evaluated at every candidate at once, the bisection only reads it
        low, high = 0, 2 * HALF
        while high - low > 1:
            middle = (low + high) // 2
            if slope[middle] < 0:
                low = middle
            else:
                high = middle
        pair = self._lookup(self.pulse, index[None, :] * HALF - (start + self.candidates[[low, high]])[:, None])
        at_low, at_high = np.real(reference * (pair @ taps))
        return start + self.candidates[low if at_low >= at_high else high]

    def _window(self, size, delay):
        index = np.arange(delay // HALF - AMPLITUDE_HALF_WIDTH, delay // HALF + AMPLITUDE_HALF_WIDTH + 1)
        return index, self._lookup(self.pulse, index * HALF - delay)

    def _amplitude(self, cir, delay):
        index, shape = self._window(cir.size, delay)
        value = np.sum(cir[index % cir.size] * shape) / self.energy
        if self.fixed_point:
            value = np.round(value.real) + 1j * np.round(value.imag)
        return value

    def _without(self, cir, delay, amplitude):
        index, shape = self._window(cir.size, delay)
        value = amplitude * shape
        if self.fixed_point:
            value = value / PULSE_SCALE
            value = np.round(value.real) + 1j * np.round(value.imag)
        out = cir.copy()
        np.subtract.at(out, index % cir.size, value)
        return out

    def _normalize(self, cir, peak, noise_mean):
        if not self.fixed_point:
            return cir, noise_mean
        top = int(max(abs(cir[peak].real), abs(cir[peak].imag)))
        shift = max(0, top.bit_length() - TAP_BITS)
        cir = np.floor(cir.real / 2 ** shift) + 1j * np.floor(cir.imag / 2 ** shift)
        return cir, noise_mean / 4.0 ** shift

    def _search_back(self, residual, peak, peak_power, noise_mean, floor=None):
        """Earliest tap in the window over the threshold and over the sidelobe mask, from `floor` on if given."""
        size = residual.size
        power = np.abs(residual) ** 2
        start = peak - 2 * self.window if floor is None else max(floor, peak - 2 * self.window)
        taps = np.arange(start, peak - 1)
        if taps.size == 0:
            return None
        level = power[taps % size]
        later = power[(taps[:, None] + np.arange(MASK_FIRST, MASK_LAST + 1)[None, :]) % size]
        # The floor under the peak keeps the cancellation residue of a strong path out of the
        # search when the noise is far below it
        threshold = max(self.factor * noise_mean, peak_power / 2 ** RANGE_SHIFT)
        accept = (level > threshold) & np.all(level[:, None] >= self.mask * later, axis=1)
        hits = np.nonzero(accept)[0]
        if hits.size == 0:
            return None
        first = int(taps[hits[0]])

        # Walk up to the top of the lobe, never onto the peak's own taps
        for _ in range(3):
            if first + 1 < peak - 1 and power[(first + 1) % size] > power[first % size]:
                first += 1
            else:
                break
        return first

    def estimate(self, ontime, midchip, noise_mean):
        """Return a FirstPath for one code's on-time and mid-chip taps (complex arrays)."""
        cir = np.empty(2 * len(ontime), dtype=complex)
        cir[0::2] = ontime
        cir[1::2] = midchip
        return self._estimate(cir, noise_mean)

    def estimate_window(self, ontime, midchip, noise_mean):
        """FirstPath of a scrambled capture's window, delays from its tap 0.

        The window is not circular, so we surround it with zero taps wide enough that no
        neighbourhood wraps, and the search back stops at the window's first tap.
        """
        pad = 2 * TABLE_REACH // HALF + 2 * self.half_width
        cir = np.zeros(2 * len(ontime) + 2 * pad, dtype=complex)
        cir[pad:pad + 2 * len(ontime):2] = ontime
        cir[pad + 1:pad + 2 * len(ontime):2] = midchip
        path = self._estimate(cir, noise_mean, floor=pad)
        shift = pad * HALF
        return FirstPath(path.delay - shift, path.earlier_path, path.peak_delay - shift)

    def _estimate(self, cir, noise_mean, floor=None):
        span = cir.size * HALF
        peak = int(np.argmax(np.abs(cir) ** 2))
        cir, noise_mean = self._normalize(cir, peak, noise_mean)

        # Strongest path, then the earliest path left once it is removed
        strong = self._delay(cir, peak * HALF, np.conj(cir[peak]))
        strong_amp = self._amplitude(cir, strong)
        residual = self._without(cir, strong, strong_amp)
        first = self._search_back(residual, peak, abs(cir[peak]) ** 2, noise_mean, floor)
        if first is None:
            return FirstPath(strong % span, False, strong % span)
        early = self._delay(residual, first * HALF, np.conj(residual[first % cir.size]))
        early_amp = self._amplitude(residual, early)

        # Each path in turn, with the other one removed
        for _ in range(self.iterations):
            other = self._without(cir, early, early_amp)
            strong = self._delay(other, strong, np.conj(strong_amp))
            strong_amp = self._amplitude(other, strong)
            other = self._without(cir, strong, strong_amp)
            early = self._delay(other, early, np.conj(early_amp))
            early_amp = self._amplitude(other, early)
        return FirstPath(early % span, True, strong % span)
