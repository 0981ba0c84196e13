"""Packed structs of the shared package that the keystream unit sees, as flat integers.

A packed struct puts its first member in the most significant bits.
"""

KS_POS_W = 64
KS_BLOCK_W = 128

SCRAMBLE_CFG_FIELDS = [
    ("epoch", 1), ("enable", 1), ("periodic_count", 8), ("burst_periods", 17), ("guard_periods", 7),
    ("pattern_periods", 26), ("burst_chips", 27), ("anchor", 48), ("window_start", 10),
    ("noise_start", 6), ("noise_log2", 3), ("match_factor", 16), ("counter", KS_BLOCK_W),
]

KEYSTREAM_NEXT_FIELDS = [("valid", 1), ("position", KS_POS_W)]

SCRAMBLED_START_FIELDS = [
    ("valid", 1), ("tag", 3), ("no_context", 1), ("epoch", 1), ("code_length", 11),
    ("window_start", 10), ("burst_chips", 27), ("position", KS_POS_W),
]


def width(fields):
    return sum(size for _, size in fields)


def pack(fields, values):
    """Flat integer of a struct; missing fields are zero."""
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
