"""Gap-free capture in half-chip tap spacing at the specification's limit, and TAP_SPACING changed in a run."""

import math
from dataclasses import dataclass

import cocotb
import numpy as np
import pyuvm
from tbs_model import gap_free_limit, record_bytes

import programs
import records
import registers as reg
import stimulus
import top_coverage
from axi_memory import ReadyPattern
from env import TestFailure, watchdog
from expected import config_from, with_changes
from test_top_capture import CaptureSpec, CaptureTest
from test_top_firstpath import four_slots

CHIP, HALF = 0, 1
FORMAT_NAMES = {records.RAW: "Raw", records.TAP_FLOAT: "TapFloat", records.BLOCK_FLOAT: "BlockFloat"}

# The specification's table of P_min and f, half-chip spacing, by (N, K): (raw, float)
HALF_CHIP_LIMITS = {
    (15, 1): ((4, 0.70), (2, 0.73)),
    (15, 4): ((13, 0.80), (8, 0.63)),
    (31, 1): ((4, 0.63), (2, 0.61)),
    (31, 4): ((13, 0.74), (8, 0.56)),
    (127, 1): ((3, 0.77), (2, 0.53)),
    (127, 4): ((12, 0.76), (8, 0.52)),
    (255, 1): ((4, 0.57), (4, 0.26)),
    (255, 4): ((16, 0.57), (16, 0.25)),
    (1023, 1): ((16, 0.14), (16, 0.06)),
    (1023, 4): ((64, 0.14), (64, 0.06)),
}

W_WINDOW = 256

# B responses at most 48 cycles after the last W beat, plus at most 15 cycles queued behind
# other responses, stay within the specification's 64
B_LATENCY = (1, 48)
B_LIMIT = 64


def spacing_registers(spacing):
    return {reg.offset("TAP_SPACING"): spacing}


@dataclass
class SpacedSpec(CaptureSpec):
    spacing: int = HALF

    def registers(self):
        values = super().registers()
        values.update(spacing_registers(self.spacing))
        return values

    def record_size(self):
        return record_bytes(self.fmt, self.length, len(self.slots), self.spacing)

    def record_beats(self):
        return self.record_size() // records.BEAT


def table_limit(fmt, length, codes):
    raw, floats = HALF_CHIP_LIMITS[(length, codes)]
    return raw if fmt == records.RAW else floats


def limit_figures(fmt, length, codes, spacing=HALF):
    """P_min and f of the gap-free condition, from the formula, checked against the table and the model.
    The bus bound applies in half-chip spacing only."""
    beats = record_bytes(fmt, length, codes, spacing) // records.BEAT
    correlator = 2 * codes * math.ceil(length / 128)
    bus = math.ceil(5 * beats / (2 * length)) if spacing == HALF else 0
    periods = max(correlator, bus)
    fraction = beats / (periods * length / 2)
    model = gap_free_limit(fmt, length, codes, spacing)
    if model[0] != periods or abs(model[1] - fraction) > 1e-9:
        raise TestFailure(f"N={length} K={codes} format {fmt}: the model gives P_min {model[0]}, f {model[1]:.4f}, "
                          f"the formula {periods}, {fraction:.4f}")
    if spacing == HALF:
        table_periods, table_fraction = table_limit(fmt, length, codes)
        if (table_periods, table_fraction) != (periods, round(fraction, 2)):
            raise TestFailure(f"N={length} K={codes} format {fmt}: the table gives P_min {table_periods}, f "
                              f"{table_fraction}, the formula {periods}, {fraction:.3f}")
    return periods, fraction


class RandomWindowPattern:
    """W ready in ceil(256 f) cycles at random places of every 256.

    The places repeat with a period of 256, so every run of 256 consecutive cycles holds exactly
    the quota. Every few windows new places are drawn, and for one window both the old and the new
    places are ready, so that no run of 256 cycles across the change falls short.
    """

    def __init__(self, rng, fraction, window=W_WINDOW, redraw_windows=8):
        self.rng = rng
        self.window = window
        self.quota = math.ceil(fraction * window)
        self.redraw = redraw_windows * window
        self.places = self.draw()
        self.previous = None
        self.changed = None
        self.stalled_until = -1

    def draw(self):
        mask = bytearray(self.window)
        for position in self.rng.sample(range(self.window), self.quota):
            mask[position] = 1
        return mask

    def stall(self, until_cycle):
        self.stalled_until = until_cycle

    def next(self, cycle):
        if self.changed is None:
            self.changed = cycle
        if cycle - self.changed >= self.redraw:
            self.previous, self.places, self.changed = self.places, self.draw(), cycle
        position = cycle % self.window
        ready = self.places[position]
        if self.previous is not None and cycle - self.changed < self.window:
            ready |= self.previous[position]
        if cycle <= self.stalled_until:
            return 0
        return ready


