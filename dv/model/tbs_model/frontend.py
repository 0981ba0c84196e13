"""Front end: ingress, derotator, Farrow resampler with its timing NCO, and chip numbering."""

import pathlib
import re
from dataclasses import dataclass

import numpy as np

from .channel import SAMPLES_PER_BEAT, unpack_rails

CHIP_MAX = 511
ADC_MIN = -128
ADC_MAX = 127
PHASE_BITS = 32
PHASE_MASK = (1 << PHASE_BITS) - 1
FRACTION_ONE = 1 << 32
TIME_PER_BEAT = 128
TIME_PER_SAMPLE = 32
TRACKING_SCALE = 5793

REPO = pathlib.Path(__file__).resolve().parents[3]
FARROW_PACKAGE = REPO / "rtl" / "tbs_farrow_table_pkg.sv"

SINE_TABLE = np.round(8192.0 * np.sin(np.pi / 2.0 * np.arange(1025) / 1024.0)).astype(np.int64)


def clamp(values):
    return np.clip(values, -CHIP_MAX, CHIP_MAX)


def load_farrow_table(path=FARROW_PACKAGE):
    """FARROW_COEFF[4][8] from the generated package, as a 4 x 8 int64 array."""
    text = pathlib.Path(path).read_text()
    body = text[text.index("FARROW_COEFF"):]
    values = [int(sign + digits) for sign, digits in re.findall(r"(-?)16'sd(\d+)", body)]
    if len(values) != 32:
        raise ValueError(f"expected 32 coefficients in {path}, found {len(values)}")
    return np.array(values, dtype=np.int64).reshape(4, 8)


# Ingress
def ingress(rail, dc):
    """Chip sample of one rail, c = clamp(4s - dc), and whether the clamp changed it."""
    raw = 4 * rail - dc
    out = clamp(raw)
    return out, out != raw


# Derotator
def sin_cos(theta, tracking=False):
    """Table sine and cosine (scale 8192) for 32-bit phases."""
    index = (np.asarray(theta, dtype=np.int64) >> 20) & 0xFFF
    quadrant = index >> 10
    a = index & 0x3FF
    low = SINE_TABLE[a]
    high = SINE_TABLE[1024 - a]
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [low, high, -low], -high)
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [high, -low, -high], low)
    if tracking:
        sin = (sin * TRACKING_SCALE + 4096) >> 13
        cos = (cos * TRACKING_SCALE + 4096) >> 13
    return sin, cos


def derotate(xi, xq, theta, tracking=False):
    """Rotation by -theta. Returns yi, yq and the clamp flags of each rail."""
    sin, cos = sin_cos(theta, tracking)
    ri = (xi * cos + xq * sin + 4096) >> 13
    rq = (xq * cos - xi * sin + 4096) >> 13
    yi, yq = clamp(ri), clamp(rq)
    return yi, yq, yi != ri, yq != rq


# Farrow resampler
def farrow(table, x, n, mu16, chunk=1 << 20):
    """Exact Farrow output for one rail: x indexed by n-3..n+4, mu16 = floor(mu * 2^16).

    Returns the clamped output and whether the clamp changed it.
    """
    n = np.asarray(n, dtype=np.int64)
    mu16 = np.broadcast_to(np.asarray(mu16, dtype=np.int64), n.shape)
    out = np.empty(n.size, dtype=np.int64)
    changed = np.empty(n.size, dtype=bool)
    for start in range(0, n.size, chunk):
        part = slice(start, start + chunk)
        window = np.stack([x[n[part] - 3 + k] for k in range(8)], axis=1)
        v = window @ table.T
        acc = v[:, 3]
        for branch in (2, 1, 0):
            acc = ((acc * mu16[part]) >> 16) + v[:, branch]
        raw = (acc + 8192) >> 14
        out[part] = clamp(raw)
        changed[part] = out[part] != raw
    return out, changed


