"""Packed layouts of the resampler's ports, most significant field first."""

CHIP_SAMPLE = [("q", 10, True), ("i", 10, True)]

SAMPLE_BEAT = [
    ("valid", 1, False), ("run_start", 1, False), ("time_stamp", 64, False),
    ("clip_count", 5, False),
    ("s3", CHIP_SAMPLE), ("s2", CHIP_SAMPLE), ("s1", CHIP_SAMPLE), ("s0", CHIP_SAMPLE),
]

CHIP = [
    ("ontime", CHIP_SAMPLE), ("midchip", CHIP_SAMPLE), ("bin", 10, False),
    ("period_start", 1, False), ("capture_start", 1, False), ("capture_end", 1, False),
    ("scrambled", 1, False), ("no_context", 1, False), ("tag", 3, False),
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

SCRAMBLE_CFG = [
    ("epoch", 1, False), ("enable", 1, False), ("periodic_count", 8, False),
    ("burst_periods", 17, False),
    ("guard_periods", 7, False), ("pattern_periods", 26, False), ("burst_chips", 27, False),
    ("anchor", 48, False), ("window_start", 10, False), ("noise_start", 6, False),
    ("noise_log2", 3, False), ("match_factor", 16, False), ("counter", 128, False),
]

CAPTURE_CFG = [
    ("mode", 1, False), ("code_length", 11, False), ("code_count", 3, False),
    ("periods", 17, False), ("format", 2, False), ("floor_removal", 4, False),
    ("bin_offset", 10, False), ("noise_start", 10, False), ("noise_log2", 4, False),
    ("fp_threshold", 16, False), ("fp_window", 7, False), ("tap_spacing", 1, False),
    ("scramble", SCRAMBLE_CFG),
]

ALIGN = [("valid", 1, False), ("half_sample", 1, False), ("bin_delta", 10, False)]

TRACK_CHIP = [
    ("valid", 1, False), ("aligned", 1, False), ("ontime", CHIP_SAMPLE), ("midchip", CHIP_SAMPLE),
    ("code_phase", 10, False), ("scrambled", 1, False), ("run_period_low", 8, False),
    ("capture", [("valid", 1, False), ("tag", 3, False)]),
]

START = [("valid", 1, False), ("tag", 3, False), ("timestamp", 64, False), ("kind", 1, False),
         ("epoch", 1, False), ("position", 64, False)]
SCRAMBLED_START = [
    ("valid", 1, False), ("tag", 3, False), ("no_context", 1, False), ("epoch", 1, False),
    ("code_length", 11, False),
    ("window_start", 10, False), ("burst_chips", 27, False), ("position", 64, False),
]
KEYSTREAM_NEXT = [("valid", 1, False), ("position", 64, False)]
END = [("valid", 1, False), ("tag", 3, False), ("periods_done", 17, False)]
MARK = [("valid", 1, False), ("tag", 3, False)]
SLIP = [("valid", 1, False), ("tag", 3, False), ("period", 17, False), ("bin", 10, False)]
CLIP = [("valid", 1, False), ("tag", 3, False), ("count", 5, False)]

NUMBERED_CHIP = [
    ("valid", 1, False), ("keep", 1, False), ("unit_first", 1, False), ("unit_pair", 1, False),
    ("storage", 2, False), ("period", 17, False), ("chip", CHIP),
]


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
            value = values.get(name, 0) & ((1 << bits) - 1)
        result = (result << bits) | value
    return result


def unpack(layout, value):
    """Dictionary of a packed struct's fields."""
    fields = {}
    shift = width(layout)
    for field in layout:
        name, kind = field[0], field[1]
        bits = width(kind) if isinstance(kind, list) else kind
        shift -= bits
        raw = (value >> shift) & ((1 << bits) - 1)
        if isinstance(kind, list):
            fields[name] = unpack(kind, raw)
        elif field[2] and raw >> (bits - 1):
            fields[name] = raw - (1 << bits)
        else:
            fields[name] = raw
    return fields
