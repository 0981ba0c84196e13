"""Packed layouts of the tracking unit's own ports; the shared ones come from port_layouts."""

from port_layouts import CHIP_SAMPLE, LOOP_CFG, PROMPT, RUN_CFG, TRACK_CFG, pack, unpack, width  # noqa: F401

TRACK_CHIP = [
    ("valid", 1, False), ("aligned", 1, False), ("ontime", CHIP_SAMPLE), ("midchip", CHIP_SAMPLE),
    ("code_phase", 10, False), ("scrambled", 1, False), ("run_period_low", 8, False),
    ("capture", [("valid", 1, False), ("tag", 3, False)]),
]

TRACK_STATUS = [
    ("stage", 2, False), ("carrier_lock", 1, False), ("code_lock", 1, False),
    ("freq", 32, True), ("rate", 32, True), ("phase_error", 16, True), ("code_error", 16, True),
]

SCRAMBLE_CFG = [
    ("enable", 1, False), ("periodic_count", 8, False), ("burst_periods", 17, False),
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

CHIP_CODES = {1: 0b01, -1: 0b11, 0: 0b00}
