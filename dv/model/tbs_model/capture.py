"""Captures end to end: word stream or chip samples in, expected records out."""

from dataclasses import dataclass, field

import numpy as np

from . import codes as codes_module
from .compress import FORMAT_RAW, statistics
from .core import accumulate, code_taps
from .firstpath import FirstPathEstimator
from .frontend import RunSettings, capture_timestamp, front_end
from .record import (FLAG_FLOOR_NOT_APPLIED, FLAG_SAMPLE_GAP, FLAG_TOA_NOT_COMPUTED, SPACING_CHIP, CodeResult,
                     Header, pack_record, record_bytes)

MODE_SHARED_REF = 0
MODE_TRACKING = 1
SLOTS = 4
FP_WINDOW_MAX = 64
TIME_MASK = (1 << 64) - 1


def _signed12(value):
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


@dataclass
class Config:
    """Committed configuration of a run, with the register fields the model needs."""

    mode: int = MODE_SHARED_REF
    code_length: int = 255
    code_count: int = 1
    periods: int = 1
    fmt: int = FORMAT_RAW
    floor_removal: int = 0
    bin_offset: int = 0
    noise_start: int = 0
    noise_log2: int = 0
    fp_factor: float = 24.0
    fp_window: int = 32
    tap_spacing: int = SPACING_CHIP
    slots: list = field(default_factory=lambda: [codes_module.Slot() for _ in range(SLOTS)])
    code_memory: list = field(default_factory=lambda: [0] * codes_module.CODE_MEMORY_WORDS)
    run: RunSettings = field(default_factory=RunSettings)

    @classmethod
    def from_registers(cls, regs):
        """Build from a {offset: value} map of written registers; others take reset values."""
        def reg(offset, reset=0):
            return regs.get(offset, reset)

        slots = []
        for s in range(SLOTS):
            base = 0x200 + 16 * s
            slots.append(codes_module.Slot(
                kind=reg(base, 3) & 0x3,
                lfsr_a=codes_module.Lfsr.from_register(reg(base + 4)),
                lfsr_b=codes_module.Lfsr.from_register(reg(base + 8)),
                mem_base=reg(base + 12) & 0x3FF))
        dc = reg(0x138)
        step = ((reg(0x12C, 2) & 0x7) << 32) | (reg(0x128) & 0xFFFFFFFF)
        fp = reg(0x140, 0x00201800)
        return cls(
            mode=reg(0x100) & 1, code_length=reg(0x104, 255) & 0x7FF, code_count=reg(0x108, 1) & 0x7,
            periods=reg(0x10C, 1) & 0x1FFFF, fmt=reg(0x110) & 0x3, floor_removal=reg(0x114) & 0xF,
            bin_offset=reg(0x118) & 0x3FF, noise_start=reg(0x11C) & 0x3FF,
            noise_log2=(reg(0x11C) >> 16) & 0xF,
            fp_factor=(fp & 0xFFFF) / 256.0, fp_window=(fp >> 16) & 0x7F, tap_spacing=reg(0x144) & 0x1,
            slots=slots,
            code_memory=[reg(0x1000 + 4 * w) for w in range(codes_module.CODE_MEMORY_WORDS)],
            run=RunSettings(
                tracking=bool(reg(0x100) & 1), dc_offset_i=_signed12(dc), dc_offset_q=_signed12(dc >> 16),
                carrier_freq=reg(0x120) & 0xFFFFFFFF, carrier_phase=reg(0x124) & 0xFFFFFFFF,
                timing_step=step, timing_phase=reg(0x130) & 0xFFFFFFFF))

    def code(self, k):
        """One period of the code in slot k."""
        return self.slots[k].chips(self.code_length, self.code_memory)

    def record_size(self):
        """Bytes of this set's record, in its format and tap spacing."""
        return record_bytes(self.fmt, self.code_length, self.code_count, self.tap_spacing)


def commit_refused_by_stride(config, stride_in_force):
    """Whether a commit of `config` fails the stride check against the stride loaded by the last RING_INIT."""
    return stride_in_force < config.record_size()


def ring_init_refused(stride, committed=None, live=()):
    """Whether a RING_INIT to `stride` is refused for a record that the block can still write.

    committed is the committed Config (None before the first accepted commit, which counts as
    a record of zero bytes) and live the Config of every live capture context.
    """
    sizes = [config.record_size() for config in live]
    if committed is not None:
        sizes.append(committed.record_size())
    return stride < max(sizes, default=0)


def code_memory_write_refused(committed, in_force, run_active, armed, live=()):
    """Whether a CODE_MEM write gets SLVERR. It does while a live capture uses a memory slot, and
    while a run is active or a trigger is armed and the committed set or the run set in force has a
    memory slot among its slots 0..K-1. live holds the Config of each capture known to be live."""
    def uses_memory(config):
        return any(slot.kind == codes_module.SLOT_MEMORY for slot in config.slots[:config.code_count])

    in_use = uses_memory(committed) or uses_memory(in_force)
    return any(uses_memory(config) for config in live) or ((run_active or armed) and in_use)

@dataclass
class Capture:
    """One capture: its bins, every code's taps, the header fields and the record bytes."""

    index: int
    first_chip: int
    bins: tuple
    taps: list
    floor_applied: list
    header: Header
    codes: list
    record: bytes


