"""Register map of the block as software sees it."""

from dataclasses import dataclass

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str  # RO, RW, WO or W1C
    reset: int
    mask: int  # bits that exist


def _registers():
    table = [
        ("ID", 0x000, "RO", 0x54425355, 0xFFFFFFFF),
        ("VERSION", 0x004, "RO", 0x00010002, 0xFFFFFFFF),
        ("CTRL", 0x008, "WO", 0, 0x7F),
        ("STATUS", 0x00C, "RO", 0, 0x71FF),
        ("IRQ_STATUS", 0x010, "W1C", 0, 0x7FF),
        ("IRQ_ENABLE", 0x014, "RW", 0, 0x7FF),
        ("RUN_CONTROL", 0x018, "RW", 0, 0x3),
        ("CAPTURE_COUNT", 0x01C, "RW", 1, 0xFFFFFFFF),
        ("TIME_LO", 0x020, "RO", 0, 0xFFFFFFFF),
        ("TIME_HI", 0x024, "RO", 0, 0xFFFFFFFF),
        ("TRIGGER_TIME_LO", 0x028, "RO", 0, 0xFFFFFFFF),
        ("TRIGGER_TIME_HI", 0x02C, "RO", 0, 0xFFFFFFFF),
        ("CAPTURES_STARTED", 0x030, "RO", 0, 0xFFFFFFFF),
        ("CAPTURES_DROPPED", 0x034, "RO", 0, 0xFFFFFFFF),
        ("RECORDS_PUBLISHED", 0x038, "RO", 0, 0xFFFFFFFF),
        ("RECORDS_DISCARDED", 0x03C, "RO", 0, 0xFFFFFFFF),
        ("SLIP_TOTAL", 0x040, "RO", 0, 0xFFFFFFFF),
        ("SLIP_LAST", 0x044, "RO", 0, 0x7FFFFFF),
        ("DC_CONTROL", 0x048, "RW", 0, 0x1),
        ("STAT_POWER_LO", 0x050, "RO", 0, 0xFFFFFFFF),
        ("STAT_POWER_HI", 0x054, "RO", 0, 0xFF),
        ("STAT_PEAK", 0x058, "RO", 0, 0xFF),
        ("CLIP_TOTAL", 0x05C, "RO", 0, 0xFFFFFFFF),
        ("STAT_DC", 0x060, "RO", 0, 0x0FFF0FFF),
        ("STAT_WINDOW", 0x064, "RW", 10, 0x1F),
        ("MODE", 0x100, "RW", 0, 0x1),
        ("CODE_LENGTH", 0x104, "RW", 255, 0x7FF),
        ("CODE_COUNT", 0x108, "RW", 1, 0x7),
        ("PERIODS", 0x10C, "RW", 1, 0x1FFFF),
        ("FORMAT", 0x110, "RW", 0, 0x3),
        ("FLOOR_REMOVAL", 0x114, "RW", 0, 0xF),
        ("BIN_OFFSET", 0x118, "RW", 0, 0x3FF),
        ("NOISE_WINDOW", 0x11C, "RW", 0, 0x000F03FF),
        ("CARRIER_FREQ", 0x120, "RW", 0, 0xFFFFFFFF),
        ("CARRIER_PHASE", 0x124, "RW", 0, 0xFFFFFFFF),
        ("TIMING_STEP_LO", 0x128, "RW", 0, 0xFFFFFFFF),
        ("TIMING_STEP_HI", 0x12C, "RW", 2, 0x7),
        ("TIMING_PHASE", 0x130, "RW", 0, 0xFFFFFFFF),
        ("DC_SHIFT", 0x134, "RW", 8, 0xF),
        ("DC_OFFSET", 0x138, "RW", 0, 0x0FFF0FFF),
        ("FP_CONTROL", 0x140, "RW", 0x00201800, 0x007FFFFF),
        ("TAP_SPACING", 0x144, "RW", 0, 0x1),
        ("SCR_CONTROL", 0x148, "RW", 0, 0xFF01),
        ("SCR_BURST", 0x14C, "RW", 1, 0x1FFFF),
        ("SCR_WINDOW", 0x150, "RW", 0x05200000, 0x073F03FF),
        ("SCR_MATCH", 0x154, "RW", 0x1000, 0xFFFF),
        ("SCR_ANCHOR_LO", 0x158, "RW", 0, 0xFFFFFFFF),
        ("SCR_ANCHOR_HI", 0x15C, "RW", 0, 0xFFFF),
        ("ACQ_CONTROL", 0x160, "RW", 0x4, 0xF),
        ("ACQ_DETECT", 0x164, "RW", 0x400, 0xFFFF),
        ("ACQ_BIT", 0x168, "RW", 0x200, 0xFFFF),
        ("ACQ_COUNTS", 0x16C, "RW", 0x00040303, 0x000FFFFF),
        ("ACQ_STATUS", 0x170, "RO", 0, 0xFF03),
        ("ACQ_PHASE", 0x174, "RO", 0, 0x7FF),
        ("ACQ_NOISE", 0x178, "RO", 0, 0xFFFFFFFF),
        ("ACQ_DWELLS", 0x17C, "RO", 0, 0xFFFFFFFF),
        ("TRACK_CONTROL", 0x180, "RW", 0x11, 0x1F),
        ("PLL_GAINS", 0x184, "RW", 0xE01, 0x1F1F),
        ("DLL_GAINS", 0x188, "RW", 0xD01, 0x1F1F),
        ("FLL_GAIN", 0x18C, "RW", 0x1, 0x1F),
        ("LOCK_THRESHOLD", 0x190, "RW", 0x08000200, 0xFFFFFFFF),
        ("ACQ_EVENTS", 0x194, "RO", 0, 0xFFFFFFFF),
        ("TRACK_STATUS", 0x198, "RO", 0, 0xF),
        ("TRACK_FREQ", 0x19C, "RO", 0, 0xFFFFFFFF),
        ("TRACK_RATE", 0x1A0, "RO", 0, 0xFFFFFFFF),
        ("TRACK_ERRORS", 0x1A4, "RO", 0, 0xFFFFFFFF),
    ]
    table += [(f"SCR_KEY{word}", 0x1B0 + 4 * word, "WO", 0, 0xFFFFFFFF) for word in range(4)]
    table += [(f"SCR_COUNTER{word}", 0x1C0 + 4 * word, "RW", 0, 0xFFFFFFFF) for word in range(4)]
    table += [
        ("RUN_PERIOD_LO", 0x1D0, "RO", 0, 0xFFFFFFFF),
        ("RUN_PERIOD_HI", 0x1D4, "RO", 0, 0xFFFF),
        ("MISS_RUN_START_LO", 0x1D8, "RO", 0, 0xFFFFFFFF),
        ("MISS_RUN_START_HI", 0x1DC, "RO", 0, 0xFFFF),
        ("MISS_RUN_LENGTH", 0x1E0, "RO", 0, 0xFFFFFFFF),
    ]
    for slot in range(4):
        base = 0x200 + 16 * slot
        table += [
            (f"SLOT{slot}_KIND", base, "RW", 3, 0x3),
            (f"SLOT{slot}_LFSR_A", base + 4, "RW", 0, 0x0F0FFFFF),
            (f"SLOT{slot}_LFSR_B", base + 8, "RW", 0, 0x0F0FFFFF),
            (f"SLOT{slot}_MEM_BASE", base + 12, "RW", 0, 0x3FF),
        ]
    table += [
        ("RING_BASE_LO", 0x300, "RW", 0, 0xFFFFFFF0),
        ("RING_BASE_HI", 0x304, "RW", 0, 0xFF),
        ("RING_STRIDE", 0x308, "RW", 0, 0x00FFFFF0),
        ("RING_COUNT", 0x30C, "RW", 0, 0xFFFF),
        ("RING_PRODUCER", 0x310, "RO", 0, 0xFFFF),
        ("RING_CONSUMER", 0x314, "RW", 0, 0xFFFF),
    ]
    table += [(f"CODE_MEM{word}", 0x1000 + 4 * word, "RW", 0, 0xFFFFFFFF) for word in range(64)]
    return {name: Register(name, offset, access, reset, mask) for name, offset, access, reset, mask in table}


