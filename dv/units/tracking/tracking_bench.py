"""Testbench of tbs_tracking: chip streams, a replica engine, and comparison with the loop model."""

import cmath
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import tracking_fields as fields
from tbs_model.codes import mseq
from tbs_model.loops import TrackingLoops, fingers, rails

CLOCK_PERIOD_NS = 2.778
CHIP_MAX = 511
LANES = 3
MASK32 = (1 << 32) - 1

# Cycles that a period's last chip needs to leave every output, with room to spare. Periods
# whose last chip arrived this long before a run start or a falling enable must be reported.
SETTLE_CYCLES = 80

# Acquisition answers every prompt power with its verdict this many cycles later
VERDICT_LATENCY = 11


def clamp(value):
    return max(-CHIP_MAX, min(CHIP_MAX, int(round(value))))


def to_chip(value):
    return {"i": clamp(value.real), "q": clamp(value.imag)}


class ReplicaEngine:
    """A code stream engine: LFSR-like (valid the cycle after a restart) or memory-like.

    The memory-like engine starts up to four cycles after a restart and then misses single
    cycles at random, never two in a row, as the shared read port allows.
    """

    def __init__(self, code, rng, memory=False, stall=0.0):
        self.code = code
        self.rng = rng
        self.memory = memory
        self.stall = stall
        self.position = 0
        self.wait = 0
        self.stalled = False
        self.valid = False

    def restart(self):
        self.position = 0
        self.wait = self.rng.randint(0, 3) if self.memory else 0

    def present(self):
        if self.wait > 0:
            self.wait -= 1
            self.valid = False
        elif self.memory and not self.stalled and self.rng.random() < self.stall:
            self.valid = False
        else:
            self.valid = True
        self.stalled = not self.valid
        length = len(self.code)
        chips = [self.code[(self.position + lane) % length] for lane in range(LANES)]
        return self.valid, chips

    def take(self, count):
        self.position = (self.position + count) % len(self.code)


class Segment:
    """Everything between two run starts."""

    def __init__(self, start_cycle):
        self.start_cycle = start_cycle
        self.cut_cycle = None
        self.updates = []
        self.prompts = []
        self.prompt_captures = []
        self.prompt_periods = []
        self.status = []
        self.errors = []


