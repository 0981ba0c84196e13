"""Packed structs of the shared package that the live-correlator testbench drives and reads.

A packed struct puts its first member in the most significant bits, and a packed array
[n-1:0] puts element 0 in the least significant bits.
"""

CHIP_W = 10
TAP_W = 36
TAG_W = 3

CHIP_FIELDS = [
    ("ontime_q", CHIP_W), ("ontime_i", CHIP_W), ("midchip_q", CHIP_W), ("midchip_i", CHIP_W),
    ("bin", 10), ("period_start", 1), ("capture_start", 1), ("capture_end", 1),
    ("scrambled", 1), ("no_context", 1), ("tag", TAG_W),
]

SCRAMBLED_START_FIELDS = [
    ("valid", 1), ("tag", TAG_W), ("no_context", 1), ("epoch", 1), ("code_length", 11),
    ("window_start", 10), ("burst_chips", 27), ("position", 64),
]

TAP_FIELDS = [("q", TAP_W), ("i", TAP_W)]

# Status word of the harness, most significant first
STATUS_FIELDS = [
    ("take", 3), ("keystream_start", 1), ("job_pending", 1), ("job_valid", 1), ("job_tag", TAG_W),
    ("data_valid", 1), ("dropped_valid", 1), ("dropped_tag", TAG_W),
]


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


def signed(value, size):
    return value - (1 << size) if value >> (size - 1) else value


def unpack_taps(word):
    """Two tap_t of a packed [1:0] array as [(i, q) of tap 0, (i, q) of tap 1]."""
    size = width(TAP_FIELDS)
    taps = []
    for index in range(2):
        fields = unpack(TAP_FIELDS, (word >> (index * size)) & ((1 << size) - 1))
        taps.append((signed(fields["i"], TAP_W), signed(fields["q"], TAP_W)))
    return taps