REGISTERS = _registers()
BY_OFFSET = {reg.offset: reg for reg in REGISTERS.values()}


def offset(name):
    return REGISTERS[name].offset


def slot_offset(slot, field):
    return 0x200 + 16 * slot + {"KIND": 0, "LFSR_A": 4, "LFSR_B": 8, "MEM_BASE": 12}[field]


# CTRL bits
START, STOP, ABORT, COMMIT, ARM, DISARM, RING_INIT = (1 << bit for bit in range(7))

# STATUS bits and states
READY, COMMIT_PENDING, COMMIT_ERROR, ARMED, RING_HALTED, READOUT_BUSY = (1 << bit for bit in range(6))
CODE_LOCK, CARRIER_LOCK, CORRELATING = 1 << 6, 1 << 7, 1 << 8
STATE_CLEAR, STATE_IDLE, STATE_PENDING, STATE_ACQUIRE, STATE_PULL_IN, STATE_RUN, STATE_STOPPING, \
    STATE_RESTART = range(8)


def status_state(status):
    return (status >> 12) & 0x7


# IRQ_STATUS bits
IRQ_RECORD, IRQ_DISCARD, IRQ_DROP, IRQ_BUS_ERROR, IRQ_FATAL, IRQ_LOCK_LOST, IRQ_SLIP, IRQ_COMMIT_ERROR, \
    IRQ_TRIGGER, IRQ_RUN_DONE, IRQ_MISS_RUN = (1 << bit for bit in range(11))

# Run kinds
RUN_SINGLE, RUN_COUNTED, RUN_CONTINUOUS = 0, 1, 2

# Configuration registers by how a committed change acts
CAPTURE_LEVEL = {"CODE_COUNT", "PERIODS", "FORMAT", "FLOOR_REMOVAL", "NOISE_WINDOW", "FP_CONTROL", "TAP_SPACING"}
# Capture-level registers whose committed change waits out the scrambler hold
SCRAMBLER = {"SCR_CONTROL", "SCR_BURST", "SCR_WINDOW", "SCR_MATCH", "SCR_ANCHOR_LO", "SCR_ANCHOR_HI"} \
    | {f"SCR_KEY{w}" for w in range(4)} | {f"SCR_COUNTER{w}" for w in range(4)}
RUN_LEVEL = {"MODE", "CODE_LENGTH", "BIN_OFFSET", "CARRIER_FREQ", "CARRIER_PHASE", "TIMING_STEP_LO",
             "TIMING_STEP_HI", "TIMING_PHASE", "DC_SHIFT", "DC_OFFSET", "ACQ_CONTROL", "ACQ_DETECT",
             "ACQ_BIT", "ACQ_COUNTS", "TRACK_CONTROL", "PLL_GAINS", "DLL_GAINS", "FLL_GAIN",
             "LOCK_THRESHOLD"} | {f"SLOT{s}_{f}" for s in range(4) for f in ("KIND", "LFSR_A", "LFSR_B", "MEM_BASE")}