class TrackingBench:
    def __init__(self, dut, code, settings, seed=1, memory=False, stall=0.0):
        self.dut = dut
        self.code = list(code)
        self.code_length = len(code)
        self.settings = settings
        self.rng = random.Random(seed)
        self.engine = ReplicaEngine(self.code, self.rng, memory=memory, stall=stall)
        self.mode = 1
        self.enable = 1
        self.cycle = 0
        self.chips = []
        self.segments = [Segment(0)]
        self.taken = 0
        self.reconfigure = False
        # Scrambler pattern, and the prompts (by order in the run) whose verdict is a miss
        self.pattern = 0
        self.misses = set()
        self.verdicts = {}

    # Set-up
    async def start(self, clock=True):
        """Reset with idle inputs; the clock starts with the first bench of a test."""
        if clock:
            Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
            await Timer(1, unit="ns")
        else:
            await FallingEdge(self.dut.clk)
        self.dut.control_tracking_enable.value = 0
        self.dut.control_ingress_run_start.value = 0
        self.dut.resampler_tracking_chip.value = 0
        self.dut.codegen_tracking_chip.value = 0
        self.dut.codegen_tracking_valid.value = 0
        self.dut.acquisition_tracking_verdict_valid.value = 0
        self.dut.acquisition_tracking_verdict_miss.value = 0
        self.dut.acquisition_tracking_verdict_period.value = 0
        self.configure()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            self.check_quiet("in reset")
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def check_quiet(self, when):
        dut = self.dut
        assert int(dut.tracking_derotator_update.value) == 0, f"derotator update {when}"
        assert int(dut.tracking_resampler_update.value) == 0, f"resampler update {when}"
        assert int(dut.tracking_codegen_take.value) == 0, f"replica taken {when}"
        prompt = fields.unpack(fields.PROMPT, int(dut.tracking_acquisition_prompt.value))
        assert prompt["valid"] == 0, f"prompt power {when}"
        status = fields.unpack(fields.TRACK_STATUS, int(dut.tracking_control_status.value))
        assert status == fields.unpack(fields.TRACK_STATUS, 0), f"status not cleared {when}"

    def configure(self):
        settings = self.settings
        run = fields.pack(fields.RUN_CFG, {"mode": self.mode, "code_length": self.code_length})
        track = {name: getattr(settings, name) for name, *_ in fields.TRACK_CFG}
        loop = fields.pack(fields.LOOP_CFG, {"track": track})
        self.dut.control_run_cfg.value = run
        self.dut.control_loop_cfg.value = loop
        self.dut.control_capture_cfg.value = fields.pack(
            fields.CAPTURE_CFG, {"scramble": {"enable": self.pattern}})

    def set_mode(self, mode):
        """Change the run configuration's mode from the next cycle on."""
        self.mode = mode
        self.reconfigure = True

    @property
    def segment(self):
        return self.segments[-1]

    # One cycle
    async def step(self, chips=(), run_start=0):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.reconfigure:
            self.configure()
            self.reconfigure = False
        if self.enable == 0 and self.segment.cut_cycle is None:
            self.segment.cut_cycle = self.cycle

        word = 0
        eligible = self.mode == 1 and self.enable == 1 and run_start == 0
        for lane, chip in enumerate(chips):
            # Capture marks change every few chips, so the one a period takes is its last chip's
            mark = self.capture_mark(len(self.chips))
            packed = fields.pack(fields.TRACK_CHIP, {
                "valid": 1, "aligned": chip["aligned"], "ontime": chip["ontime"],
                "midchip": chip["midchip"], "code_phase": chip["phase"],
                "scrambled": chip.get("scrambled", 0), "run_period_low": chip.get("run_period", 0),
                "capture": mark})
            word |= packed << (lane * fields.width(fields.TRACK_CHIP))
            segment = len(self.segments) - 1 + int(bool(run_start) and self.mode == 1)
            self.chips.append(dict(chip, eligible=eligible, cycle=self.cycle, segment=segment,
                                   capture=mark))
        self.dut.resampler_tracking_chip.value = word
        self.dut.control_ingress_run_start.value = run_start
        self.dut.control_tracking_enable.value = self.enable
        verdict = self.verdicts.pop(self.cycle, None)
        self.dut.acquisition_tracking_verdict_valid.value = int(verdict is not None)
        self.dut.acquisition_tracking_verdict_miss.value = verdict[1] if verdict else 0
        self.dut.acquisition_tracking_verdict_period.value = verdict[0] if verdict else 0

        valid, replica = self.engine.present()
        self.dut.codegen_tracking_valid.value = int(valid)
        self.dut.codegen_tracking_chip.value = sum(
            fields.CHIP_CODES[chip] << (2 * lane) for lane, chip in enumerate(replica))

        await ReadOnly()
        take = int(self.dut.tracking_codegen_take.value)
        restart = int(self.dut.tracking_codegen_restart.value)
        assert take <= LANES
        assert valid or take == 0, "replica chips taken while the engine was not valid"
        status = fields.unpack(fields.TRACK_STATUS, int(self.dut.tracking_control_status.value))
        if run_start and self.mode == 1:
            self.segment.cut_cycle = self.segment.cut_cycle or self.cycle
            self.segment.status.append((self.cycle, status))
            self.segments.append(Segment(self.cycle))
        else:
            self.segment.status.append((self.cycle, status))
        self.record_outputs(status)
        if restart:
            self.engine.restart()
        else:
            self.engine.take(take)
            self.taken += take

    def record_outputs(self, status):
        dut = self.dut
        derotator = resampler = None
        if int(dut.tracking_derotator_update.value):
            derotator = (signed(int(dut.tracking_derotator_freq.value), 32),
                         int(dut.tracking_derotator_phase.value) & MASK32)
        if int(dut.tracking_resampler_update.value):
            resampler = (signed(int(dut.tracking_resampler_rate.value), 32),
                         signed(int(dut.tracking_resampler_phase.value), 32))
        if derotator or resampler:
            self.segment.updates.append((self.cycle, derotator, resampler))
            if resampler and self.segment.start_cycle != self.cycle:
                self.segment.errors.append((status["phase_error"], status["code_error"]))
                assert status["rate"] == resampler[0], "TRACK_RATE differs from the rate sent"
            if derotator and self.segment.start_cycle != self.cycle:
                assert status["freq"] == derotator[0], "TRACK_FREQ differs from the frequency sent"
        prompt = fields.unpack(fields.PROMPT, int(dut.tracking_acquisition_prompt.value))
        if prompt["valid"]:
            miss = int(len(self.segment.prompts) in self.misses)
            self.segment.prompts.append((self.cycle, prompt["power"]))
            self.segment.prompt_captures.append(prompt["capture"])
            self.segment.prompt_periods.append(prompt["run_period_low"])
            self.verdicts[self.cycle + VERDICT_LATENCY] = (prompt["run_period_low"], miss)

    @staticmethod
    def capture_mark(index):
        """Capture mark of the index-th chip driven: runs of one to five chips, some outside any
        capture, with tags that change from run to run."""
        run = index // 5 + index // 11
        return {"valid": int(run % 5 != 0), "tag": (3 * run) % 8}

    # Sequences of cycles
    async def run_start(self):
        await self.step(run_start=1)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def stream(self, chips, per_cycle):
        """Deliver chips, per_cycle() giving how many this cycle (0 is a gap)."""
        index = 0
        while index < len(chips):
            count = min(per_cycle(), len(chips) - index)
            await self.step(chips[index:index + count])
            index += count

    # Expected results
    def expected(self, segment_index):
        """Model events of one segment, with the cycle of each period's last chip."""
        order = [k for k, chip in enumerate(self.chips) if chip["segment"] == segment_index]
        first = None
        for k in order:
            chip = self.chips[k]
            if chip["eligible"] and chip["aligned"] and chip["phase"] == 0:
                first = k
                break
        loops = TrackingLoops(self.settings, self.code_length)
        events = [(-1, event) for event in loops.start()]
        ends = []
        self.period_marks = []
        self.period_numbers = []
        self.scrambled_periods = []
        if first is None:
            return events, ends
        assert first > 0, "the stream must hold a chip before the first period"
        period = []
        prompts = 0
        resumed = False
        for k in range(first, len(self.chips)):
            chip = self.chips[k]
            if chip["segment"] != segment_index or not chip["eligible"]:
                break
            period.append(chip)
            if len(period) == self.code_length:
                previous = self.chips[k - self.code_length]["midchip"]
                sums = period_fingers(period, previous, self.code)
                index = len(ends)
                ends.append(chip["cycle"])
                period_events, resumed, prompts = pattern_period(
                    loops, sums, period, resumed, prompts, self.pattern, self.misses)
                events += [(index, event) for event in period_events]
                if period_events:
                    self.period_marks.append(chip["capture"])
                    self.period_numbers.append(chip.get("run_period", 0))
                else:
                    self.scrambled_periods.append(index)
                period = []
        return events, ends

    def check(self, segment_index, exact):
        """Compare one segment with the model; exact when it ran to the end of the test.

        Otherwise the segment was cut by a run start or a falling enable, and what it reported
        must be a prefix of the model's events that holds at least every period that ended
        SETTLE_CYCLES before the cut.
        """
        segment = self.segments[segment_index]
        events, ends = self.expected(segment_index)
        if exact:
            owed = len(ends)
        else:
            owed = sum(1 for end in ends if end <= segment.cut_cycle - SETTLE_CYCLES)

        def owed_count(key):
            return sum(1 for period, event in events if key in event and period < owed)

        expected_prompts = [e["prompt_power"] for _, e in events if "prompt_power" in e]
        expected_updates = [((e["derotator"][0], e["derotator"][1] & MASK32), e.get("resampler"))
                            for _, e in events if "derotator" in e]
        expected_errors = [(e["dp"], e["dd"]) for _, e in events if "dp" in e]

        # Stage and lock flags as the sequence of distinct states from the run start on
        expected_states = []
        owed_states = 0
        state = {"stage": 0, "carrier_lock": False, "code_lock": False}
        for period, event in events:
            changes = {k: event[k] for k in ("stage", "carrier_lock", "code_lock") if k in event}
            if changes:
                state = dict(state, **changes)
                value = (int(state["stage"]), int(state["carrier_lock"]), int(state["code_lock"]))
                if not expected_states or expected_states[-1] != value:
                    expected_states.append(value)
                    if period < owed:
                        owed_states = len(expected_states)
        seen_states = []
        for cycle, status in segment.status:
            if cycle <= segment.start_cycle:
                continue
            value = (status["stage"], status["carrier_lock"], status["code_lock"])
            if not seen_states or seen_states[-1] != value:
                seen_states.append(value)

        seen_prompts = [power for _, power in segment.prompts]
        seen_updates = [(der, res) for _, der, res in segment.updates]
        limit = None if exact else owed
        compare("prompt power", seen_prompts, expected_prompts, limit)
        compare("prompt capture", segment.prompt_captures, self.period_marks[:len(expected_prompts)],
                limit)
        compare("prompt run period", segment.prompt_periods,
                self.period_numbers[:len(expected_prompts)], limit)
        compare("update", seen_updates, expected_updates,
                None if exact else owed_count("derotator"))
        compare("dp and dd", segment.errors, expected_errors, None if exact else owed_count("dp"))
        compare("stage and lock", seen_states, expected_states,
                None if exact else max(owed_states, 1))

        # Cycles from the arrival of a period's last chip to the update it closed
        periods = [period for period, event in events if "derotator" in event and period >= 0]
        cycles = [cycle for cycle, *_ in segment.updates[1:]]
        self.latencies = [cycle - ends[period] for period, cycle in zip(periods, cycles)]
        if self.latencies:
            self.dut._log.info("update latency %d to %d cycles after the period's last chip",
                               min(self.latencies), max(self.latencies))
        return events, owed