def correlate_capture(config, bins, header, estimate_toa=False):
    """Correlate, compress and pack the record of one capture from its bins.

    Statistics and the first path come from the on-time and mid-chip taps as in chip spacing, and
    the header takes the configuration's tap spacing.
    """
    header.spacing = config.tap_spacing
    results, taps, applied = [], [], []
    for k in range(config.code_count):
        floor = bool(config.floor_removal >> k & 1)
        r_i, r_q, m_i, m_q, ok = code_taps(bins, config.code(k), floor)
        taps.append((r_i, r_q, m_i, m_q))
        applied.append(ok)
        noise, peak = statistics(r_i, r_q, config.noise_start, config.noise_log2)
        result = CodeResult(tap_i=[int(v) for v in r_i], tap_q=[int(v) for v in r_q], noise_mean=noise, peak=peak,
                            mid_i=[int(v) for v in m_i], mid_q=[int(v) for v in m_q])

        # Window values above 64 act as 64. A window longer than the code wraps round the CIR.
        window = min(config.fp_window, FP_WINDOW_MAX)
        if estimate_toa:
            estimator = FirstPathEstimator(factor=config.fp_factor, window_chips=window, fixed_point=True)
            path = estimator.estimate(r_i + 1j * r_q, m_i + 1j * m_q, noise)
            result.toa = (header.timestamp + int(path.delay)) & TIME_MASK
            result.toa_computed = True
        results.append(result)

    if not all(applied):
        header.flags |= 1 << FLAG_FLOOR_NOT_APPLIED
    if not all(result.toa_computed for result in results):
        header.flags |= 1 << FLAG_TOA_NOT_COMPUTED
    return taps, applied, results, pack_record(header, results)


def capture_chips(config, ontime, midchip, index=0, timestamp=0, sequence=None, clips=0, flags=0,
                  estimate_toa=False):
    """One capture straight from chip samples (complex integer arrays of P*N chips from bin 0)."""
    length = config.code_length
    ontime = np.asarray(ontime)
    midchip = np.asarray(midchip)
    if ontime.size != config.periods * length or midchip.size != ontime.size:
        raise ValueError("a capture takes exactly P*N chips")
    bins = np.arange(ontime.size) % length
    accumulated = accumulate(bins, ontime.real.astype(np.int64), ontime.imag.astype(np.int64),
                             midchip.real.astype(np.int64), midchip.imag.astype(np.int64), length)
    header = Header(sequence=index if sequence is None else sequence, length=length, codes=config.code_count,
                    fmt=config.fmt, mode=config.mode, periods_done=config.periods, flags=flags,
                    timestamp=timestamp, clips=clips)
    taps, applied, results, record = correlate_capture(config, accumulated, header, estimate_toa)
    return Capture(index, 0, accumulated, taps, applied, header, results, record)


def capture(config, words=None, valid=None, chips=None, run_start_cycle=0, captures=None,
            time_origin=0, sequence_start=0, estimate_toa=False):
    """Expected captures of a run, from the converter word stream or from chip samples.

    words is one 64-bit word a cycle and valid the adc_valid of each cycle. chips, if given
    instead, is a pair (ontime, midchip) of complex integer arrays from the run start. Every
    complete capture in the stream is returned, at most captures of them. The time of a
    cycle is time_origin + 128 * cycle. Slips, drops, lock loss and the loops are not modelled.
    """
    length = config.code_length
    span = config.periods * length
    offset = config.bin_offset if config.mode == MODE_TRACKING else 0

    if chips is not None:
        ontime, midchip = (np.asarray(c) for c in chips)
        on_i, on_q = ontime.real.astype(np.int64), ontime.imag.astype(np.int64)
        mid_i, mid_q = midchip.real.astype(np.int64), midchip.imag.astype(np.int64)
        stream = None
    else:
        stream = front_end(words, valid, config.run, run_start_cycle)
        on_i, on_q, mid_i, mid_q = stream.ontime_i, stream.ontime_q, stream.midchip_i, stream.midchip_q

    first = (length - offset) % length
    total = (on_i.size - first) // span if on_i.size >= first else 0
    if captures is not None:
        total = min(total, captures)

    # Clips before the resampler go to the capture of the first chip of their beat
    capture_of_chip = np.where(np.arange(on_i.size) >= first, (np.arange(on_i.size) - first) // span, -1)
    beat_owner = None
    if stream is not None:
        beats = np.arange(stream.run_start_beat, stream.beat_clips.size)
        owner = np.searchsorted(stream.beat, beats, side="left")
        owner = np.where((owner < stream.beat.size) & (stream.beat[np.minimum(owner, stream.beat.size - 1)] == beats),
                         owner, owner - 1)
        beat_owner = (beats, np.where(owner >= 0, capture_of_chip[np.clip(owner, 0, None)], -1))
        gaps = np.nonzero(~np.asarray(valid, dtype=bool))[0] if valid is not None else np.array([], dtype=np.int64)

    out = []
    for c in range(total):
        start = first + c * span
        chip_range = slice(start, start + span)
        bins = (np.arange(start, start + span) + offset) % length
        accumulated = accumulate(bins, on_i[chip_range], on_q[chip_range], mid_i[chip_range], mid_q[chip_range], length)

        flags, clips, timestamp = 0, 0, 0
        if stream is not None:
            timestamp = capture_timestamp(stream, start, time_origin)
            beats, owners = beat_owner
            clips = int(stream.beat_clips[beats[owners == c]].sum()) + int(stream.chip_clips[chip_range].sum())
            first_cycle = stream.beat_cycle[stream.beat[start]]
            last_cycle = stream.beat_cycle[stream.beat[start + span - 1]]
            if np.any((gaps > first_cycle) & (gaps < last_cycle)):
                flags |= 1 << FLAG_SAMPLE_GAP

        header = Header(sequence=sequence_start + c, length=length, codes=config.code_count, fmt=config.fmt,
                        mode=config.mode, periods_done=config.periods, flags=flags, timestamp=timestamp,
                        clips=clips)
        taps, applied, results, record = correlate_capture(config, accumulated, header, estimate_toa)
        out.append(Capture(c, start, accumulated, taps, applied, header, results, record))
    return out
