"""Register map, field layouts and record rules of the interface specification, for the control tests."""

import dataclasses

ID_VALUE = 0x54425355
VERSION_MAJOR = 1
VERSION_MINOR = 2
VERSION_VALUE = VERSION_MAJOR << 16 | VERSION_MINOR

OKAY, SLVERR, DECERR = 0, 2, 3


@dataclasses.dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str  # RO, RW, WO or W1C
    reset: int
    mask: int = 0xFFFFFFFF  # bits that exist


def _slot_registers():
    registers = []
    for slot in range(4):
        base = 0x200 + 16 * slot
        registers += [
            Register(f"SLOT{slot}_KIND", base + 0x0, "RW", 3, 0x3),
            Register(f"SLOT{slot}_LFSR_A", base + 0x4, "RW", 0, 0x0F0FFFFF),
            Register(f"SLOT{slot}_LFSR_B", base + 0x8, "RW", 0, 0x0F0FFFFF),
            Register(f"SLOT{slot}_MEM_BASE", base + 0xC, "RW", 0, 0x3FF),
        ]
    return registers


REGISTERS = [
    Register("ID", 0x000, "RO", ID_VALUE),
    Register("VERSION", 0x004, "RO", VERSION_VALUE),
    Register("CTRL", 0x008, "WO", 0, 0x7F),
    Register("STATUS", 0x00C, "RO", 0, 0x71FF),
    Register("IRQ_STATUS", 0x010, "W1C", 0, 0x7FF),
    Register("IRQ_ENABLE", 0x014, "RW", 0, 0x7FF),
    Register("RUN_CONTROL", 0x018, "RW", 0, 0x3),
    Register("CAPTURE_COUNT", 0x01C, "RW", 1),
    Register("TIME_LO", 0x020, "RO", 0),
    Register("TIME_HI", 0x024, "RO", 0),
    Register("TRIGGER_TIME_LO", 0x028, "RO", 0),
    Register("TRIGGER_TIME_HI", 0x02C, "RO", 0),
    Register("CAPTURES_STARTED", 0x030, "RO", 0),
    Register("CAPTURES_DROPPED", 0x034, "RO", 0),
    Register("RECORDS_PUBLISHED", 0x038, "RO", 0),
    Register("RECORDS_DISCARDED", 0x03C, "RO", 0),
    Register("SLIP_TOTAL", 0x040, "RO", 0),
    Register("SLIP_LAST", 0x044, "RO", 0, 0x07FFFFFF),
    Register("DC_CONTROL", 0x048, "RW", 0, 0x1),
    Register("STAT_POWER_LO", 0x050, "RO", 0),
    Register("STAT_POWER_HI", 0x054, "RO", 0, 0xFF),
    Register("STAT_PEAK", 0x058, "RO", 0, 0xFF),
    Register("CLIP_TOTAL", 0x05C, "RO", 0),
    Register("STAT_DC", 0x060, "RO", 0, 0x0FFF0FFF),
    Register("STAT_WINDOW", 0x064, "RW", 10, 0x1F),
    Register("MODE", 0x100, "RW", 0, 0x1),
    Register("CODE_LENGTH", 0x104, "RW", 255, 0x7FF),
    Register("CODE_COUNT", 0x108, "RW", 1, 0x7),
    Register("PERIODS", 0x10C, "RW", 1, 0x1FFFF),
    Register("FORMAT", 0x110, "RW", 0, 0x3),
    Register("FLOOR_REMOVAL", 0x114, "RW", 0, 0xF),
    Register("BIN_OFFSET", 0x118, "RW", 0, 0x3FF),
    Register("NOISE_WINDOW", 0x11C, "RW", 0, 0x000F03FF),
    Register("CARRIER_FREQ", 0x120, "RW", 0),
    Register("CARRIER_PHASE", 0x124, "RW", 0),
    Register("TIMING_STEP_LO", 0x128, "RW", 0),
    Register("TIMING_STEP_HI", 0x12C, "RW", 2, 0x7),
    Register("TIMING_PHASE", 0x130, "RW", 0),
    Register("DC_SHIFT", 0x134, "RW", 8, 0xF),
    Register("DC_OFFSET", 0x138, "RW", 0, 0x0FFF0FFF),
    Register("FP_CONTROL", 0x140, "RW", 0x00201800, 0x007FFFFF),
    Register("TAP_SPACING", 0x144, "RW", 0, 0x1),
    Register("SCR_CONTROL", 0x148, "RW", 0, 0x0000FF01),
    Register("SCR_BURST", 0x14C, "RW", 1, 0x1FFFF),
    Register("SCR_WINDOW", 0x150, "RW", 0x05200000, 0x073F03FF),
    Register("SCR_MATCH", 0x154, "RW", 0x1000, 0xFFFF),
    Register("SCR_ANCHOR_LO", 0x158, "RW", 0),
    Register("SCR_ANCHOR_HI", 0x15C, "RW", 0, 0xFFFF),
    Register("ACQ_CONTROL", 0x160, "RW", 0x4, 0xF),
    Register("ACQ_DETECT", 0x164, "RW", 0x400, 0xFFFF),
    Register("ACQ_BIT", 0x168, "RW", 0x200, 0xFFFF),
    Register("ACQ_COUNTS", 0x16C, "RW", 0x00040303, 0x000FFFFF),
    Register("ACQ_STATUS", 0x170, "RO", 0, 0xFF03),
    Register("ACQ_PHASE", 0x174, "RO", 0, 0x7FF),
    Register("ACQ_NOISE", 0x178, "RO", 0),
    Register("ACQ_DWELLS", 0x17C, "RO", 0),
    Register("TRACK_CONTROL", 0x180, "RW", 0x11, 0x1F),
    Register("PLL_GAINS", 0x184, "RW", 0xE01, 0x1F1F),
    Register("DLL_GAINS", 0x188, "RW", 0xD01, 0x1F1F),
    Register("FLL_GAIN", 0x18C, "RW", 0x1, 0x1F),
    Register("LOCK_THRESHOLD", 0x190, "RW", 0x08000200),
    Register("ACQ_EVENTS", 0x194, "RO", 0),
    Register("TRACK_STATUS", 0x198, "RO", 0, 0xF),
    Register("TRACK_FREQ", 0x19C, "RO", 0),
    Register("TRACK_RATE", 0x1A0, "RO", 0),
    Register("TRACK_ERRORS", 0x1A4, "RO", 0),
    *[Register(f"SCR_KEY{word}", 0x1B0 + 4 * word, "WO", 0) for word in range(4)],
    *[Register(f"SCR_COUNTER{word}", 0x1C0 + 4 * word, "RW", 0) for word in range(4)],
    Register("RUN_PERIOD_LO", 0x1D0, "RO", 0),
    Register("RUN_PERIOD_HI", 0x1D4, "RO", 0, 0xFFFF),
    Register("MISS_RUN_START_LO", 0x1D8, "RO", 0),
    Register("MISS_RUN_START_HI", 0x1DC, "RO", 0, 0xFFFF),
    Register("MISS_RUN_LENGTH", 0x1E0, "RO", 0),
    *_slot_registers(),
    Register("RING_BASE_LO", 0x300, "RW", 0, 0xFFFFFFF0),
    Register("RING_BASE_HI", 0x304, "RW", 0, 0xFF),
    Register("RING_STRIDE", 0x308, "RW", 0, 0x00FFFFF0),
    Register("RING_COUNT", 0x30C, "RW", 0, 0xFFFF),
    Register("RING_PRODUCER", 0x310, "RO", 0, 0xFFFF),
    Register("RING_CONSUMER", 0x314, "RW", 0, 0xFFFF),
]