@dataclass
class RunSettings:
    """Run-level front-end registers."""

    tracking: bool = False
    dc_offset_i: int = 0
    dc_offset_q: int = 0
    carrier_freq: int = 0
    carrier_phase: int = 0
    timing_step: int = 2 << 32
    timing_phase: int = 0


@dataclass
class NcoTrack:
    """Per-beat NCO words from a loop, beat 0 being the run-start beat.

    This is where a model of the PLL and DLL plugs in: carrier_freq[b] is the phase step per
    sample and timing_step[b] the chip period in samples (32 fraction bits) during valid
    beat b. Either may be None to keep the programmed word.
    """

    carrier_freq: np.ndarray = None
    timing_step: np.ndarray = None


@dataclass
class ChipStream:
    """Chips from the run start: values, where they came from, and per-beat clip counts."""

    ontime_i: np.ndarray
    ontime_q: np.ndarray
    midchip_i: np.ndarray
    midchip_q: np.ndarray
    instant: np.ndarray
    beat: np.ndarray
    chip_clips: np.ndarray
    beat_clips: np.ndarray
    beat_cycle: np.ndarray
    run_start_beat: int


def front_end(words, valid=None, settings=None, run_start_cycle=0, table=None, max_chips=None, track=None):
    """Run the sample chain from a word stream (one word a cycle) to numbered chips.

    valid marks the cycles with adc_valid high (all, by default). run_start_cycle is the
    cycle whose beat starts the run, or the first valid one after it. Samples before the
    first word of the stream read as zero, and samples before the run start are derotated
    with the NCO phase extended backwards. track (an NcoTrack) replaces the programmed NCO
    words beat by beat.
    """
    settings = settings or RunSettings()
    table = load_farrow_table() if table is None else table
    words = np.asarray(words, dtype=np.uint64)
    valid = np.ones(words.size, dtype=bool) if valid is None else np.asarray(valid, dtype=bool)
    cycles = np.nonzero(valid)[0]
    after = np.nonzero(cycles >= run_start_cycle)[0]
    if after.size == 0:
        raise ValueError("no valid beat at or after the run start")
    run_beat = int(after[0])

    si, sq = unpack_rails(words[valid])
    converter_i = (si == ADC_MIN) | (si == ADC_MAX)
    converter_q = (sq == ADC_MIN) | (sq == ADC_MAX)

    ci, ingress_i = ingress(si, settings.dc_offset_i)
    cq, ingress_q = ingress(sq, settings.dc_offset_q)

    # Lane l of the run-start beat starts at CARRIER_PHASE + l*F, every later sample adds F
    if track is not None and track.carrier_freq is not None:
        theta = _tracked_phase(settings, np.asarray(track.carrier_freq, dtype=np.int64), si.size, run_beat)
    elif settings.carrier_freq:
        position = np.arange(si.size, dtype=np.int64) - SAMPLES_PER_BEAT * run_beat
        theta = (settings.carrier_phase + position * settings.carrier_freq) & PHASE_MASK
    else:
        theta = np.int64(settings.carrier_phase & PHASE_MASK)
    xi, xq, rot_i, rot_q = derotate(ci, cq, theta, settings.tracking)
    # The converter limits and the ingress clamp are one stage, so a rail counts there once
    ingress_stage = (converter_i | (np.asarray(ingress_i) != 0)).astype(np.int64) + (
        converter_q | (np.asarray(ingress_q) != 0)).astype(np.int64)
    sample_clips = ingress_stage + rot_i + rot_q
    beat_clips = sample_clips.reshape(-1, SAMPLES_PER_BEAT).sum(axis=1)

    # Global sample index from the run start's sample 0; pad so every window is inside
    pad = 8
    base = SAMPLES_PER_BEAT * run_beat
    xi = np.concatenate([np.zeros(pad, np.int64), xi, np.zeros(pad, np.int64)])
    xq = np.concatenate([np.zeros(pad, np.int64), xq, np.zeros(pad, np.int64)])
    available = si.size - base

    # Chip i has its on-time instant at TIMING_PHASE + i*S samples from the run start
    last_sample = available - 5
    if track is not None and track.timing_step is not None:
        instant, midpoint = _tracked_instants(settings, np.asarray(track.timing_step, dtype=np.int64), last_sample)
    else:
        step = settings.timing_step
        half = step >> 1
        limit = ((last_sample + 1) << 32) - 1 - settings.timing_phase - half
        count = 0 if limit < 0 else limit // step + 1
        instant = settings.timing_phase + np.arange(count, dtype=np.int64) * step
        midpoint = instant + half
    if max_chips is not None:
        instant, midpoint = instant[:max_chips], midpoint[:max_chips]

    def sample(at):
        n = (at >> 32) + base + pad
        mu16 = (at & 0xFFFFFFFF) >> 16

        # With mu16 = 0 every Horner product is zero and the output is the sample itself
        if not mu16.any() and np.array_equal(table[0], [0, 0, 0, 16384, 0, 0, 0, 0]):
            return xi[n], xq[n], np.zeros(n.size, dtype=np.int64)
        oi, ci_ = farrow(table, xi, n, mu16)
        oq, cq_ = farrow(table, xq, n, mu16)
        return oi, oq, ci_.astype(np.int64) + cq_

    on_i, on_q, on_clips = sample(instant)
    mid_i, mid_q, mid_clips = sample(midpoint)

    return ChipStream(
        ontime_i=on_i, ontime_q=on_q, midchip_i=mid_i, midchip_q=mid_q,
        instant=instant, beat=run_beat + (instant >> 34),
        chip_clips=on_clips + mid_clips, beat_clips=beat_clips,
        beat_cycle=cycles, run_start_beat=run_beat,
    )


