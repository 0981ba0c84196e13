"""Reference codes and correlation for the post-correlator testbench, written from the
specification (sections Codes and Correlation), plus the bit layouts of the shared types."""

import numpy as np

TAP_W = 36
BIN_W = 26
CODE_MEMORY_CHIPS = 1024

# Chip encodings on the code streams
CHIP_ZERO = 0b00
CHIP_PLUS = 0b01
CHIP_MINUS = 0b11
CHIP_OF_VALUE = {0: CHIP_ZERO, 1: CHIP_PLUS, -1: CHIP_MINUS}


def wrap(value, width):
    """Two's complement value of the low width bits of value."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Codes

def lfsr_bits(taps, seed, degree, count):
    """Output bits of the LFSR: output s[k-1], feedback is the XOR of the tapped stages into
    s[0] while every stage moves up by one."""
    stages = [(seed >> j) & 1 for j in range(degree)]
    bits = []
    for _ in range(count):
        bits.append(stages[degree - 1])
        feedback = 0
        for j in range(degree):
            if (taps >> j) & 1:
                feedback ^= stages[j]
        stages = [feedback] + stages[:-1]
    return bits


def chips_of_bits(bits):
    return [1 if bit == 0 else -1 for bit in bits]


def maximal_taps(degree):
    """Tap words of degree `degree` (top stage tapped) that give period 2^degree - 1, in
    increasing order."""
    period = (1 << degree) - 1
    found = []
    for taps in range(1 << (degree - 1), 1 << degree):
        bits = lfsr_bits(taps, 1, degree, 2 * period)
        if bits[:period] == bits[period:] and all(
            bits[:p] * (period // p) != bits[:period] for p in range(1, period) if period % p == 0
        ):
            found.append(taps)
    return found


class Slot:
    """One code slot: an m-sequence, a Gold code or a span of the code memory."""

    def __init__(self, kind, lfsr_a=None, lfsr_b=None, memory=None, base=0):
        self.kind = kind
        self.lfsr_a = lfsr_a
        self.lfsr_b = lfsr_b
        self.memory = memory
        self.base = base

    def chips(self, length):
        if self.kind == "mseq":
            taps, seed, degree = self.lfsr_a
            return chips_of_bits(lfsr_bits(taps, seed, degree, length))
        if self.kind == "gold":
            a = lfsr_bits(*self.lfsr_a, length)
            b = lfsr_bits(*self.lfsr_b, length)
            return chips_of_bits([x ^ y for x, y in zip(a, b)])
        if self.kind == "memory":
            return [self.memory[(self.base + i) % CODE_MEMORY_CHIPS] for i in range(length)]
        raise ValueError(self.kind)


# Correlation

def correlate(bins, chips):
    """R[t] = sum over m of B[(t+m) mod N] * c[m], exact."""
    length = len(chips)
    bins = np.asarray(bins, dtype=np.int64)
    taps = np.zeros(length, dtype=np.int64)
    for m, chip in enumerate(chips):
        if chip:
            taps += chip * np.roll(bins, -m)
    return taps


def expected_code(bank, chips, floor_flag):
    """Expected taps of one code: dict of rails to lists, and whether the floor was removed.
    bank maps 'on_i', 'on_q', 'mid_i', 'mid_q' to bin arrays."""
    code_sum = int(sum(chips))
    applied = bool(floor_flag) and code_sum in (1, -1)
    result = {}
    for rail, bins in bank.items():
        taps = correlate(bins, chips)
        if applied:
            taps = taps + code_sum * int(np.sum(np.asarray(bins, dtype=np.int64)))
        result[rail] = [wrap(int(v), TAP_W) for v in taps]
    return result, applied


# Bit layouts of tbs_pkg types (packed, first field at the top)

# scramble_cfg_t, the last field of capture_cfg_t, which the post-correlator never reads
SCRAMBLE_CFG_FIELDS = [
    ("epoch", 1), ("enable", 1), ("periodic_count", 8), ("burst_periods", 17),
    ("guard_periods", 7), ("pattern_periods", 26), ("burst_chips", 27), ("anchor", 48),
    ("window_start", 10), ("noise_start", 6), ("noise_log2", 3), ("match_factor", 16),
    ("counter", 128),
]
SCRAMBLE_CFG_W = sum(width for _, width in SCRAMBLE_CFG_FIELDS)

CAPTURE_CFG_FIELDS = [
    ("mode", 1), ("code_length", 11), ("code_count", 3), ("periods", 17), ("format", 2),
    ("floor_removal", 4), ("bin_offset", 10), ("noise_start", 10), ("noise_log2", 4),
    ("fp_threshold", 16), ("fp_window", 7), ("tap_spacing", 1), ("scramble", SCRAMBLE_CFG_W),
]
CAPTURE_CFG_W = sum(width for _, width in CAPTURE_CFG_FIELDS)


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def pack_capture_cfg(**values):
    return pack(CAPTURE_CFG_FIELDS, values)


# run_cfg_t: the fields above the slots, then slot[3] down to slot[0] in the low bits
RUN_CFG_TOP_FIELDS = [
    ("mode", 1), ("code_length", 11), ("carrier_freq", 32), ("carrier_phase", 32),
    ("timing_step", 35), ("timing_phase", 32), ("dc_shift", 4), ("dc_offset_i", 12),
    ("dc_offset_q", 12), ("stat_log2_window", 5),
]
SLOT_CFG_W = 60
SLOT_KINDS = {"mseq": 0, "gold": 1, "memory": 2}


def pack_slot_cfg(slot):
    """slot_cfg_t: kind, LFSR a and b as (degree, taps, seed), memory base."""
    def lfsr(fields):
        if fields is None:
            return 0
        taps, seed, degree = fields
        return (degree << 20) | (taps << 10) | seed

    base = slot.base if slot.kind == "memory" else 0
    return (SLOT_KINDS[slot.kind] << 58) | (lfsr(slot.lfsr_a) << 34) | (lfsr(slot.lfsr_b) << 10) | base


def pack_run_cfg(code_length, slots):
    word = pack(RUN_CFG_TOP_FIELDS, {"code_length": code_length})
    for index in reversed(range(4)):
        word <<= SLOT_CFG_W
        if index < len(slots):
            word |= pack_slot_cfg(slots[index])
    return word


def pack_contexts(configs):
    """control_ctx_cfg: context 0 in the low bits."""
    word = 0
    for index, config in enumerate(configs):
        word |= config << (index * CAPTURE_CFG_W)
    return word


def pack_tap_pair(first, second):
    """tap_t [1:0] with element 0 in the low bits; each tap is (i, q), i in the low half."""
    mask = (1 << TAP_W) - 1
    word = 0
    for index, (i, q) in enumerate((first, second)):
        word |= (((q & mask) << TAP_W) | (i & mask)) << (index * 2 * TAP_W)
    return word


def pack_bin_pair(first, second):
    """bin_t [1:0] with element 0 in the low bits; each bin is (i, q), i in the low half."""
    mask = (1 << BIN_W) - 1
    word = 0
    for index, (i, q) in enumerate((first, second)):
        word |= (((q & mask) << BIN_W) | (i & mask)) << (index * 2 * BIN_W)
    return word


TAP_PAIR_TAIL = [("index", 10), ("upper_valid", 1), ("code", 2), ("code_last", 1),
                 ("capture_last", 1), ("floor_applied", 1), ("scrambled", 1), ("tag", 3)]
TAP_PAIR_TAIL_W = sum(width for _, width in TAP_PAIR_TAIL)


def unpack_tap_pair(word):
    """tap_pair_t as a dict; taps as (i, q) tuples."""
    fields = {}
    shift = 0
    for name, width in reversed(TAP_PAIR_TAIL):
        fields[name] = (word >> shift) & ((1 << width) - 1)
        shift += width

    def tap(offset):
        raw = word >> offset
        return wrap(raw, TAP_W), wrap(raw >> TAP_W, TAP_W)

    tap_bits = 2 * TAP_W
    fields["midchip"] = [tap(shift), tap(shift + tap_bits)]
    shift += 2 * tap_bits
    fields["ontime"] = [tap(shift), tap(shift + tap_bits)]
    return fields
