"""Packed layouts of ports shared by several units, most significant field first.

A field is (name, bits, signed) or (name, layout) for a nested struct.
"""

CHIP_SAMPLE = [("q", 10, True), ("i", 10, True)]

SAMPLE_BEAT = [
    ("valid", 1, False), ("run_start", 1, False), ("time_stamp", 64, False),
    ("clip_count", 5, False),
    ("s3", CHIP_SAMPLE), ("s2", CHIP_SAMPLE), ("s1", CHIP_SAMPLE), ("s0", CHIP_SAMPLE),
]

LFSR = [("degree", 4, False), ("taps", 10, False), ("seed", 10, False)]
SLOT = [("kind", 2, False), ("lfsr_a", LFSR), ("lfsr_b", LFSR), ("mem_base", 10, False)]

RUN_CFG = [
    ("mode", 1, False), ("code_length", 11, False), ("carrier_freq", 32, False),
    ("carrier_phase", 32, False), ("timing_step", 35, False), ("timing_phase", 32, False),
    ("dc_shift", 4, False), ("dc_offset_i", 12, True), ("dc_offset_q", 12, True),
    ("stat_log2_window", 5, False),
    ("slot3", SLOT), ("slot2", SLOT), ("slot1", SLOT), ("slot0", SLOT),
]

ACQ_CFG = [
    ("segments", 4, False), ("detect_factor", 16, False), ("bit_factor", 16, False),
    ("lock_count", 8, False), ("loss_count", 8, False), ("noise_shift", 4, False),
]

TRACK_CFG = [
    ("log2_periods", 4, False), ("fll_enable", 1, False), ("pll_proportional", 5, False),
    ("pll_integral", 5, False), ("dll_proportional", 5, False), ("dll_integral", 5, False),
    ("fll_shift", 5, False), ("carrier_threshold", 16, False), ("code_threshold", 16, False),
]

LOOP_CFG = [("acq", ACQ_CFG), ("track", TRACK_CFG)]

CAPTURE_MARK = [("valid", 1, False), ("tag", 3, False)]

PROMPT = [
    ("valid", 1, False), ("power", 42, False), ("run_period_low", 8, False),
    ("capture", CAPTURE_MARK),
]

PERIOD_DECISION = [
    ("valid", 1, False), ("in_capture", 1, False), ("tag", 3, False), ("miss", 1, False),
    ("run_period_low", 8, False),
]

ALIGN = [("valid", 1, False), ("half_sample", 1, False), ("bin_delta", 10, False)]


def width(layout):
    return sum(width(field[1]) if isinstance(field[1], list) else field[1] for field in layout)


def pack(layout, values):
    """Integer of a packed struct; missing fields are zero."""
    result = 0
    for field in layout:
        name, kind = field[0], field[1]
        if isinstance(kind, list):
            bits = width(kind)
            value = pack(kind, values.get(name, {}))
        else:
            bits = kind
            value = int(values.get(name, 0))
        result = (result << bits) | (value & ((1 << bits) - 1))
    return result


def unpack(layout, value):
    """Dict of a packed struct's fields, signed fields sign-extended."""
    result = {}
    position = width(layout)
    for field in layout:
        name, kind = field[0], field[1]
        bits = width(kind) if isinstance(kind, list) else kind
        position -= bits
        raw = (value >> position) & ((1 << bits) - 1)
        if isinstance(kind, list):
            result[name] = unpack(kind, raw)
        else:
            signed = len(field) > 2 and field[2]
            result[name] = raw - (1 << bits) if signed and raw >> (bits - 1) else raw
    return result