def dedupe(values):
    result = []
    for value in values:
        if not result or result[-1] != value:
            result.append(value)
    return result


def compare(what, seen, expected, owed):
    """Exact comparison, or with owed set: seen is a prefix of expected of at least owed items."""
    for index, (got, want) in enumerate(zip(seen, expected)):
        assert got == want, f"{what} {index}: got {got}, expected {want}"
    if owed is None:
        assert len(seen) == len(expected), f"{len(seen)} {what} results, expected {len(expected)}"
    else:
        assert len(seen) <= len(expected), f"{len(seen)} {what} results, at most {len(expected)} expected"
        assert len(seen) >= owed, f"{len(seen)} {what} results, at least {owed} expected"


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def pattern_period(loops, sums, period, resumed, prompts, pattern, misses):
    """Events of one period under the rules of tracking with a pattern.

    A period with a scrambled chip has no prompt power and never reaches the loops, and the
    FLL takes no difference across it. With a pattern committed, a prompt whose verdict is a miss
    is withheld from the loops, and the FLL takes no difference across it either. Returns the
    events, whether the next period resumes after a scrambled one, and the prompt count.
    """
    if any(chip.get("scrambled", 0) for chip in period):
        return [], True, prompts
    if resumed:
        loops.previous_angle = None
    withheld = bool(pattern) and prompts in misses
    if withheld:
        re, im = rails(sums[0])
        loops.previous_angle = None
        return [{"prompt_power": re * re + im * im}], False, prompts + 1
    return loops.period(*sums), False, prompts + 1


