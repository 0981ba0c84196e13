"""Converter-side stimulus built on the model's transmitter and channel."""

from dataclasses import dataclass

import numpy as np
from tbs_model import Channel, Path, converter_words, pack_words
from tbs_model.channel import ADC_MAX, ADC_MIN, SAMPLE_RATE, SAMPLES_PER_BEAT, SAMPLES_PER_CHIP, baseband


@dataclass
class Stream:
    """Words and adc_valid of consecutive cycles, from TB cycle `origin` on."""

    words: np.ndarray
    valid: np.ndarray
    origin: int = 0

    def __len__(self):
        return self.words.size

    @property
    def end(self):
        return self.origin + self.words.size


def transmitters(sources, beats, start_beat=0, noise_rms=0.0, seed=0):
    """Sum of several transmitters at one converter: sources is a list of (code, Channel).

    Each channel's own carrier offset and phase apply to its own signal. Noise and the 8-bit
    quantization are applied once, to the sum.
    """
    count = SAMPLES_PER_BEAT * beats
    index = np.arange(SAMPLES_PER_BEAT * start_beat, SAMPLES_PER_BEAT * start_beat + count)
    seconds = index / SAMPLE_RATE
    total = np.zeros(count, dtype=complex)
    for code, channel in sources:
        times = index / (SAMPLES_PER_CHIP * (1.0 + channel.clock_ppm * 1e-6))
        signal = baseband(code, channel, times)
        total += signal * np.exp(1j * (2 * np.pi * channel.carrier_offset_hz * seconds + channel.carrier_phase))
    if noise_rms > 0:
        rng = np.random.default_rng([seed, start_beat])
        total += noise_rms * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    rails = np.clip(np.stack([np.round(total.real), np.round(total.imag)]), ADC_MIN, ADC_MAX)
    return pack_words(rails[0] + 1j * rails[1])


def channel_words(code, paths, beats, noise_rms=0.0, seed=0, carrier_offset_hz=0.0):
    channel = Channel(paths=[Path(delay, amplitude) for delay, amplitude in paths], noise_rms=noise_rms,
                      seed=seed, carrier_offset_hz=carrier_offset_hz)
    return converter_words(np.asarray(code), channel, beats)


def random_paths(rng, count, max_delay, amplitude):
    """Paths at random fractional delays with random complex amplitudes of about `amplitude` LSB."""
    out = []
    for _ in range(count):
        delay = rng.uniform(0, max_delay)
        phase = rng.uniform(0, 2 * np.pi)
        out.append((delay, amplitude * rng.uniform(0.3, 1.0) * np.exp(1j * phase)))
    return out


def random_words(rng, beats, low=ADC_MIN, high=ADC_MAX):
    """Independent uniform samples in low..high on both rails."""
    samples = rng.integers(low, high + 1, size=(2, SAMPLES_PER_BEAT * beats))
    return pack_words(samples[0] + 1j * samples[1])


def full_scale_words(code, beats):
    """Both rails at the converter's limits, the sign following the code chip, two samples a chip.

    I is -128 on a +1 chip and +127 on a -1 chip, Q the other way round, so every chip sample
    reaches the ingress clamp (4 x -128 = -512) on one rail each period.
    """
    code = np.asarray(code)
    chips = np.resize(code, 2 * beats)
    per_sample = np.repeat(chips, SAMPLES_PER_CHIP)
    i = np.where(per_sample > 0, ADC_MIN, ADC_MAX)
    q = np.where(per_sample > 0, ADC_MAX, ADC_MIN)
    return pack_words(i + 1j * q)


def valid_with_gaps(rng, cycles, probability, first_valid=True):
    """adc_valid with isolated low cycles, each cycle low with the given probability."""
    valid = rng.random(cycles) >= probability
    if first_valid and cycles:
        valid[0] = True
    return valid
