"""Transmitters of scrambled bursts, per-slot channels, and the model's zero-offset scrambled CIR."""

from dataclasses import dataclass

import numpy as np
from tbs_model import Channel, Path, front_end, keystream_chips, live_taps, pack_words
from tbs_model.channel import ADC_MAX, ADC_MIN, SAMPLES_PER_CHIP, baseband, converter_samples
from tbs_model.pulse import SPAN_CHIPS

import records
from stimulus import Stream

# Chips of periodic code kept ahead of a burst in the zero-offset reference
REFERENCE_LEAD_PERIODS = 2
# Chips on either side of a slot's burst that its own channel still reaches
SLOT_MARGIN_CHIPS = SPAN_CHIPS + 32


@dataclass
class Burst:
    """One burst on the air: its first chip in the transmitter's numbering and its keystream."""

    first_chip: int
    key: bytes
    counter: int
    position: int
    chips: int

    def keystream(self):
        return keystream_chips(self.key, self.counter, self.position, self.chips)


def place_bursts(base, bursts):
    """Transmitter chips: `base` (periodic code or zeros) with every burst written over it."""
    chips = np.array(base, dtype=np.int64)
    for burst in bursts:
        end = burst.first_chip + burst.chips
        if burst.first_chip < 0 or end > chips.size:
            raise ValueError(f"burst at chip {burst.first_chip} outside the transmitter's {chips.size} chips")
        chips[burst.first_chip:end] = burst.keystream()
    return chips


def quantize(samples):
    rails = np.clip(np.stack([np.round(samples.real), np.round(samples.imag)]), ADC_MIN, ADC_MAX)
    return rails[0] + 1j * rails[1]


def noise(count, noise_rms, seed):
    rng = np.random.default_rng(seed)
    return noise_rms * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def slot_words(beats, segments, noise_rms=0.0, seed=0):
    """Converter words of bursts that each go through their own channel, with silence between them.

    segments lists (first chip, chips, Channel) in shared-reference timing, two samples a chip
    from sample 0. Noise and the 8-bit rounding are applied once, to the sum.
    """
    count = 4 * beats
    total = np.zeros(count, dtype=complex)
    for first_chip, chips, channel in segments:
        chips = np.asarray(chips, dtype=float)

        # Zeros after the burst so that the circular read of the model's baseband sees silence
        padded = np.concatenate([chips, np.zeros(chips.size + 4 * SLOT_MARGIN_CHIPS)])
        low = max(0, SAMPLES_PER_CHIP * (first_chip - SLOT_MARGIN_CHIPS))
        high = min(count, SAMPLES_PER_CHIP * (first_chip + chips.size + SLOT_MARGIN_CHIPS))
        if low >= high:
            continue
        times = np.arange(low, high) / SAMPLES_PER_CHIP - first_chip
        total[low:high] += baseband(padded, channel, times)
    if noise_rms > 0:
        total += noise(count, noise_rms, seed)
    return pack_words(quantize(total))


def stream_factory(words):
    def factory(origin):
        return Stream(words, np.ones(words.size, dtype=bool), origin)
    return factory


def chip_stream(words):
    """On-time and mid-chip values of the shared-reference chain, chip k from sample 2k."""
    chips = front_end(words)
    return chips.ontime_i + 1j * chips.ontime_q, chips.midchip_i + 1j * chips.midchip_q


# Zero-offset reference
def zero_offset_taps(tx_chips, burst, paths, bin_offset, window_start, length, guard, delta=0.0):
    """R[0..63] of the model for one burst with no clock or carrier offset and no noise.

    The burst's chip 0 lands on capture chip `bin_offset` through a path at delay 0, so every
    path sits at tap bin_offset + its delay (+ delta) as the tracked path does in tracking mode.
    The chips around the burst are the transmitter's own, periodic code included.
    """
    lead = REFERENCE_LEAD_PERIODS * length
    first = burst.first_chip - lead
    last = burst.first_chip + burst.chips + (guard + 2) * length
    if first < 0 or last > tx_chips.size:
        raise ValueError("the transmitter's chips do not cover the burst's reference")
    segment = tx_chips[first:last]
    channel = Channel(paths=[Path(path.delay + delta, path.amplitude) for path in paths])
    samples = converter_samples(segment, channel, 4 * (segment.size // 2))
    ontime, midchip = chip_stream(pack_words(samples))
    start = lead - bin_offset
    r_i, r_q, _, _ = live_taps(ontime[start:], midchip[start:], burst.keystream(), window_start)
    return np.array(r_i) + 1j * np.array(r_q)


def error_against(taps, reference):
    """Residual energy of taps after the best complex gain on the reference, over the peak tap power."""
    taps = np.asarray(taps, dtype=complex)
    gain = np.vdot(reference, taps) / np.vdot(reference, reference)
    residual = float(np.sum(np.abs(taps - gain * reference) ** 2))
    return residual / float(np.max(np.abs(taps) ** 2)), gain


def fit_zero_offset(taps, reference_at, span=1.0, coarse=9, rounds=14):
    """Smallest error of taps against reference_at(delta) over |delta| <= span.

    Returns (error in dB, delta, gain). A coarse grid picks the start, then a golden-section
    search refines it.
    """
    def cost(delta):
        return error_against(taps, reference_at(delta))[0]

    grid = np.linspace(-span, span, coarse)
    values = [cost(delta) for delta in grid]
    best = int(np.argmin(values))
    step = grid[1] - grid[0]
    low, high = grid[best] - step, grid[best] + step
    ratio = (np.sqrt(5) - 1) / 2
    a, b = high - ratio * (high - low), low + ratio * (high - low)
    cost_a, cost_b = cost(a), cost(b)
    for _ in range(rounds):
        if cost_a < cost_b:
            high, b, cost_b = b, a, cost_a
            a = high - ratio * (high - low)
            cost_a = cost(a)
        else:
            low, a, cost_a = a, b, cost_b
            b = low + ratio * (high - low)
            cost_b = cost(b)
    delta = a if cost_a < cost_b else b
    if values[best] < min(cost_a, cost_b):
        delta = grid[best]
    error, gain = error_against(taps, reference_at(delta))
    return 10 * np.log10(error), float(delta), gain


def raw_window(record):
    """On-time taps R[0..63] of a raw scrambled record in chip spacing."""
    header, codes = records.parse(record.data)
    if header.fmt != records.RAW or not header.scrambled:
        raise AssertionError(f"record {header.sequence} is not a raw scrambled record")
    return header, np.array(codes[0].mantissa_i) + 1j * np.array(codes[0].mantissa_q)
