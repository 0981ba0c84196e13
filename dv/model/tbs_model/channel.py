"""Converter-side model: pulse-shaped periodic code through a multipath channel to 8-bit samples."""

from dataclasses import dataclass, field

import numpy as np

from .pulse import ROLL_OFF, SPAN_CHIPS, raised_cosine

SAMPLE_RATE = 1.44e9
SAMPLES_PER_CHIP = 2
SAMPLES_PER_BEAT = 4
ADC_MIN = -128
ADC_MAX = 127


@dataclass
class Path:
    """One propagation path: delay in chips and complex amplitude in converter LSBs."""

    delay: float
    amplitude: complex


@dataclass
class Channel:
    """Transmitter, channel and converter settings.

    clock_ppm > 0 means the converter samples faster than twice the chip rate, so a chip
    lasts 2 * (1 + clock_ppm * 1e-6) samples. noise_rms is the standard deviation of each
    rail in LSBs, before quantization.
    """

    paths: list = field(default_factory=lambda: [Path(0.0, 64.0)])
    roll_off: float = ROLL_OFF
    carrier_offset_hz: float = 0.0
    carrier_phase: float = 0.0
    clock_ppm: float = 0.0
    noise_rms: float = 0.0
    seed: int = 0


def baseband(code, channel, times):
    """Complex noise-free received signal at times in chips, code repeated without end."""
    code = np.asarray(code, dtype=float)
    length = code.size
    times = np.asarray(times, dtype=float)
    out = np.zeros(times.shape, dtype=complex)
    for path in channel.paths:
        local = times - path.delay
        base = np.floor(local).astype(np.int64)
        for offset in range(-SPAN_CHIPS, SPAN_CHIPS + 1):
            chip = base + offset
            out += path.amplitude * code[chip % length] * raised_cosine(local - chip, channel.roll_off)
    return out


def converter_samples(code, channel, count, start=0):
    """count complex integer samples from sample index start, rounded and clipped to 8 bits.

    Chip 0 of the code leaves the transmitter at sample 0.
    """
    index = np.arange(start, start + count)
    times = index / (SAMPLES_PER_CHIP * (1.0 + channel.clock_ppm * 1e-6))
    signal = baseband(code, channel, times)
    seconds = index / SAMPLE_RATE
    signal = signal * np.exp(1j * (2 * np.pi * channel.carrier_offset_hz * seconds + channel.carrier_phase))
    if channel.noise_rms > 0:
        rng = np.random.default_rng([channel.seed, start])
        signal = signal + channel.noise_rms * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    rails = np.clip(np.stack([np.round(signal.real), np.round(signal.imag)]), ADC_MIN, ADC_MAX)
    return rails[0] + 1j * rails[1]


def pack_words(samples):
    """Pack complex integer samples four to a 64-bit word: sample l in bits [16l+15:16l], I low byte."""
    samples = np.asarray(samples)
    if samples.size % SAMPLES_PER_BEAT:
        raise ValueError("sample count must be a multiple of four")
    i = samples.real.astype(np.int64) & 0xFF
    q = samples.imag.astype(np.int64) & 0xFF
    lanes = (i | (q << 8)).astype(np.uint64).reshape(-1, SAMPLES_PER_BEAT)
    words = np.zeros(lanes.shape[0], dtype=np.uint64)
    for lane in range(SAMPLES_PER_BEAT):
        words |= lanes[:, lane] << np.uint64(16 * lane)
    return words


def unpack_rails(words):
    """I and Q of every sample in a word stream, as int64 arrays, four samples a word."""
    words = np.asarray(words, dtype=np.uint64)
    fields = np.stack([(words >> np.uint64(16 * lane)) & np.uint64(0xFFFF) for lane in range(SAMPLES_PER_BEAT)],
                      axis=1).reshape(-1)
    i = (fields & np.uint64(0xFF)).astype(np.uint8).view(np.int8).astype(np.int64)
    q = (fields >> np.uint64(8)).astype(np.uint8).view(np.int8).astype(np.int64)
    return i, q


def unpack_words(words):
    """Inverse of pack_words: complex integer samples, four a word."""
    i, q = unpack_rails(words)
    return i + 1j * q


def converter_words(code, channel, beats, start_beat=0):
    """beats 64-bit words from beat start_beat on."""
    return pack_words(converter_samples(code, channel, SAMPLES_PER_BEAT * beats, SAMPLES_PER_BEAT * start_beat))