BY_NAME = {register.name: register for register in REGISTERS}
CODE_MEM_BASE = 0x1000
CODE_MEM_WORDS = 64


def addr(name):
    return BY_NAME[name].offset


def is_mapped(offset):
    word = offset & ~3
    if CODE_MEM_BASE <= word < CODE_MEM_BASE + 4 * CODE_MEM_WORDS:
        return True
    return any(register.offset == word for register in REGISTERS)


# CTRL bits
START, STOP, ABORT, COMMIT, ARM, DISARM, RING_INIT = (1 << bit for bit in range(7))

# STATUS
READY, COMMIT_PENDING, COMMIT_ERROR, ARMED, RING_HALTED, READOUT_BUSY = (1 << bit for bit in range(6))
CODE_LOCK, CARRIER_LOCK, CORRELATING = 1 << 6, 1 << 7, 1 << 8
CLEAR, IDLE, PENDING, ACQUIRE, PULL_IN, RUN, STOPPING, RESTART = range(8)


def state_of(status):
    return (status >> 12) & 7


# IRQ bits
IRQ_NAMES = ["RECORD", "DISCARD", "DROP", "BUS_ERROR", "FATAL", "LOCK_LOST", "SLIP",
             "COMMIT_ERROR", "TRIGGER", "RUN_DONE", "MISS_RUN"]
