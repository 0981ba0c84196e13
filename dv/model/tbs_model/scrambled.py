"""Scrambled captures: the AES-128 counter-mode keystream, the pattern of slots, live correlation and records."""

from dataclasses import dataclass, field

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from .firstpath import FirstPathEstimator
from .record import (FLAG_TOA_NOT_COMPUTED, KIND_PERIODIC, KIND_SCRAMBLED, WINDOW_TAPS, CodeResult,
                     Header, ceil_div, pack_record, record_bytes, scrambled_record_bytes)

BLOCK_BITS = 128
BLOCK_MASK = (1 << 128) - 1
TAP_BITS = 36
HOLD_CYCLES = 128
BURST_MAX = 65536
PATTERN_MAX = (1 << 26) - 1
PERIODIC_MAX = 255
FP_WINDOW_MAX = 64
TIME_MASK = (1 << 64) - 1
MODE_TRACKING = 1


# Keystream
def keystream_blocks(key, counter, first_block, count):
    """Bytes of blocks first_block .. first_block + count - 1: AES-128 of (counter + b) mod 2^128."""
    plain = b"".join(((counter + first_block + b) & BLOCK_MASK).to_bytes(16, "big") for b in range(count))
    encryptor = Cipher(algorithms.AES(bytes(key)), modes.ECB()).encryptor()
    return encryptor.update(plain) + encryptor.finalize()


def keystream_bits(key, counter, position, count):
    """Keystream bits position .. position + count - 1, each block taken from byte 0, MSB first."""
    if count == 0:
        return np.zeros(0, dtype=np.int64)
    first = position // BLOCK_BITS
    last = (position + count - 1) // BLOCK_BITS
    data = np.frombuffer(keystream_blocks(key, counter, first, last - first + 1), dtype=np.uint8)
    bits = np.unpackbits(data)
    offset = position - first * BLOCK_BITS
    return bits[offset:offset + count].astype(np.int64)


def keystream_chips(key, counter, position, count):
    """Chips of the keystream: bit 0 gives +1 and bit 1 gives -1."""
    return 1 - 2 * keystream_bits(key, counter, position, count)