class BusMonitor:
    """W and B figures of a run, as seen at the ports."""

    def __init__(self, env):
        self.env = env
        self.ready = bytearray()
        self.beats = bytearray()
        self.refused = 0
        self.longest_refusal = 0
        self.active = False
        self.first_burst = None
        self.last_burst = None
        env.ticker.handlers.insert(0, self.tick)

    def start(self):
        self.active = True
        self.first_burst = len(self.env.memory.model.done)

    def stop(self):
        self.active = False
        self.last_burst = len(self.env.memory.model.done)

    def tick(self, cycle, reset):
        if not self.active or reset:
            return
        memory = self.env.memory.model
        if memory.presenting is not None and getattr(memory.presenting, "offered_cycle", None) is None:
            memory.presenting.offered_cycle = cycle
        ready = memory.w_ready_q
        valid = int(self.env.dut.m_axi_wvalid.value)
        self.ready.append(ready)
        self.beats.append(ready & valid)
        if valid and not ready:
            self.refused += 1
            self.longest_refusal = max(self.longest_refusal, self.refused)
        else:
            self.refused = 0

    @staticmethod
    def window_counts(bits, window=W_WINDOW):
        if len(bits) < window:
            return np.array([sum(bits)])
        sums = np.cumsum(np.frombuffer(bytes(bits), dtype=np.uint8), dtype=np.int64)
        return sums[window - 1:] - np.concatenate(([0], sums[:-window]))

    def b_latency(self):
        """Latest B response, counted from the burst's last W beat to the cycle bvalid went high."""
        done = self.env.memory.model.done[self.first_burst:self.last_burst]
        return max((getattr(burst, "offered_cycle", burst.b_cycle) - burst.last_w_cycle for burst in done), default=0)

    def figures(self):
        cycles = len(self.ready)
        ready = sum(self.ready)
        beats = sum(self.beats)
        return {
            "cycles": cycles,
            "ready_share": ready / max(cycles, 1),
            "least_ready_in_window": int(self.window_counts(self.ready).min()),
            "beats": beats,
            "beat_share": beats / max(cycles, 1),
            "ready_used": beats / max(ready, 1),
            "most_beats_in_window": int(self.window_counts(self.beats).max()),
            "longest_refusal": self.longest_refusal,
            "b_latency": self.b_latency(),
        }


