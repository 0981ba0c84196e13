"""Packed layouts of the acquisition's ports, most significant field first."""

CHIP_SAMPLE = [("q", 10), ("i", 10)]

SAMPLE_BEAT = [
    ("valid", 1), ("run_start", 1), ("time_stamp", 64), ("clip_count", 5),
    ("s3", CHIP_SAMPLE), ("s2", CHIP_SAMPLE), ("s1", CHIP_SAMPLE), ("s0", CHIP_SAMPLE),
]

LFSR = [("degree", 4), ("taps", 10), ("seed", 10)]
SLOT = [("kind", 2), ("lfsr_a", LFSR), ("lfsr_b", LFSR), ("mem_base", 10)]

RUN_CFG = [
    ("mode", 1), ("code_length", 11), ("carrier_freq", 32), ("carrier_phase", 32),
    ("timing_step", 35), ("timing_phase", 32), ("dc_shift", 4), ("dc_offset_i", 12),
    ("dc_offset_q", 12), ("stat_log2_window", 5),
    ("slot3", SLOT), ("slot2", SLOT), ("slot1", SLOT), ("slot0", SLOT),
]

ACQ_CFG = [
    ("segments", 4), ("detect_factor", 16), ("bit_factor", 16), ("lock_count", 8),
    ("loss_count", 8), ("noise_shift", 4),
]

TRACK_CFG = [
    ("log2_periods", 4), ("fll_enable", 1), ("pll_proportional", 5), ("pll_integral", 5),
    ("dll_proportional", 5), ("dll_integral", 5), ("fll_shift", 5), ("carrier_threshold", 16),
    ("code_threshold", 16),
]

LOOP_CFG = [("acq", ACQ_CFG), ("track", TRACK_CFG)]

PROMPT = [("valid", 1), ("power", 42)]

ALIGN = [("valid", 1), ("half_sample", 1), ("bin_delta", 10)]

STATUS = [
    ("state", 2), ("run_count", 8), ("phase", 11), ("noise", 32), ("dwells", 32),
    ("detections", 16), ("misses", 16),
]


def width(layout):
    return sum(width(kind) if isinstance(kind, list) else kind for _, kind in layout)


def pack(layout, values):
    """Integer of a packed struct; missing fields are zero."""
    result = 0
    for name, kind in layout:
        if isinstance(kind, list):
            bits = width(kind)
            value = pack(kind, values.get(name, {}))
        else:
            bits = kind
            value = int(values.get(name, 0)) & ((1 << bits) - 1)
        result = (result << bits) | value
    return result


def unpack(layout, value):
    """Dictionary of a packed struct's fields, all unsigned."""
    fields = {}
    shift = width(layout)
    for name, kind in layout:
        bits = width(kind) if isinstance(kind, list) else kind
        shift -= bits
        part = (value >> shift) & ((1 << bits) - 1)
        fields[name] = unpack(kind, part) if isinstance(kind, list) else part
    return fields
