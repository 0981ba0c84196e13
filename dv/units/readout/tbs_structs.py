"""Packed structs of the shared package as flat integers.

A packed struct puts its first member in the most significant bits, and a packed array
[n-1:0] puts element 0 in the least significant bits.
"""

TAP_W = 36
CONTEXTS = 8

TAP_PAIR_FIELDS = [
    ("ontime1_q", TAP_W), ("ontime1_i", TAP_W), ("ontime0_q", TAP_W), ("ontime0_i", TAP_W),
    ("midchip1_q", TAP_W), ("midchip1_i", TAP_W), ("midchip0_q", TAP_W), ("midchip0_i", TAP_W),
    ("index", 10), ("upper_valid", 1), ("code", 2), ("code_last", 1), ("capture_last", 1),
    ("floor_applied", 1), ("scrambled", 1), ("tag", 3),
]

# scramble_cfg_t inside capture_cfg_t, its fields prefixed scr_
SCRAMBLE_CFG_FIELDS = [
    ("scr_epoch", 1), ("scr_enable", 1), ("scr_periodic_count", 8), ("scr_burst_periods", 17),
    ("scr_guard_periods", 7), ("scr_pattern_periods", 26), ("scr_burst_chips", 27),
    ("scr_anchor", 48), ("scr_window_start", 10), ("scr_noise_start", 6), ("scr_noise_log2", 3),
    ("scr_match_factor", 16), ("scr_counter", 128),
]

CAPTURE_CFG_FIELDS = [
    ("mode", 1), ("code_length", 11), ("code_count", 3), ("periods", 17), ("format", 2),
    ("floor_removal", 4), ("bin_offset", 10), ("noise_start", 10), ("noise_log2", 4),
    ("fp_threshold", 16), ("fp_window", 7), ("tap_spacing", 1),
] + SCRAMBLE_CFG_FIELDS

CAPTURE_STATUS_FIELDS = [
    ("sequence_number", 32), ("timestamp", 64), ("periods_done", 17), ("slip_count", 16),
    ("clip_count", 32), ("dropped_before", 16), ("missed_periods", 15), ("miss_run", 1),
    ("lock_lost", 1), ("sample_gap", 1), ("ended", 1), ("kind", 1), ("ks_block", 128),
    ("ks_bit", 7),
]

PAYLOAD_BEAT_FIELDS = [
    ("data", 128), ("code", 2), ("code_last", 1), ("capture_last", 1), ("floor_applied", 1),
    ("tag", 3), ("noise_mean", 32), ("peak_power", 32), ("match", 1),
]

TOA_RESULT_FIELDS = [("tag", 3), ("code", 2), ("computed", 1), ("toa", 64)]

NOISE_RESULT_FIELDS = [("tag", 3), ("code", 2), ("mean", 2 * TAP_W)]

RING_CFG_FIELDS = [("base", 40), ("stride", 24), ("count", 16), ("consumer", 16)]


def width(fields):
    return sum(size for _, size in fields)


def pack(fields, values):
    """Flat integer of a struct; missing fields are zero, signed values are wrapped."""
    word = 0
    for name, size in fields:
        word = (word << size) | (int(values.get(name, 0)) & ((1 << size) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, size in reversed(fields):
        values[name] = word & ((1 << size) - 1)
        word >>= size
    return values


def pack_array(fields, elements):
    """Packed array [n-1:0] of structs, element 0 lowest."""
    size = width(fields)
    word = 0
    for position, element in enumerate(elements):
        word |= pack(fields, element) << (position * size)
    return word


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value
