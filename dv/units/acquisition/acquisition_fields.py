"""Packed layouts of the acquisition's own ports; the shared ones come from port_layouts."""

from port_layouts import ALIGN, LOOP_CFG, PERIOD_DECISION, PROMPT, RUN_CFG, SAMPLE_BEAT, pack, unpack  # noqa: F401

STATUS = [
    ("state", 2, False), ("run_count", 8, False), ("phase", 11, False), ("noise", 32, False),
    ("dwells", 32, False), ("detections", 16, False), ("misses", 16, False),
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

VERDICT_LATENCY = 11