class SpacingTest(CaptureTest):
    """Continuous runs in a chosen tap spacing under the specification's W, AW and B backpressure."""

    ring_slots = 128

    def backpressure(self, fraction, b_latency=B_LATENCY):
        env = self.env
        memory = env.memory.model
        memory.w_ready = RandomWindowPattern(env.rng, fraction)
        memory.aw_ready = ReadyPattern.for_fraction(env.rng, 0.5)
        memory.b_ready_latency = b_latency
        memory.reorder = True
        self.logger.info(f"W ready in {memory.w_ready.quota} random cycles of every {W_WINDOW} against a need of "
                         f"{fraction:.3f}, AW ready {memory.aw_ready.quota} of every {memory.aw_ready.block}, "
                         f"B latency {b_latency}")
        return memory.w_ready.quota

    async def setup_ring_stride(self, stride, slots=None):
        await self.env.ring.configure(self.ring_base, stride, slots or self.ring_slots)
        self.env.ring.run()

    async def stop_and_settle(self, span):
        """STOP, then drop the model's captures that were never started from the expected set."""
        env = self.env
        await self.stop_run(span)
        started = await env.regs.read("CAPTURES_STARTED")
        for sequence in [sequence for sequence in env.scoreboard.expected if sequence >= started]:
            del env.scoreboard.expected[sequence]
        env.sequence = started
        await env.settle(400, limit=60_000)

    async def gap_problems(self, run):
        """Consecutive sequence numbers and every drop and discard counter at zero."""
        env = self.env
        problems = []
        received = sorted(env.scoreboard.received)
        expected = list(range(run.sequence_start, run.sequence_start + len(received)))
        if received != expected:
            problems.append(f"sequence numbers {received[:12]}... are not consecutive from {run.sequence_start}")
        counters = {name: await env.regs.read(name) for name in
                    ("CAPTURES_STARTED", "CAPTURES_DROPPED", "RECORDS_PUBLISHED", "RECORDS_DISCARDED")}
        if counters["CAPTURES_DROPPED"] or counters["RECORDS_DISCARDED"]:
            problems.append(f"{counters['CAPTURES_DROPPED']} captures dropped and {counters['RECORDS_DISCARDED']} "
                            f"records discarded")
        if counters["CAPTURES_STARTED"] != len(received) or counters["RECORDS_PUBLISHED"] != len(received):
            problems.append(f"{counters['CAPTURES_STARTED']} captures started and {counters['RECORDS_PUBLISHED']} "
                            f"published, {len(received)} read")
        if await env.regs.read("IRQ_STATUS") & reg.IRQ_DROP:
            problems.append("IRQ_STATUS.DROP set in a gap-free run")
        if env.scoreboard.errors:
            problems.append(env.scoreboard.errors[0])
        return problems, counters

    async def commit_after_start(self, run, values, limit=40_000):
        """Commit right after CAPTURES_STARTED moves; returns the index of the first capture that takes it."""
        env = self.env
        regs = env.regs
        await regs.write_all(values)
        started = await regs.read("CAPTURES_STARTED")
        deadline = env.ticker.cycle + limit
        while True:
            now = await regs.read("CAPTURES_STARTED")
            if now != started:
                break
            if env.ticker.cycle > deadline:
                raise TestFailure(f"no capture started within {limit} cycles")
        await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
        await regs.commit()
        after = await regs.read("CAPTURES_STARTED")
        if after != now:
            raise TestFailure(f"a capture started between the read of CAPTURES_STARTED ({now}) and the commit "
                              f"({after} after it), so the test cannot tell which capture takes the change")
        if await regs.read("IRQ_STATUS") & reg.IRQ_COMMIT_ERROR:
            raise TestFailure(f"the commit of {values} was refused")
        return now - run.sequence_start

    def report_bus(self, monitor, quota, records_read, record_beats):
        figures = monitor.figures()
        self.logger.info(
            f"W over {figures['cycles']} cycles: ready {100 * figures['ready_share']:.1f}% of cycles, at least "
            f"{figures['least_ready_in_window']} in every {W_WINDOW} (quota {quota}); {figures['beats']} beats taken, "
            f"{100 * figures['beat_share']:.1f}% of cycles and {100 * figures['ready_used']:.1f}% of ready cycles, at "
            f"most {figures['most_beats_in_window']} in a window; longest refusal of an offered beat "
            f"{figures['longest_refusal']} cycles; latest B {figures['b_latency']} cycles after its last W beat")
        self.logger.info(f"{records_read} records of {record_beats} beats; the readout FIFO's fill is not visible at "
                         f"the ports")
        problems = []
        if figures["least_ready_in_window"] < quota:
            problems.append(f"the testbench offered W ready in only {figures['least_ready_in_window']} cycles of a "
                            f"window, below the quota {quota}")
        if figures["b_latency"] > B_LIMIT:
            problems.append(f"a B response came {figures['b_latency']} cycles after its last W beat, past the "
                            f"specification's {B_LIMIT}")
        return problems