IRQ = {name: 1 << bit for bit, name in enumerate(IRQ_NAMES)}

SINGLE, COUNTED, CONTINUOUS = 0, 1, 2
MSEQ, GOLD, MEMORY, UNUSED = 0, 1, 2, 3
RAW, TAP_FLOAT, BLOCK_FLOAT = 0, 1, 2
CHIP_SPACING, HALF_CHIP_SPACING = 0, 1
SHARED_REF, TRACKING = 0, 1

# Header flags and layout (32-bit words within the header)
FLAGS = ["LOCK_LOST", "SAMPLE_GAP", "SLIPS", "CAPTURES_DROPPED", "RECORDS_DISCARDED", "BUS_ERROR",
         "TOA_NOT_COMPUTED", "FLOOR_NOT_APPLIED"]


def payload_beats(taps, fmt):
    """Payload beats of one code of `taps` taps: N in chip spacing, 2N in half-chip spacing."""
    groups = -(-taps // 16)
    if fmt == RAW:
        return 9 * groups
    if fmt == TAP_FLOAT:
        return -(-taps // 4)
    return 4 * groups


def record_bytes(n, k, fmt, spacing=CHIP_SPACING):
    taps = 2 * n if spacing == HALF_CHIP_SPACING else n
    return 16 * (2 + k + k * payload_beats(taps, fmt))


PERIODIC, SCRAMBLED = 0, 1
WINDOW_TAPS = 64
SCRAMBLE_HOLD_CYCLES = 128


def scrambled_record_bytes(fmt, spacing=CHIP_SPACING):
    """A scrambled record: three fixed header beats, one code beat and a window of 64 taps (128 at
    half-chip spacing)."""
    taps = 2 * WINDOW_TAPS if spacing == HALF_CHIP_SPACING else WINDOW_TAPS
    return 16 * (3 + 1 + payload_beats(taps, fmt))


def scramble_fields(config):
    """Pattern fields of a dict of register values."""
    window = config.get("SCR_WINDOW", 0x05200000)
    return {
        "enable": config.get("SCR_CONTROL", 0) & 1,
        "periodic_count": config.get("SCR_CONTROL", 0) >> 8 & 0xFF,
        "burst_periods": config.get("SCR_BURST", 1) & 0x1FFFF,
        "window_start": window & 0x3FF,
        "noise_start": window >> 16 & 0x3F,
        "noise_log2": window >> 24 & 0x7,
        "match_factor": config.get("SCR_MATCH", 0x1000) & 0xFFFF,
        "anchor": (config.get("SCR_ANCHOR_HI", 0) & 0xFFFF) << 32 | config.get("SCR_ANCHOR_LO", 0),
        "counter": sum(config.get(f"SCR_COUNTER{word}", 0) << (96 - 32 * word) for word in range(4)),
    }


def derived_pattern(n, periods, fields):
    """Guard periods G = ceil((D0 + 64) / N), pattern length T = A * P + P_S + G and burst chips P_S * N,
    by plain integer arithmetic."""
    guard = -(-(fields["window_start"] + WINDOW_TAPS) // n)
    pattern = fields["periodic_count"] * periods + fields["burst_periods"] + guard
    return {"guard_periods": guard, "pattern_periods": pattern, "burst_chips": fields["burst_periods"] * n}


def scramble_fields_ok(config):
    fields = scramble_fields(config)
    if not 1 <= fields["burst_periods"] <= 65536:
        return False
    if fields["noise_start"] + (1 << fields["noise_log2"]) > WINDOW_TAPS:
        return False
    if fields["enable"] and config["MODE"] & 1 == TRACKING and fields["periodic_count"] == 0:
        return False
    n = config["CODE_LENGTH"] & 0x7FF
    if fields["enable"] and 15 <= n:
        if derived_pattern(n, config["PERIODS"] & 0x1FFFF, fields)["pattern_periods"] > (1 << 26) - 1:
            return False
    return True


def lfsr_word(taps, seed, degree):
    return (taps & 0x3FF) | ((seed & 0x3FF) << 10) | ((degree & 0xF) << 24)


def shadow_fields_ok(config):
    """The specification's commit checks on a dict of shadow register values, the stride aside."""
    n = config["CODE_LENGTH"] & 0x7FF
    k = config["CODE_COUNT"] & 0x7
    p = config["PERIODS"] & 0x1FFFF
    fmt = config["FORMAT"] & 0x3
    if not 15 <= n <= 1024 or not 1 <= k <= 4 or not 1 <= p <= 65536 or fmt == 3:
        return False
    for slot in range(k):
        kind = config[f"SLOT{slot}_KIND"] & 3
        degree_a = (config[f"SLOT{slot}_LFSR_A"] >> 24) & 0xF
        degree_b = (config[f"SLOT{slot}_LFSR_B"] >> 24) & 0xF
        if kind == UNUSED:
            return False
        if kind in (MSEQ, GOLD) and not 4 <= degree_a <= 10:
            return False
        if kind == GOLD and not 4 <= degree_b <= 10:
            return False
    if config["MODE"] & 1 == TRACKING:
        step = (config["TIMING_STEP_HI"] & 0x7) << 32 | config["TIMING_STEP_LO"]
        if step != 2 << 32 or config["BIN_OFFSET"] & 0x3FF >= n:
            return False
    return True


def shadow_record_bytes(config):
    """Largest record of a set: its periodic record, or its scrambled one when a pattern is enabled."""
    spacing = config.get("TAP_SPACING", 0) & 1
    periodic = record_bytes(config["CODE_LENGTH"] & 0x7FF, config["CODE_COUNT"] & 0x7, config["FORMAT"] & 0x3,
                            spacing)
    if config.get("SCR_CONTROL", 0) & 1:
        return max(periodic, scrambled_record_bytes(config["FORMAT"] & 0x3, spacing))
    return periodic


def commit_ok(config, stride):
    """Whether COMMIT accepts the shadow set, against the ring stride in force."""
    return shadow_fields_ok(config) and scramble_fields_ok(config) and \
        (stride & 0x00FFFFF0) >= shadow_record_bytes(config)


def ctrl_outcome(bits, config, stride_in_force, committed_record, live_records=()):
    """Outcome of a CTRL write that may carry COMMIT and RING_INIT, with no record in flight:
    (response, commit accepted, commit refused, new stride in force, new committed record size).
    A RING_INIT checks its new stride against the record committed before the write and the
    records of the live capture contexts, `live_records`, a capture starting in the cycle of the
    write included. With COMMIT in the same write it also checks the shadow set's record, and the
    COMMIT checks the new stride. A refused RING_INIT refuses the whole write, and the COMMIT in it
    counts as refused. committed_record is 0 until a COMMIT has been accepted."""
    new_stride = config["RING_STRIDE"] & 0x00FFFFF0
    ring_init = bool(bits & RING_INIT)
    commit = bool(bits & COMMIT)
    if ring_init:
        needed = [committed_record, *live_records]
        if commit:
            needed.append(shadow_record_bytes(config))
        if max(needed) > new_stride:
            return SLVERR, False, commit, stride_in_force, committed_record
    stride = new_stride if ring_init else stride_in_force
    accept = commit and commit_ok(config, stride)
    record = shadow_record_bytes(config) if accept else committed_record
    return OKAY, accept, commit and not accept, stride, record


def code_memory_write_response(committed, in_force, run_active, armed, memory_live):
    """Response to a CODE_MEM write. committed and in_force are (K, slot kinds) of the committed set
    and of the set in force, and memory_live says whether a live capture context uses a memory slot.
    The write is refused while a live context uses a memory slot, or while a run is active or a
    trigger is armed and either set has a memory slot among its slots 0..K-1."""
    def uses_memory(config):
        count, kinds = config
        return any(kind == MEMORY for kind in kinds[:count])

    in_use = uses_memory(committed) or uses_memory(in_force)
    return SLVERR if memory_live or ((run_active or armed) and in_use) else OKAY

# Packed structs of the shared package, fields from the most significant down
class Struct:
    def __init__(self, fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        unknown = set(values) - {name for name, _ in self.fields}
        assert not unknown, f"unknown fields {unknown}"
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def field(self, word, name):
        shift = 0
        for field_name, width in reversed(self.fields):
            if field_name == name:
                return (word >> shift) & ((1 << width) - 1)
            shift += width
        raise KeyError(name)

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


SCRAMBLE_CFG = Struct([("epoch", 1), ("enable", 1), ("periodic_count", 8), ("burst_periods", 17),
                       ("guard_periods", 7),
                       ("pattern_periods", 26), ("burst_chips", 27), ("anchor", 48), ("window_start", 10),
                       ("noise_start", 6), ("noise_log2", 3), ("match_factor", 16), ("counter", 128)])
CAPTURE_CFG = Struct([("mode", 1), ("code_length", 11), ("code_count", 3), ("periods", 17),
                      ("format", 2), ("floor_removal", 4), ("bin_offset", 10), ("noise_start", 10),
                      ("noise_log2", 4), ("fp_threshold", 16), ("fp_window", 7),
                      ("tap_spacing", 1), ("scramble", SCRAMBLE_CFG.width)])
CAPTURE_STATUS = Struct([("sequence_number", 32), ("timestamp", 64), ("periods_done", 17),
                         ("slip_count", 16), ("clip_count", 32), ("dropped_before", 16),
                         ("missed_periods", 15), ("miss_run", 1), ("lock_lost", 1), ("sample_gap", 1), ("ended", 1),
                         ("kind", 1), ("ks_block", 128), ("ks_bit", 7)])
SLOT_CFG = Struct([("kind", 2), ("degree_a", 4), ("taps_a", 10), ("seed_a", 10), ("degree_b", 4),
                   ("taps_b", 10), ("seed_b", 10), ("mem_base", 10)])
RUN_CFG = Struct([("mode", 1), ("code_length", 11), ("carrier_freq", 32), ("carrier_phase", 32),
                  ("timing_step", 35), ("timing_phase", 32), ("dc_shift", 4), ("dc_offset_i", 12),
                  ("dc_offset_q", 12), ("stat_log2_window", 5), ("slots", 4 * SLOT_CFG.width)])
CAPTURE_START = Struct([("valid", 1), ("tag", 3), ("timestamp", 64), ("kind", 1), ("epoch", 1),
                       ("position", 64)])
CAPTURE_END = Struct([("valid", 1), ("tag", 3), ("periods_done", 17)])
CAPTURE_MARK = Struct([("valid", 1), ("tag", 3)])
PERIOD_DECISION = Struct([("valid", 1), ("in_capture", 1), ("tag", 3), ("miss", 1),
                          ("run_period_low", 8)])
CAPTURE_SLIP = Struct([("valid", 1), ("tag", 3), ("period", 17), ("bin", 10)])
CAPTURE_CLIP = Struct([("valid", 1), ("tag", 3), ("count", 5)])
INGRESS_STATS = Struct([("power", 40), ("peak", 8), ("clip_total", 32), ("dc_i", 12), ("dc_q", 12)])
RING_CFG = Struct([("base", 40), ("stride", 24), ("count", 16), ("consumer", 16)])
LOOP_CFG = Struct([("segments", 4), ("detect_factor", 16), ("bit_factor", 16), ("lock_count", 8),
                   ("loss_count", 8), ("noise_shift", 4), ("log2_periods", 4), ("fll_enable", 1),
                   ("pll_proportional", 5), ("pll_integral", 5), ("dll_proportional", 5), ("dll_integral", 5),
                   ("fll_shift", 5), ("carrier_threshold", 16), ("code_threshold", 16)])
ACQ_STATUS = Struct([("state", 2), ("run_count", 8), ("phase", 11), ("noise", 32), ("dwells", 32),
                     ("detections", 16), ("misses", 16)])
TRACK_STATUS = Struct([("stage", 2), ("carrier_lock", 1), ("code_lock", 1), ("freq", 32), ("rate", 32),
                       ("phase_error", 16), ("code_error", 16)])

# Acquisition states and tracking stages as ACQ_STATUS and TRACK_STATUS show them
ACQ_IDLE, ACQ_SEARCH, ACQ_VERIFY, ACQ_LOCKED = range(4)
TRACK_OFF, TRACK_FLL, TRACK_PULL, TRACK_LOCKED = range(4)


def loop_settings(registers):
    """Acquisition and loop settings that the run-level registers ACQ_CONTROL .. LOCK_THRESHOLD carry,
    from a dict of register values."""
    counts = registers["ACQ_COUNTS"]
    track = registers["TRACK_CONTROL"]
    return {
        "segments": registers["ACQ_CONTROL"] & 0xF,
        "detect_factor": registers["ACQ_DETECT"] & 0xFFFF,
        "bit_factor": registers["ACQ_BIT"] & 0xFFFF,
        "lock_count": counts & 0xFF,
        "loss_count": (counts >> 8) & 0xFF,
        "noise_shift": (counts >> 16) & 0xF,
        "log2_periods": track & 0xF,
        "fll_enable": (track >> 4) & 1,
        "pll_proportional": registers["PLL_GAINS"] & 0x1F,
        "pll_integral": (registers["PLL_GAINS"] >> 8) & 0x1F,
        "dll_proportional": registers["DLL_GAINS"] & 0x1F,
        "dll_integral": (registers["DLL_GAINS"] >> 8) & 0x1F,
        "fll_shift": registers["FLL_GAIN"] & 0x1F,
        "carrier_threshold": registers["LOCK_THRESHOLD"] & 0xFFFF,
        "code_threshold": registers["LOCK_THRESHOLD"] >> 16,
    }


LOOP_REGISTERS = ["ACQ_CONTROL", "ACQ_DETECT", "ACQ_BIT", "ACQ_COUNTS", "TRACK_CONTROL", "PLL_GAINS",
                  "DLL_GAINS", "FLL_GAIN", "LOCK_THRESHOLD"]


def status_registers(acq, track):
    """Words of the acquisition and tracking status registers for the status fields acq and track."""
    return {
        "ACQ_STATUS": acq["state"] | acq["run_count"] << 8,
        "ACQ_PHASE": acq["phase"],
        "ACQ_NOISE": acq["noise"],
        "ACQ_DWELLS": acq["dwells"],
        "ACQ_EVENTS": acq["detections"] | acq["misses"] << 16,
        "TRACK_STATUS": track["stage"] | track["carrier_lock"] << 2 | track["code_lock"] << 3,
        "TRACK_FREQ": track["freq"],
        "TRACK_RATE": track["rate"],
        "TRACK_ERRORS": track["phase_error"] | track["code_error"] << 16,
    }

CONTEXTS = 8


def unpack_array(struct, word, count):
    """Element i of a packed array [count-1:0] sits in the low bits for i = 0."""
    mask = (1 << struct.width) - 1
    return [struct.unpack((word >> (i * struct.width)) & mask) for i in range(count)]


def run_slots(run_cfg):
    return [SLOT_CFG.unpack((run_cfg["slots"] >> (s * SLOT_CFG.width)) & ((1 << SLOT_CFG.width) - 1))
            for s in range(4)]
