"""Record layout as software reads it from a ring slot."""

from dataclasses import dataclass, field

BEAT = 16
FLAG_NAMES = ("lock_lost", "sample_gap", "slips", "captures_dropped", "records_discarded", "bus_error",
              "toa_not_computed", "floor_not_applied", "miss_run")
FLAG_LOCK_LOST, FLAG_SAMPLE_GAP, FLAG_SLIPS, FLAG_DROPPED, FLAG_DISCARDED, FLAG_BUS_ERROR, FLAG_NO_TOA, \
    FLAG_NO_FLOOR, FLAG_MISS_RUN = (1 << bit for bit in range(9))
RAW, TAP_FLOAT, BLOCK_FLOAT = 0, 1, 2
CHIP, HALF_CHIP = 0, 1
PERIODIC, SCRAMBLED = 0, 1
WINDOW_TAPS = 64


def bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


def ceil_div(a, b):
    return -(-a // b)


def taps_per_code(length, spacing=CHIP):
    return 2 * length if spacing == HALF_CHIP else length


def payload_beats(fmt, length, spacing=CHIP):
    taps = taps_per_code(length, spacing)
    if fmt == RAW:
        return 9 * ceil_div(taps, 16)
    if fmt == TAP_FLOAT:
        return ceil_div(taps, 4)
    if fmt == BLOCK_FLOAT:
        return 4 * ceil_div(taps, 16)
    raise ValueError(f"undefined format {fmt}")


def record_size(fmt, length, codes, stub=False, spacing=CHIP):
    beats = 2 + codes + (0 if stub else codes * payload_beats(fmt, length, spacing))
    return BEAT * beats


def scrambled_record_size(fmt, spacing=CHIP, stub=False):
    """A scrambled record: three fixed header beats, one code beat and the window's 64 taps."""
    return BEAT * (4 + (0 if stub else payload_beats(fmt, WINDOW_TAPS, spacing)))


def gap_free_periods(fmt, length, codes, spacing=CHIP):
    """P_min of the gap-free condition: the correlator bound, and in half-chip spacing the larger
    of it and the bus bound."""
    record_beats = record_size(fmt, length, codes, spacing=spacing) // BEAT
    correlator = 2 * codes * ceil_div(length, 128)
    if spacing == CHIP:
        return correlator
    return max(correlator, ceil_div(5 * record_beats, 2 * length))


def gap_free_share(fmt, length, codes, spacing=CHIP):
    """f, the share of cycles in which W must be accepted, at P_min."""
    record_beats = record_size(fmt, length, codes, spacing=spacing) // BEAT
    return record_beats / (gap_free_periods(fmt, length, codes, spacing) * length / 2)


def largest_record(sizes):
    """The record size a RING_INIT must cover: the committed set's and every live capture's, 0 when none."""
    return max(sizes, default=0)


@dataclass
class CodeWord:
    toa: int
    noise_mean: int
    peak: int


@dataclass
class RecordHeader:
    sequence: int
    length: int
    codes: int
    fmt: int
    mode: int
    periods: int
    flags: int
    dropped: int
    timestamp: int
    slips: int
    discarded: int
    clips: int
    code_words: list = field(default_factory=list)
    reserved: int = 0
    missed: int = 0
    spacing: int = CHIP
    kind: int = PERIODIC
    match: int = 0
    ks_bit: int = 0
    ks_block: int = 0

    @property
    def stub(self):
        return bool(self.flags & FLAG_BUS_ERROR)

    @property
    def scrambled(self):
        return self.kind == SCRAMBLED

    @property
    def fixed_beats(self):
        return 3 if self.scrambled else 2

    @property
    def taps(self):
        return taps_per_code(WINDOW_TAPS if self.scrambled else self.length, self.spacing)

    def size(self):
        if self.scrambled:
            return scrambled_record_size(self.fmt, self.spacing, self.stub)
        return record_size(self.fmt, self.length, self.codes, self.stub, self.spacing)

    def flag_names(self):
        return [name for bit, name in enumerate(FLAG_NAMES) if self.flags >> bit & 1]


# Bits of beat 0 that hold no field
BEAT0_RESERVED = ((1 << 128) - 1) ^ (
    (0xFFFFFFFF) | (0x7FF << 32) | (0x7 << 48) | (0x3 << 52) | (1 << 56) | (1 << 57) | (1 << 58) | (1 << 59)
    | (0x1FFFF << 64) | (0x7FFF << 81) | (0x1FF << 96) | (0x7F << 105) | (0xFFFF << 112))


def parse_header(data):
    beat0 = int.from_bytes(data[0:BEAT], "little")
    beat1 = int.from_bytes(data[BEAT:2 * BEAT], "little")
    header = RecordHeader(
        sequence=bits(beat0, 0, 32), length=bits(beat0, 32, 11), codes=bits(beat0, 48, 3),
        fmt=bits(beat0, 52, 2), mode=bits(beat0, 56, 1), spacing=bits(beat0, 57, 1), periods=bits(beat0, 64, 17),
        missed=bits(beat0, 81, 15), flags=bits(beat0, 96, 9), dropped=bits(beat0, 112, 16), timestamp=bits(beat1, 0, 64),
        slips=bits(beat1, 64, 16), discarded=bits(beat1, 80, 16), clips=bits(beat1, 96, 32),
        reserved=beat0 & BEAT0_RESERVED, kind=bits(beat0, 58, 1), match=bits(beat0, 59, 1),
        ks_bit=bits(beat0, 105, 7))
    if header.scrambled:
        header.ks_block = int.from_bytes(data[2 * BEAT:3 * BEAT], "little")
    for code in range(min(header.codes, 4)):
        start = BEAT * (header.fixed_beats + code)
        beat = int.from_bytes(data[start:start + BEAT], "little")
        header.code_words.append(CodeWord(bits(beat, 0, 64), bits(beat, 64, 32), bits(beat, 96, 32)))
    return header


@dataclass
class CodePayload:
    mantissa_i: list
    mantissa_q: list
    exponent: list
    padding_clean: bool

    def decoded(self):
        return ([m << e for m, e in zip(self.mantissa_i, self.exponent)],
                [m << e for m, e in zip(self.mantissa_q, self.exponent)])


def parse_code(fmt, data, length):
    """One code's payload of `length` taps: mantissas and exponents per tap, and whether padding is zero."""
    taps_i, taps_q, exponents = [], [], []
    clean = True
    if fmt == RAW:
        for group in range(ceil_div(length, 16)):
            value = int.from_bytes(data[144 * group:144 * (group + 1)], "little")
            for lane in range(16):
                tap = 16 * group + lane
                pair = bits(value, 72 * lane, 72)
                if tap >= length:
                    clean &= pair == 0
                    continue
                taps_i.append(signed(bits(pair, 0, 36), 36))
                taps_q.append(signed(bits(pair, 36, 36), 36))
                exponents.append(0)
    elif fmt == TAP_FLOAT:
        for beat in range(ceil_div(length, 4)):
            value = int.from_bytes(data[BEAT * beat:BEAT * (beat + 1)], "little")
            for lane in range(4):
                tap = 4 * beat + lane
                word = bits(value, 32 * lane, 32)
                if tap >= length:
                    clean &= word == 0
                    continue
                clean &= not word >> 31
                taps_i.append(signed(bits(word, 0, 13), 13))
                taps_q.append(signed(bits(word, 13, 13), 13))
                exponents.append(bits(word, 26, 5))
    elif fmt == BLOCK_FLOAT:
        for group in range(ceil_div(length, 16)):
            value = int.from_bytes(data[64 * group:64 * (group + 1)], "little")
            exponent = bits(value, 416, 5)
            clean &= value >> 421 == 0
            for lane in range(16):
                tap = 16 * group + lane
                pair = bits(value, 26 * lane, 26)
                if tap >= length:
                    clean &= pair == 0
                    continue
                taps_i.append(signed(bits(pair, 0, 13), 13))
                taps_q.append(signed(bits(pair, 13, 13), 13))
                exponents.append(exponent)
    else:
        raise ValueError(f"undefined format {fmt}")
    return CodePayload(taps_i, taps_q, exponents, clean)


def parse(data):
    """Header and, unless the record is a stub, the payload of every code."""
    header = parse_header(data)
    codes = []
    if not header.stub and header.fmt in (RAW, TAP_FLOAT, BLOCK_FLOAT):
        size = BEAT * payload_beats(header.fmt, header.taps)
        offset = BEAT * (header.fixed_beats + header.codes)
        for code in range(header.codes):
            start = offset + code * size
            codes.append(parse_code(header.fmt, data[start:start + size], header.taps))
    return header, codes


def split_half_chip(values):
    """On-time and mid-chip taps of a half-chip code, from its taps in record order."""
    return values[0::2], values[1::2]


def float32_value(word):
    """Value of a statistics word (non-negative, rounded toward zero)."""
    if word == 0:
        return 0.0
    exponent = bits(word, 23, 8)
    return (1.0 + bits(word, 0, 23) / 2.0 ** 23) * 2.0 ** (exponent - 127)