def chip_position(counter, position):
    """(counter block, bit) of keystream chip `position`."""
    return (counter + position // BLOCK_BITS) & BLOCK_MASK, position % BLOCK_BITS


# Committed scrambler set
@dataclass
class ScrambleSet:
    """SCR_* registers: pattern, window, match factor, anchor, key and counter."""

    enable: bool = False
    periodic: int = 0
    burst: int = 1
    window_start: int = 0
    noise_start: int = 32
    noise_log2: int = 5
    match: int = 0x1000
    anchor: int = 0
    key: bytes = bytes(16)
    counter: int = 0

    @classmethod
    def from_registers(cls, regs):
        def reg(offset, reset=0):
            return regs.get(offset, reset) & 0xFFFFFFFF

        control = reg(0x148)
        window = reg(0x150, 0x05200000)
        key = b"".join(reg(0x1B0 + 4 * w).to_bytes(4, "big") for w in range(4))
        counter = int.from_bytes(b"".join(reg(0x1C0 + 4 * w).to_bytes(4, "big") for w in range(4)), "big")
        return cls(enable=bool(control & 1), periodic=(control >> 8) & 0xFF, burst=reg(0x14C, 1) & 0x1FFFF,
                   window_start=window & 0x3FF, noise_start=(window >> 16) & 0x3F, noise_log2=(window >> 24) & 0x7,
                   match=reg(0x154, 0x1000) & 0xFFFF,
                   anchor=reg(0x158) | (reg(0x15C) & 0xFFFF) << 32, key=key, counter=counter)

    def guard(self, length):
        """G = ceil((D0 + 64) / N) guard periods."""
        return ceil_div(self.window_start + WINDOW_TAPS, length)

    def span(self, length):
        """Periods of a scrambled capture, P_S + G."""
        return self.burst + self.guard(length)

    def pattern(self, length, periods):
        """T = A * P + P_S + G periods."""
        return self.periodic * periods + self.span(length)

    def position(self, slot, length):
        """Keystream chip at which the capture of slot m starts."""
        return slot * self.burst * length


def registers_of(scramble):
    """SCR_* register values of a set, by offset (the inverse of from_registers)."""
    values = {
        0x148: (int(scramble.enable) & 1) | (scramble.periodic & 0xFF) << 8,
        0x14C: scramble.burst & 0x1FFFF,
        0x150: (scramble.window_start & 0x3FF) | (scramble.noise_start & 0x3F) << 16 | (scramble.noise_log2 & 7) << 24,
        0x154: scramble.match & 0xFFFF,
        0x158: scramble.anchor & 0xFFFFFFFF,
        0x15C: (scramble.anchor >> 32) & 0xFFFF,
    }
    counter = scramble.counter.to_bytes(16, "big")
    for w in range(4):
        values[0x1B0 + 4 * w] = int.from_bytes(bytes(scramble.key[4 * w:4 * w + 4]), "big")
        values[0x1C0 + 4 * w] = int.from_bytes(counter[4 * w:4 * w + 4], "big")
    return values


# Pattern schedule
@dataclass
class Planned:
    """One capture of the pattern: its first run period, length, kind and, if scrambled, slot and position."""

    start_period: int
    periods: int
    kind: int = KIND_PERIODIC
    slot: int = None
    position: int = None
    scramble: ScrambleSet = None


def next_capture(period, length, periods, scramble):
    """The capture that the sequencer starts at run period `period` or, inside a slot's span, at its end.

    Slots sit at anchor + m * T. A capture at a slot is scrambled. A periodic capture lasts P
    periods or ends at the next slot. When the anchor lies behind, the first slot at or after
    the current period is the next one, m still counted from the anchor.
    """
    if scramble is None or not scramble.enable:
        return Planned(period, periods)
    pattern = scramble.pattern(length, periods)
    span = scramble.span(length)
    anchor = scramble.anchor
    if period <= anchor:
        if period == anchor:
            return Planned(period, span, KIND_SCRAMBLED, 0, 0, scramble)
        return Planned(period, min(periods, anchor - period))
    slot, offset = divmod(period - anchor, pattern)
    if offset == 0:
        return Planned(period, span, KIND_SCRAMBLED, slot, scramble.position(slot, length), scramble)
    if offset < span:
        return next_capture(anchor + slot * pattern + span, length, periods, scramble)
    following = anchor + (slot + 1) * pattern
    return Planned(period, min(periods, following - period))


def schedule(length, periods, scramble, total_periods, first_period=0, set_at=None):
    """Captures that start from run period first_period and end by total_periods.

    set_at(period), if given, returns (periods, scramble) in force for a capture that starts
    there, so a committed change can be applied at the capture start that takes it.
    """
    out = []
    period = first_period
    while True:
        now_periods, now_scramble = (periods, scramble) if set_at is None else set_at(period)
        planned = next_capture(period, length, now_periods, now_scramble)
        if planned.start_period + planned.periods > total_periods:
            return out
        out.append(planned)
        period = planned.start_period + planned.periods


# Live correlation
def live_taps(ontime, midchip, chips, window_start):
    """R[i] and M[i], i = 0..63, of a scrambled capture's chips (from bin 0 of its first period).

    R[i] = sum over k of o[k] * s[k - D0 - i], with s the capture's P_S * N keystream chips.
    Returns (R_i, R_q, M_i, M_q) as lists of Python integers.
    """
    chips = np.asarray(chips, dtype=np.int64)
    count = chips.size
    ontime = np.asarray(ontime)
    midchip = np.asarray(midchip)
    if ontime.size < count + window_start + WINDOW_TAPS - 1:
        raise ValueError("the capture is shorter than the burst and the window")
    rails = [ontime.real.astype(np.int64), ontime.imag.astype(np.int64), midchip.real.astype(np.int64),
             midchip.imag.astype(np.int64)]
    out = []
    for rail in rails:
        taps = [int(rail[window_start + i:window_start + i + count] @ chips) for i in range(WINDOW_TAPS)]
        if any(not -(1 << (TAP_BITS - 1)) <= tap < 1 << (TAP_BITS - 1) for tap in taps):
            raise OverflowError("live tap outside 36 bits")
        out.append(taps)
    return tuple(out)


def window_statistics(tap_i, tap_q, noise_start, noise_log2, match):
    """(noise mean, peak, match) of the window's on-time taps.

    The mean is the sum over its taps shifted right by noise_log2, as the header carries it,
    and match is 256 * peak >= SCR_MATCH * mean on the exact integers.
    """
    power = [int(i) ** 2 + int(q) ** 2 for i, q in zip(tap_i, tap_q)]
    mean = sum(power[noise_start:noise_start + (1 << noise_log2)]) >> noise_log2
    peak = max(power)
    return mean, peak, int(256 * peak >= match * mean)


@dataclass
class ScrambledCapture:
    """Expected result of one scrambled capture."""

    position: int
    ks_block: int
    ks_bit: int
    taps: tuple
    result: CodeResult
    header: Header
    record: bytes
    chips: np.ndarray = field(default=None, repr=False)


def scrambled_capture(config, scramble, ontime, midchip, position, header, estimate_toa=True):
    """Correlate, compress and pack one scrambled capture.

    config is the periodic Config in force (format, spacing, first-path settings) and header a
    Header with the capture's sequence, timestamp, flags and counts already filled in.
    """
    length = config.code_length
    chips = keystream_chips(scramble.key, scramble.counter, position, scramble.burst * length)
    r_i, r_q, m_i, m_q = live_taps(ontime, midchip, chips, scramble.window_start)
    mean, peak, match = window_statistics(r_i, r_q, scramble.noise_start, scramble.noise_log2, scramble.match)
    result = CodeResult(tap_i=r_i, tap_q=r_q, noise_mean=mean, peak=peak, mid_i=m_i, mid_q=m_q)
    if estimate_toa:
        estimator = FirstPathEstimator(factor=config.fp_factor, window_chips=min(config.fp_window, FP_WINDOW_MAX),
                                       fixed_point=True)
        path = estimator.estimate_window(np.array(r_i) + 1j * np.array(r_q), np.array(m_i) + 1j * np.array(m_q),
                                         mean)
        result.toa = (header.timestamp + 64 * scramble.window_start + int(path.delay)) & TIME_MASK
        result.toa_computed = True
    else:
        header.flags |= 1 << FLAG_TOA_NOT_COMPUTED

    block, bit = chip_position(scramble.counter, position)
    header.kind = KIND_SCRAMBLED
    header.codes = 1
    header.length = length
    header.spacing = config.tap_spacing
    header.fmt = config.fmt
    header.mode = config.mode
    header.periods_done = scramble.span(length)
    header.match = match
    header.ks_block = block
    header.ks_bit = bit
    record = pack_record(header, [result])
    return ScrambledCapture(position, block, bit, (r_i, r_q, m_i, m_q), result, header, record, chips)


# Record sizes and commit checks
def largest_record(config, scramble):
    """Largest record a committed set can produce: its periodic record and, with a pattern, its scrambled one."""
    size = record_bytes(config.fmt, config.code_length, config.code_count, config.tap_spacing)
    if scramble is not None and scramble.enable:
        size = max(size, scrambled_record_bytes(config.fmt, config.tap_spacing))
    return size


def scramble_commit_errors(config, scramble, stride_in_force):
    """The scrambler's commit checks that a set fails, as short names (empty when it passes).

    The stride check here is the one that counts the scrambled record, on top of the periodic one.
    """
    errors = []
    if not 1 <= scramble.burst <= BURST_MAX:
        errors.append("burst")
    if scramble.noise_start + (1 << scramble.noise_log2) > WINDOW_TAPS:
        errors.append("noise window")
    if scramble.enable and config.mode == MODE_TRACKING and scramble.periodic < 1:
        errors.append("periodic count")
    if scramble.enable and scramble.pattern(config.code_length, config.periods) > PATTERN_MAX:
        errors.append("pattern length")
    if stride_in_force < largest_record(config, scramble):
        errors.append("stride")
    return errors


def hold_takes_new_set(start_cycle, commit_cycle):
    """Whether a capture start in start_cycle takes a scrambler set committed in commit_cycle."""
    return start_cycle >= commit_cycle + HOLD_CYCLES


# Transmitter
def transmitter_chips(code, scramble, periods, total_periods, slots=None):
    """The transmitter's chips from run chip 0: its periodic code, with bursts of P_S keystream
    periods at the pattern's slots. slots, if given, lists the slot numbers to send (default all).

    The result holds a whole number of code periods and ends in periodic chips, so reading it
    circularly gives the periodic code before chip 0 too.
    """
    code = np.asarray(code, dtype=np.int64)
    length = code.size
    count = (total_periods + 2) * length
    chips = np.resize(code, count)
    if scramble is None or not scramble.enable:
        return chips
    pattern = scramble.pattern(length, periods)
    slot = 0
    while True:
        start = (scramble.anchor + slot * pattern) * length
        end = start + scramble.burst * length
        if end > count - 2 * length:
            break
        if slots is None or slot in slots:
            chips[start:end] = keystream_chips(scramble.key, scramble.counter, scramble.position(slot, length),
                                               scramble.burst * length)
        slot += 1
    return chips