def period_fingers(period, previous, code):
    """Finger sums of one period through the model's own finger function."""
    ontime = [complex(c["ontime"]["i"], c["ontime"]["q"]) for c in period]
    midchip = [complex(c["midchip"]["i"], c["midchip"]["q"]) for c in period]
    previous_value = complex(previous["i"], previous["q"])
    return fingers(ontime, midchip, previous_value, code)


# Chip streams
def label(values, code_length, align_index, phase_offset, rng, bin_offset=0):
    """Chips with code phases: chip k sits on phase (k + offset) mod N from align_index on.

    Each chip also carries its run period, which steps where its bin, phase + bin_offset,
    wraps to 0, counted from the first chip as run period 0.
    """
    chips = []
    for k, (ontime, midchip) in enumerate(values):
        aligned = int(k >= align_index)
        phase = (k + phase_offset) % code_length if aligned else rng.randrange(code_length)
        run_period = ((k + phase_offset + bin_offset) // code_length) & 0xFF
        chips.append({"ontime": ontime, "midchip": midchip, "aligned": aligned, "phase": phase,
                      "run_period": run_period})
    return chips


def random_values(count, rng):
    def sample():
        return {"i": rng.randint(-CHIP_MAX, CHIP_MAX), "q": rng.randint(-CHIP_MAX, CHIP_MAX)}
    return [(sample(), sample()) for _ in range(count)]


def signal_values(count, code, phase_offset, rng, amplitude=200.0, phase=0.0, turn_per_chip=0.0,
                  early=0.5, noise=20.0):
    """A received code: chip k carries code[(k + offset) mod N], rotating slowly, with noise.

    The mid-chip value mixes the chip and the next one, early weighted on the chip itself,
    so early != 0.5 gives the DLL a timing error to report.
    """
    length = len(code)
    values = []
    for k in range(count):
        here = code[(k + phase_offset) % length]
        after = code[(k + 1 + phase_offset) % length]
        rotation = cmath.exp(2j * cmath.pi * (phase + turn_per_chip * k))
        half = cmath.exp(2j * cmath.pi * (phase + turn_per_chip * (k + 0.5)))
        ontime = amplitude * here * rotation + complex(rng.gauss(0, noise), rng.gauss(0, noise))
        midchip = amplitude * (early * here + (1 - early) * after) * half \
            + complex(rng.gauss(0, noise), rng.gauss(0, noise))
        values.append((to_chip(ontime), to_chip(midchip)))
    return values


def code_of_length(length, rng):
    """The m-sequence of that length when there is one, otherwise random binary chips."""
    degree = (length + 1).bit_length() - 1
    if (1 << degree) - 1 == length and 4 <= degree <= 10:
        return [int(chip) for chip in mseq(degree)]
    return [rng.choice((1, -1)) for _ in range(length)]


def beat_pattern(rng, gaps=0.1, weights=(1, 4, 1)):
    def per_cycle():
        if rng.random() < gaps:
            return 0
        return rng.choices((1, 2, 3), weights=weights)[0]
    return per_cycle


def fixed_pattern(counts):
    state = {"index": 0}

    def per_cycle():
        value = counts[state["index"] % len(counts)]
        state["index"] += 1
        return value
    return per_cycle
