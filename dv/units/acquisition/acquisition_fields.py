"""Packed layouts of the acquisition's own ports; the shared ones come from port_layouts."""

from port_layouts import ALIGN, LOOP_CFG, PERIOD_DECISION, PROMPT, RUN_CFG, SAMPLE_BEAT, pack, unpack  # noqa: F401

STATUS = [
    ("state", 2, False), ("run_count", 8, False), ("phase", 11, False), ("noise", 32, False),
    ("dwells", 32, False), ("detections", 16, False), ("misses", 16, False),
]