class HalfChipLimitTest(SpacingTest):
    """A continuous run at P = P_min in half-chip spacing; no capture may be dropped."""

    fmt = records.RAW
    length = 15
    codes = 1
    spacing = HALF
    captures = 100
    seed = 1

    def spec(self):
        rng = np.random.default_rng([self.seed, self.length, self.codes, self.fmt])
        degree = self.length.bit_length()
        if self.codes == 1:
            slots = [programs.mseq(degree, seed=5)]
            floor = 1
        else:
            slots = four_slots(self.length)
            floor = 0b0011
        periods, _ = limit_figures(self.fmt, self.length, self.codes, self.spacing)
        reach = min(self.length // 2, 60)
        return SpacedSpec(self.length, slots, periods=periods, fmt=self.fmt, floor=floor, spacing=self.spacing,
                          paths=[stimulus.random_paths(rng, 3, reach, 40) for _ in slots], noise_rms=4.0,
                          seed=int(rng.integers(1 << 20)))

    async def scenario(self):
        env = self.env
        spec = self.spec()
        codes = len(spec.slots)
        captures = int(cocotb.plusargs.get("captures", self.captures))
        periods, fraction = limit_figures(spec.fmt, spec.length, codes, spec.spacing)
        env.scoreboard.toa_refusal = "limit"
        quota = self.backpressure(fraction)
        self.logger.info(f"N={spec.length} K={codes} P={periods} format {spec.fmt} spacing {spec.spacing}: records of "
                         f"{spec.record_beats()} beats, f = {fraction:.3f}, {captures} captures")

        await self.setup_ring_stride(spec.record_size())
        env.ring.poll_cycles = 24
        await env.program(spec.registers())
        extra = max(6, 3000 // (spec.periods * spec.length))
        monitor = BusMonitor(env)
        run = await env.start_run(spec.stream_factory(captures + extra), kind=reg.RUN_CONTINUOUS,
                                  captures=captures + extra)
        monitor.start()
        span = spec.periods * spec.length / 2
        await self.wait_starts(run, captures, span)
        await self.stop_and_settle(span)
        await env.wait_records(range(run.sequence_start, run.sequence_start + captures), 1_000)
        monitor.stop()

        problems, counters = await self.gap_problems(run)
        received = len(env.scoreboard.received)
        if received < captures:
            problems.append(f"only {received} records of the {captures} waited for")
        wrong_size = [sequence for sequence, record in env.scoreboard.received.items()
                      if record.header.size() != spec.record_size()]
        if wrong_size:
            problems.append(f"records {wrong_size[:6]} are not {spec.record_size()} bytes long")
        problems += self.report_bus(monitor, quota, received, spec.record_beats())
        self.logger.info(f"captures {counters['CAPTURES_STARTED']}, dropped {counters['CAPTURES_DROPPED']}, records "
                         f"published {counters['RECORDS_PUBLISHED']}, discarded {counters['RECORDS_DISCARDED']}, "
                         f"{received} checked bit for bit against the model")
        for line in env.scoreboard.toa_summary():
            self.logger.info(f"first-path answers: {line}")
        if problems:
            raise TestFailure("; ".join(problems))


# Captures in make test, about 5,000 to 8,000 cycles a case; long entries pass +captures
DEFAULT_CAPTURES = {
    (15, 1): (200, 200), (15, 4): (60, 80), (31, 1): (80, 120), (31, 4): (30, 40), (127, 1): (30, 40),
    (127, 4): (10, 12), (255, 1): (8, 12), (255, 4): (3, 4), (1023, 1): (2, 2), (1023, 4): (2, 2),
}


def _limit_case(fmt, length, codes):
    name = f"HalfLimit{FORMAT_NAMES[fmt]}{length}K{codes}"
    periods, fraction = table_limit(fmt, length, codes)
    captures = int(cocotb.plusargs.get("captures", DEFAULT_CAPTURES[(length, codes)][0 if fmt == records.RAW else 1]))
    doc = f"N = {length}, K = {codes}, P = {periods}, {FORMAT_NAMES[fmt]} in half-chip spacing, W at f = {fraction}."
    case = type(name, (HalfChipLimitTest,), {"fmt": fmt, "length": length, "codes": codes, "captures": captures,
                                              "__doc__": doc, "__module__": __name__})
    cycles = int(4 * captures * periods * length / 2) + 200_000 + 40 * periods * length
    globals()[name] = pyuvm.test(**watchdog(cycles))(case)


for _fmt in (records.RAW, records.TAP_FLOAT, records.BLOCK_FLOAT):
    for _length, _codes in HALF_CHIP_LIMITS:
        _limit_case(_fmt, _length, _codes)


class SpacingChange(SpacingTest):
    """TAP_SPACING committed in a continuous run, chip to half chip and back, at a P that meets both
    spacings' limits, under the backpressure of the larger f. The commit lands right after a capture
    start, so the next capture is the first in the new spacing. No capture may be dropped."""

    length = 31
    fmt = records.RAW
    codes = 1
    periods = 4
    chip_before = 12
    half_captures = 40
    chip_after = 12

    def spec(self):
        rng = np.random.default_rng(60 + self.length)
        slots = [programs.mseq(self.length.bit_length(), seed=9)] if self.codes == 1 else four_slots(self.length)
        return SpacedSpec(self.length, slots, periods=self.periods, fmt=self.fmt, floor=1, spacing=CHIP,
                          paths=[stimulus.random_paths(rng, 3, min(self.length // 2, 40), 40) for _ in slots],
                          noise_rms=4.0)

    async def scenario(self):
        env = self.env
        board = env.scoreboard
        board.toa_refusal = "limit"
        spec = self.spec()
        codes = len(spec.slots)
        chip_limit = limit_figures(spec.fmt, spec.length, codes, CHIP)
        half_limit = limit_figures(spec.fmt, spec.length, codes, HALF)
        if spec.periods < max(chip_limit[0], half_limit[0]):
            raise TestFailure(f"P = {spec.periods} is below a limit: chip {chip_limit[0]}, half chip {half_limit[0]}")
        half_beats = record_bytes(spec.fmt, spec.length, codes, HALF) // records.BEAT
        fraction = half_beats / (spec.periods * spec.length / 2)
        quota = self.backpressure(fraction)
        self.logger.info(f"N={spec.length} K={codes} P={spec.periods} format {spec.fmt}: limits P_min {chip_limit[0]} "
                         f"(chip) and {half_limit[0]} (half chip), f = {fraction:.3f} for half-chip records")

        await self.setup_ring_stride(record_bytes(spec.fmt, spec.length, codes, HALF))
        env.ring.poll_cycles = 24
        await env.program(spec.registers())
        chip_config = config_from(env.regs.committed)
        half_config = with_changes(chip_config, tap_spacing=HALF)
        switches = {"half": None, "chip": None}

        def configs(index):
            to_half, to_chip = switches["half"], switches["chip"]
            if to_half is not None and index >= to_half and (to_chip is None or index < to_chip):
                return half_config
            return chip_config

        def reindex(first):
            run.captures = None
            board.expected = {sequence: capture for sequence, capture in board.expected.items()
                              if sequence < run.sequence_start + first}
            board._index(run)

        total = self.chip_before + self.half_captures + self.chip_after + max(8, 3000 // (spec.periods * spec.length))
        span = spec.periods * spec.length / 2
        monitor = BusMonitor(env)
        run = await env.start_run(spec.stream_factory(total + 4), kind=reg.RUN_CONTINUOUS, captures=total,
                                  configs=configs)
        monitor.start()

        # Chip to half chip
        await env.wait_records(range(run.sequence_start, run.sequence_start + 2), 20_000)
        await env.ticker.until(run.start_cycle + int((self.chip_before - 2) * span))
        switches["half"] = await self.commit_after_start(run, spacing_registers(HALF))
        reindex(switches["half"])
        self.logger.info(f"TAP_SPACING = 1 committed at cycle {env.ticker.cycle}; capture {switches['half']} is the "
                         f"first in half-chip spacing")
        top_coverage.sample_config_change("TAP_SPACING")

        # Half chip to chip
        await env.ticker.until(run.start_cycle + int((switches["half"] + self.half_captures - 1) * span))
        switches["chip"] = await self.commit_after_start(run, spacing_registers(CHIP))
        reindex(switches["chip"])
        self.logger.info(f"TAP_SPACING = 0 committed at cycle {env.ticker.cycle}; capture {switches['chip']} is the "
                         f"first in chip spacing again")

        last = switches["chip"] + self.chip_after
        await self.wait_starts(run, last, span)
        await self.stop_and_settle(span)
        await env.wait_records(range(run.sequence_start, run.sequence_start + last), 1_000)
        monitor.stop()

        problems, counters = await self.gap_problems(run)
        for sequence, record in sorted(board.received.items()):
            index = sequence - run.sequence_start
            size = configs(index).record_size()
            if record.header.size() != size:
                problems.append(f"record {sequence} is {record.header.size()} bytes, expected {size}")
                break
        half = sum(1 for sequence in board.received if configs(sequence - run.sequence_start) is half_config)
        problems += self.report_bus(monitor, quota, len(board.received), half_beats)
        self.logger.info(f"captures {counters['CAPTURES_STARTED']}, dropped {counters['CAPTURES_DROPPED']}, "
                         f"discarded {counters['RECORDS_DISCARDED']}; {len(board.received)} records checked bit for "
                         f"bit, {half} of them in half-chip spacing")
        if problems:
            raise TestFailure("; ".join(problems))


@pyuvm.test(**watchdog(150_000))
class SpacingChangeRaw31(SpacingChange):
    """N = 31, K = 1, raw, P = 4 (half-chip limit 4, chip limit 2)."""


@pyuvm.test(**watchdog(150_000))
class SpacingChangeTapFloat31FourCodes(SpacingChange):
    """N = 31, K = 4, per-tap float, P = 8 (both limits 8)."""

    fmt = records.TAP_FLOAT
    codes = 4
    periods = 8
    chip_before = 8
    half_captures = 20
    chip_after = 8


@pyuvm.test(**watchdog(150_000))
class SpacingChangeBlockFloat127(SpacingChange):
    """N = 127, K = 1, block float, P = 2 (both limits 2)."""

    length = 127
    fmt = records.BLOCK_FLOAT
    periods = 2
    chip_before = 8
    half_captures = 24
    chip_after = 8


@pyuvm.test(**watchdog(150_000))
class SpacingCommitRefused(SpacingTest):
    """A ring stride one beat short of the half-chip record: TAP_SPACING = 1 committed in a run is
    refused with COMMIT_ERROR and the run goes on in chip spacing with no gap. After a RING_INIT to
    exactly the half-chip record, the same commit is taken."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        board = env.scoreboard
        board.toa_refusal = "limit"
        rng = np.random.default_rng(70)
        spec = SpacedSpec(31, [programs.mseq(5, seed=3)], periods=4, spacing=CHIP,
                          paths=[stimulus.random_paths(rng, 3, 15, 40)], noise_rms=4.0)
        chip_size = spec.record_size()
        half_size = record_bytes(spec.fmt, spec.length, 1, HALF)
        span = spec.periods * spec.length / 2
        self.backpressure(half_size / records.BEAT / span)

        await self.setup_ring_stride(half_size - records.BEAT)
        env.ring.poll_cycles = 24
        await env.program(spec.registers())
        committed = dict(regs.committed)
        captures = 30
        extra = 3000 // (spec.periods * spec.length)
        run = await env.start_run(spec.stream_factory(captures + extra + 4), kind=reg.RUN_CONTINUOUS,
                                  captures=captures + extra)
        await env.wait_records(range(run.sequence_start, run.sequence_start + 4), 20_000)

        # Refused in the run
        await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
        await regs.write_all(spacing_registers(HALF))
        await regs.commit(accepted=False)
        status = await regs.status()
        irq = await regs.read("IRQ_STATUS")
        problems = []
        if not status & reg.COMMIT_ERROR or not irq & reg.IRQ_COMMIT_ERROR:
            problems.append(f"TAP_SPACING = 1 with a stride of {half_size - records.BEAT} bytes for a record of "
                            f"{half_size} was not refused (STATUS {status:#x}, IRQ_STATUS {irq:#x})")
        if regs.committed != committed:
            raise TestFailure("the testbench's committed set moved on a refused commit")
        shadow = await regs.read("TAP_SPACING")
        if shadow != HALF:
            problems.append(f"TAP_SPACING reads {shadow} after a write of 1")

        await self.wait_starts(run, captures, span)
        await self.stop_and_settle(span)
        await env.wait_records(range(run.sequence_start, run.sequence_start + captures), 1_000)
        gap, counters = await self.gap_problems(run)
        problems += gap
        sizes = {record.header.size() for record in board.received.values()}
        if sizes != {chip_size}:
            problems.append(f"record sizes {sorted(sizes)} after the refused commit, expected only {chip_size}")
        self.logger.info(f"refused commit in a run: {len(board.received)} records, all in chip spacing, counters "
                         f"{counters}")

        # Taken once the stride holds the half-chip record exactly
        await env.ring.configure(self.ring_base, half_size, self.ring_slots)
        await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
        await regs.commit()
        irq = await regs.read("IRQ_STATUS")
        if irq & reg.IRQ_COMMIT_ERROR:
            problems.append(f"TAP_SPACING = 1 refused with a stride of exactly {half_size} bytes")
        else:
            half_spec = SpacedSpec(31, spec.slots, periods=4, paths=spec.paths, noise_rms=4.0, seed=3)
            single = await self.single(half_spec)
            await env.settle()
            record = board.received.get(single.sequence_start)
            if record is None or record.header.size() != half_size:
                problems.append(f"the half-chip capture after the accepted commit left no {half_size}-byte record")
        if board.errors:
            problems.append(board.errors[0])
        if problems:
            raise TestFailure("; ".join(problems))
