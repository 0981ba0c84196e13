"""Packed layouts of the tracking unit's own ports; the shared ones come from port_layouts."""

from port_layouts import CHIP_SAMPLE, LOOP_CFG, PROMPT, RUN_CFG, TRACK_CFG, pack, unpack, width  # noqa: F401

TRACK_CHIP = [
    ("valid", 1, False), ("aligned", 1, False), ("ontime", CHIP_SAMPLE), ("midchip", CHIP_SAMPLE),
    ("code_phase", 10, False), ("capture", [("valid", 1, False), ("tag", 3, False)]),
]

TRACK_STATUS = [
    ("stage", 2, False), ("carrier_lock", 1, False), ("code_lock", 1, False),
    ("freq", 32, True), ("rate", 32, True), ("phase_error", 16, True), ("code_error", 16, True),
]

CHIP_CODES = {1: 0b01, -1: 0b11, 0: 0b00}
