"""Record layout in a ring slot: header beats, payload packing, and a parser."""

from dataclasses import dataclass, field

from .compress import (FORMAT_BLOCK_FLOAT, FORMAT_RAW, FORMAT_TAP_FLOAT, block_float,
                       float32_truncated, tap_float)

BEAT_BYTES = 16
HEADER_FIXED_BEATS = 2
SCRAMBLED_FIXED_BEATS = 3
WINDOW_TAPS = 64
RAW_GROUP_TAPS = 16
RAW_GROUP_BEATS = 9
TAP_FLOAT_PER_BEAT = 4
BLOCK_GROUP_BEATS = 4

SPACING_CHIP = 0
SPACING_HALF = 1

KIND_PERIODIC = 0
KIND_SCRAMBLED = 1
KS_BIT_BITS = 7

FLAG_LOCK_LOST = 0
FLAG_SAMPLE_GAP = 1
FLAG_SLIPS = 2
FLAG_CAPTURES_DROPPED = 3
FLAG_RECORDS_DISCARDED = 4
FLAG_BUS_ERROR = 5
FLAG_TOA_NOT_COMPUTED = 6
FLAG_FLOOR_NOT_APPLIED = 7
FLAG_MISS_RUN = 8
MISSED_BITS = 15


def ceil_div(a, b):
    return -(-a // b)


def code_taps_count(length, spacing=SPACING_CHIP):
    """Taps of one code in a record: N in chip spacing, 2N in half-chip spacing."""
    return 2 * length if spacing == SPACING_HALF else length


def payload_beats(fmt, length, spacing=SPACING_CHIP):
    """Payload beats of one code of N chips."""
    taps = code_taps_count(length, spacing)
    if fmt == FORMAT_RAW:
        return RAW_GROUP_BEATS * ceil_div(taps, RAW_GROUP_TAPS)
    if fmt == FORMAT_TAP_FLOAT:
        return ceil_div(taps, TAP_FLOAT_PER_BEAT)
    if fmt == FORMAT_BLOCK_FLOAT:
        return BLOCK_GROUP_BEATS * ceil_div(taps, RAW_GROUP_TAPS)
    raise ValueError(f"format {fmt} is not defined")


def record_bytes(fmt, length, codes, spacing=SPACING_CHIP):
    return BEAT_BYTES * (HEADER_FIXED_BEATS + codes + codes * payload_beats(fmt, length, spacing))


def scrambled_record_bytes(fmt, spacing=SPACING_CHIP):
    """Bytes of a scrambled record: three fixed header beats, one code beat and a window of 64 taps."""
    return BEAT_BYTES * (SCRAMBLED_FIXED_BEATS + 1 + payload_beats(fmt, WINDOW_TAPS, spacing))


def gap_free_limit(fmt, length, codes, spacing=SPACING_CHIP):
    """(P_min, f) of the gap-free condition: the correlator bound, and in half-chip spacing the
    larger of it and the bus bound, and the share of cycles in which W must be accepted at that P."""
    record_beats = HEADER_FIXED_BEATS + codes + codes * payload_beats(fmt, length, spacing)
    correlator = 2 * codes * ceil_div(length, 128)
    bus = ceil_div(5 * record_beats, 2 * length) if spacing == SPACING_HALF else 0
    periods = max(correlator, bus)
    return periods, record_beats / (periods * length / 2)


def interleave(ontime, midchip):
    """Half-chip tap order: R[0], M[0], R[1], M[1], ..."""
    out = [0] * (2 * len(ontime))
    out[0::2] = [int(v) for v in ontime]
    out[1::2] = [int(v) for v in midchip]
    return out


def saturate(value, bits):
    return min(int(value), (1 << bits) - 1)


def beats_to_bytes(value, beats):
    return int(value).to_bytes(BEAT_BYTES * beats, "little")


def field_bits(value, low, width):
    return (int(value) >> low) & ((1 << width) - 1)


@dataclass
class CodeResult:
    """What the header and payload carry for one code."""

    tap_i: list
    tap_q: list
    toa: int = 0
    noise_mean: int = 0
    peak: int = 0
    toa_computed: bool = False
    mid_i: list = None
    mid_q: list = None

    def payload_taps(self, spacing=SPACING_CHIP):
        """(I, Q) of the code's taps in the record's tap order."""
        if spacing != SPACING_HALF:
            return self.tap_i, self.tap_q
        if self.mid_i is None or self.mid_q is None:
            raise ValueError("a half-chip record needs the mid-chip taps")
        return interleave(self.tap_i, self.mid_i), interleave(self.tap_q, self.mid_q)


@dataclass
class Header:
    sequence: int
    length: int
    codes: int
    fmt: int
    mode: int
    periods_done: int
    flags: int = 0
    missed: int = 0
    dropped_before: int = 0
    timestamp: int = 0
    slips: int = 0
    discarded_before: int = 0
    clips: int = 0
    toa: list = field(default_factory=list)
    noise_mean: list = field(default_factory=list)
    peak: list = field(default_factory=list)
    spacing: int = SPACING_CHIP
    kind: int = KIND_PERIODIC
    match: int = 0
    ks_bit: int = 0
    ks_block: int = 0

    @property
    def fixed_beats(self):
        return SCRAMBLED_FIXED_BEATS if self.kind == KIND_SCRAMBLED else HEADER_FIXED_BEATS

    @property
    def taps_per_code(self):
        """Taps of each code's payload: the window in a scrambled record, else the code."""
        length = WINDOW_TAPS if self.kind == KIND_SCRAMBLED else self.length
        return code_taps_count(length, self.spacing)


def pack_payload(fmt, tap_i, tap_q):
    """Payload bytes of one code."""
    length = len(tap_i)
    if fmt == FORMAT_RAW:
        out = b""
        for start in range(0, length, RAW_GROUP_TAPS):
            group = 0
            group_i = tap_i[start:start + RAW_GROUP_TAPS]
            group_q = tap_q[start:start + RAW_GROUP_TAPS]
            for lane, (i, q) in enumerate(zip(group_i, group_q)):
                group |= (int(i) & (2 ** 36 - 1)) << (72 * lane)
                group |= (int(q) & (2 ** 36 - 1)) << (72 * lane + 36)
            out += beats_to_bytes(group, RAW_GROUP_BEATS)
        return out
    if fmt == FORMAT_TAP_FLOAT:
        words = [(e << 26) | ((mq & 0x1FFF) << 13) | (mi & 0x1FFF) for e, mi, mq in tap_float(tap_i, tap_q)]
        words += [0] * (-len(words) % TAP_FLOAT_PER_BEAT)
        out = b""
        for start in range(0, len(words), TAP_FLOAT_PER_BEAT):
            beat = 0
            for lane, word in enumerate(words[start:start + TAP_FLOAT_PER_BEAT]):
                beat |= word << (32 * lane)
            out += beats_to_bytes(beat, 1)
        return out
    if fmt == FORMAT_BLOCK_FLOAT:
        out = b""
        for exponent, mantissas in block_float(tap_i, tap_q):
            group = exponent << 416
            for lane, (mi, mq) in enumerate(mantissas):
                group |= (mi & 0x1FFF) << (26 * lane)
                group |= (mq & 0x1FFF) << (26 * lane + 13)
            out += beats_to_bytes(group, BLOCK_GROUP_BEATS)
        return out
    raise ValueError(f"format {fmt} is not defined")


def pack_header(header):
    beat0 = (saturate(header.sequence, 32)
             | (header.length & 0x7FF) << 32
             | (header.codes & 0x7) << 48
             | (header.fmt & 0x3) << 52
             | (header.mode & 0x1) << 56
             | (header.spacing & 0x1) << 57
             | (header.kind & 0x1) << 58
             | (header.match & 0x1) << 59
             | (header.periods_done & 0x1FFFF) << 64
             | saturate(header.missed, MISSED_BITS) << 81
             | (header.flags & 0x1FF) << 96
             | (header.ks_bit & 0x7F) << 105
             | saturate(header.dropped_before, 16) << 112)
    beat1 = ((header.timestamp & (2 ** 64 - 1))
             | saturate(header.slips, 16) << 64
             | saturate(header.discarded_before, 16) << 80
             | saturate(header.clips, 32) << 96)
    out = beats_to_bytes(beat0, 1) + beats_to_bytes(beat1, 1)
    if header.kind == KIND_SCRAMBLED:
        out += beats_to_bytes(header.ks_block & (2 ** 128 - 1), 1)
    for k in range(header.codes):
        toa = header.toa[k] if k < len(header.toa) else 0
        noise = header.noise_mean[k] if k < len(header.noise_mean) else 0
        peak = header.peak[k] if k < len(header.peak) else 0
        beat = (toa & (2 ** 64 - 1)) | float32_truncated(noise) << 64 | float32_truncated(peak) << 96
        out += beats_to_bytes(beat, 1)
    return out


def pack_record(header, codes):
    """Complete record bytes: header, then each code's payload. codes is a list of CodeResult."""
    header.toa = [c.toa for c in codes]
    header.noise_mean = [c.noise_mean for c in codes]
    header.peak = [c.peak for c in codes]
    out = pack_header(header)
    for code in codes:
        out += pack_payload(header.fmt, *code.payload_taps(header.spacing))
    return out


def pack_stub(header):
    """Header-only record of a payload that met a bus error: flag 5, TOA and statistics zero."""
    header.flags |= 1 << FLAG_BUS_ERROR
    header.toa = [0] * header.codes
    header.noise_mean = [0] * header.codes
    header.peak = [0] * header.codes
    return pack_header(header)


def signed(value, bits):
    value = int(value)
    return value - (1 << bits) if value >> (bits - 1) else value


def float32_value(bits):
    """Value of float32 bits produced by float32_truncated (integer for exponents >= 150)."""
    if bits == 0:
        return 0
    exponent = (bits >> 23) & 0xFF
    mantissa = (bits & 0x7FFFFF) | 0x800000
    shift = exponent - 127 - 23
    return mantissa << shift if shift >= 0 else mantissa / 2 ** -shift


def parse_header(data):
    beat0 = int.from_bytes(data[0:16], "little")
    beat1 = int.from_bytes(data[16:32], "little")
    codes = field_bits(beat0, 48, 3)
    header = Header(
        sequence=field_bits(beat0, 0, 32), length=field_bits(beat0, 32, 11), codes=codes,
        fmt=field_bits(beat0, 52, 2), mode=field_bits(beat0, 56, 1), spacing=field_bits(beat0, 57, 1),
        periods_done=field_bits(beat0, 64, 17), missed=field_bits(beat0, 81, MISSED_BITS),
        flags=field_bits(beat0, 96, 9), kind=field_bits(beat0, 58, 1), match=field_bits(beat0, 59, 1),
        ks_bit=field_bits(beat0, 105, KS_BIT_BITS), dropped_before=field_bits(beat0, 112, 16), timestamp=field_bits(beat1, 0, 64),
        slips=field_bits(beat1, 64, 16), discarded_before=field_bits(beat1, 80, 16),
        clips=field_bits(beat1, 96, 32))
    if header.kind == KIND_SCRAMBLED:
        header.ks_block = int.from_bytes(data[32:48], "little")
    first = header.fixed_beats
    for k in range(codes):
        beat = int.from_bytes(data[16 * (first + k):16 * (first + 1 + k)], "little")
        header.toa.append(field_bits(beat, 0, 64))
        header.noise_mean.append(field_bits(beat, 64, 32))
        header.peak.append(field_bits(beat, 96, 32))
    return header


def parse_payload(fmt, data, length):
    """Decode one code's payload of `length` taps to (values_i, values_q, exponents), values m * 2^e."""
    tap_i, tap_q, exponents = [], [], []
    if fmt == FORMAT_RAW:
        for group in range(ceil_div(length, RAW_GROUP_TAPS)):
            bits = int.from_bytes(data[group * 144:(group + 1) * 144], "little")
            for lane in range(RAW_GROUP_TAPS):
                tap_i.append(signed(field_bits(bits, 72 * lane, 36), 36))
                tap_q.append(signed(field_bits(bits, 72 * lane + 36, 36), 36))
                exponents.append(0)
    elif fmt == FORMAT_TAP_FLOAT:
        for beat in range(ceil_div(length, TAP_FLOAT_PER_BEAT)):
            bits = int.from_bytes(data[16 * beat:16 * (beat + 1)], "little")
            for lane in range(TAP_FLOAT_PER_BEAT):
                word = field_bits(bits, 32 * lane, 32)
                exponent = field_bits(word, 26, 5)
                tap_i.append(signed(field_bits(word, 0, 13), 13) << exponent)
                tap_q.append(signed(field_bits(word, 13, 13), 13) << exponent)
                exponents.append(exponent)
    elif fmt == FORMAT_BLOCK_FLOAT:
        for group in range(ceil_div(length, RAW_GROUP_TAPS)):
            bits = int.from_bytes(data[group * 64:(group + 1) * 64], "little")
            exponent = field_bits(bits, 416, 5)
            for lane in range(RAW_GROUP_TAPS):
                tap_i.append(signed(field_bits(bits, 26 * lane, 13), 13) << exponent)
                tap_q.append(signed(field_bits(bits, 26 * lane + 13, 13), 13) << exponent)
                exponents.append(exponent)
    else:
        raise ValueError(f"format {fmt} is not defined")
    return tap_i[:length], tap_q[:length], exponents[:length]


def parse_record(data):
    """Parse record bytes into (Header, [(values_i, values_q, exponents) per code])."""
    header = parse_header(data)
    offset = BEAT_BYTES * (header.fixed_beats + header.codes)
    taps = header.taps_per_code
    size = BEAT_BYTES * payload_beats(header.fmt, taps)
    codes = []
    if not header.flags & (1 << FLAG_BUS_ERROR):
        for k in range(header.codes):
            start = offset + k * size
            codes.append(parse_payload(header.fmt, data[start:start + size], taps))
    return header, codes