def _tracked_phase(settings, freq, samples, run_beat):
    """Lane phases when the frequency word changes every beat."""
    beats = samples // SAMPLES_PER_BEAT
    per_beat = np.full(beats, settings.carrier_freq, dtype=np.int64)
    count = min(freq.size, beats - run_beat)
    per_beat[run_beat:run_beat + count] = freq[:count]
    start = np.zeros(beats, dtype=np.int64)
    start[run_beat + 1:] = np.cumsum(SAMPLES_PER_BEAT * per_beat[run_beat:-1])
    start[:run_beat] = -SAMPLES_PER_BEAT * np.cumsum(per_beat[:run_beat][::-1])[::-1]
    lane = np.arange(SAMPLES_PER_BEAT, dtype=np.int64)
    theta = settings.carrier_phase + start[:, None] + lane[None, :] * per_beat[:, None]
    return (theta & PHASE_MASK).reshape(-1)


def _tracked_instants(settings, steps, last_sample):
    """On-time and mid-chip instants, beat by beat, as the timing NCO steps them."""
    beat_span = SAMPLES_PER_BEAT << 32
    phase = settings.timing_phase
    instant, midpoint = [], []
    for beat, step in enumerate(steps):
        while phase < beat_span:
            at = beat * beat_span + phase
            if ((at + (step >> 1)) >> 32) > last_sample:
                return np.array(instant, dtype=np.int64), np.array(midpoint, dtype=np.int64)
            instant.append(at)
            midpoint.append(at + (step >> 1))
            phase += step
        phase -= beat_span
    return np.array(instant, dtype=np.int64), np.array(midpoint, dtype=np.int64)


def capture_timestamp(stream, chip, time_origin=0):
    """Time of a chip's on-time instant: time of its beat's sample 0 plus floor(32 t)."""
    beat = int(stream.beat[chip])
    within = int(stream.instant[chip]) - ((beat - stream.run_start_beat) << 34)
    return time_origin + TIME_PER_BEAT * int(stream.beat_cycle[beat]) + (within >> 27)
