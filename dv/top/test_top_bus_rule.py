"""Gap-free capture at the edge of the bus rule: W ready in exactly ceil(256 f) cycles of every 256, B at a fixed latency."""

import math
from dataclasses import dataclass
from fractions import Fraction

import cocotb
import numpy as np
import pyuvm
from tbs_model import gap_free_limit, record_bytes

import programs
import records
import registers as reg
import stimulus
from axi_memory import ReadyPattern
from env import TestFailure, watchdog
from test_top_firstpath import four_slots
from test_top_limit import WindowPattern, memory_codes
from test_top_spacing_limit import SpacedSpec, SpacingTest

CHIP, HALF = records.CHIP, records.HALF_CHIP
W_WINDOW = 256
FORMAT_NAMES = {records.RAW: "raw", records.TAP_FLOAT: "per-tap float", records.BLOCK_FLOAT: "block float"}
SPACING_NAMES = {CHIP: "chip", HALF: "half chip"}


def rule_figures(fmt, length, codes, spacing):
    """P_min, f and the W quota ceil(256 f) from the specification's formulas, f kept exact.

    B = 2 + K + K * beats. P_min is 2 K ceil(N/128), and in half-chip spacing the larger of that and
    ceil(5 B / (2 N)). f = B / (P_min N / 2). The model's figures must agree.
    """
    beats = 2 + codes + codes * records.payload_beats(fmt, length, spacing)
    correlator = 2 * codes * math.ceil(length / 128)
    periods = correlator if spacing == CHIP else max(correlator, -(-5 * beats // (2 * length)))
    share = Fraction(2 * beats, periods * length)
    quota = math.ceil(W_WINDOW * share)
    model_periods, model_share = gap_free_limit(fmt, length, codes, spacing)
    model_beats = record_bytes(fmt, length, codes, spacing) // records.BEAT
    if (model_periods, model_beats) != (periods, beats) or abs(model_share - float(share)) > 1e-12:
        raise TestFailure(f"N={length} K={codes} format {fmt} spacing {spacing}: the model gives P_min "
                          f"{model_periods}, B {model_beats}, f {model_share:.4f}, the formula {periods}, {beats}, "
                          f"{float(share):.4f}")
    return periods, share, quota


class RuleMonitor:
    """W ready and B timing at the ports over a run, to show that the bus kept the rule exactly."""

    def __init__(self, env):
        self.env = env
        self.ready = bytearray()
        self.beats = 0
        self.active = False
        self.first_burst = 0
        self.last_burst = 0
        env.ticker.handlers.insert(0, self.tick)

    def start(self):
        self.active = True
        self.ready = bytearray()
        self.beats = 0
        self.first_burst = len(self.env.memory.model.done)

    def stop(self):
        self.active = False
        self.last_burst = len(self.env.memory.model.done)
        self.env.ticker.handlers.remove(self.tick)

    def tick(self, cycle, reset):
        if reset:
            return
        memory = self.env.memory.model
        # bvalid went high at this edge
        if memory.presenting is not None and getattr(memory.presenting, "offered_cycle", None) is None:
            memory.presenting.offered_cycle = cycle
        if not self.active:
            return
        self.ready.append(memory.w_ready_q)
        self.beats += memory.w_ready_q & int(self.env.dut.m_axi_wvalid.value)

    def window_range(self):
        sums = np.cumsum(np.frombuffer(bytes(self.ready), dtype=np.uint8), dtype=np.int64)
        counts = sums[W_WINDOW - 1:] - np.concatenate(([0], sums[:-W_WINDOW]))
        return int(counts.min()), int(counts.max())

    def b_latencies(self):
        done = self.env.memory.model.done[self.first_burst:self.last_burst]
        return sorted({burst.offered_cycle - burst.w_done_cycle for burst in done})


@dataclass
class Shape:
    length: int
    codes: int
    fmt: int = records.RAW
    spacing: int = CHIP
    random: bool = False

    def __str__(self):
        return (f"N={self.length} K={self.codes} {FORMAT_NAMES[self.fmt]} {SPACING_NAMES[self.spacing]}"
                f"{' random' if self.random else ''}")


class BusRuleTest(SpacingTest):
    """Continuous runs at P_min, each under W ready for ceil(256 f) cycles in a row and refused for the
    rest of every 256, AW always ready, every B exactly b_latency cycles after its last W beat, and
    software taking every record as soon as it is published. No capture may be dropped."""

    ring_slots = 100
    b_latency = 64
    captures = 400
    window_phase = None

    def spec_for(self, shape, seed):
        rng = np.random.default_rng([seed, shape.length, shape.codes, shape.fmt, shape.spacing])
        periods, _, _ = rule_figures(shape.fmt, shape.length, shape.codes, shape.spacing)
        slots = four_slots(shape.length)[:shape.codes]
        reach = min(shape.length // 2, 40)
        # Full-range random samples at the converter
        if shape.random:
            return SpacedSpec(shape.length, slots, periods=periods, fmt=shape.fmt, spacing=shape.spacing,
                              random_samples=True, seed=int(rng.integers(1 << 20)))
        return SpacedSpec(shape.length, slots, periods=periods, fmt=shape.fmt, spacing=shape.spacing,
                          floor=(1 << shape.codes) - 1,
                          paths=[stimulus.random_paths(rng, 2, reach, 40) for _ in slots], noise_rms=4.0,
                          seed=int(rng.integers(1 << 20)))

    def bus(self, share, quota):
        memory = self.env.memory.model
        window = WindowPattern(self.env.rng, float(share))
        window.quota = quota
        if self.window_phase is not None:
            window.phase = self.window_phase
        if "phase" in cocotb.plusargs:
            window.phase = int(cocotb.plusargs["phase"]) % W_WINDOW
        self.logger.info(f"W window phase {window.phase}")
        memory.w_ready = window
        memory.aw_ready = ReadyPattern(self.env.rng)
        memory.b_from_last_w = True
        memory.b_ready_latency = (self.b_latency - 1, self.b_latency - 1)
        memory.reorder = False

    async def rule_run(self, spec, captures, stride):
        """One continuous run at the rule's edge. Returns a list of problems."""
        env = self.env
        codes = len(spec.slots)
        periods, share, quota = rule_figures(spec.fmt, spec.length, codes, spec.spacing)
        if spec.periods != periods:
            raise TestFailure(f"spec has P = {spec.periods}, P_min is {periods}")
        if quota > W_WINDOW:
            raise TestFailure(f"f = {float(share):.3f} is above 1, so the rule promises nothing at this shape")
        self.bus(share, quota)
        self.logger.info(f"N={spec.length} K={codes} P={periods} {FORMAT_NAMES[spec.fmt]} "
                         f"{SPACING_NAMES[spec.spacing]}: {spec.record_beats()} beats a record, f = {share} "
                         f"= {float(share):.4f}, W low {W_WINDOW - quota} and high {quota} cycles, B "
                         f"{self.b_latency} cycles after the last W beat, {captures} captures")

        if env.ring.stride != stride:
            await self.setup_ring_stride(stride, self.ring_slots)
        env.ring.poll_cycles = 8
        await env.program(spec.registers())
        before = {name: await env.regs.read(name) for name in
                  ("CAPTURES_STARTED", "CAPTURES_DROPPED", "RECORDS_PUBLISHED", "RECORDS_DISCARDED")}
        extra = max(6, 3000 // (spec.periods * spec.length))
        monitor = RuleMonitor(env)
        run = await env.start_run(spec.stream_factory(captures + extra), kind=reg.RUN_CONTINUOUS,
                                  captures=captures + extra)
        monitor.start()
        span = spec.periods * spec.length / 2
        await self.wait_starts(run, captures, span)
        await self.stop_and_settle(span)
        monitor.stop()

        problems = []
        board = env.scoreboard
        received = sorted(sequence for sequence in board.received if sequence >= run.sequence_start)
        consecutive = list(range(run.sequence_start, run.sequence_start + len(received)))
        if received != consecutive:
            missing = sorted(set(consecutive) - set(received))
            problems.append(f"{str(Shape(spec.length, codes, spec.fmt, spec.spacing))}: records "
                            f"{missing[:8]} missing from {run.sequence_start} on")
        after = {name: await env.regs.read(name) for name in before}
        delta = {name: after[name] - before[name] for name in before}
        counted = [(sequence, board.received[sequence].header.dropped) for sequence in received
                   if board.received[sequence].header.dropped]
        if delta["CAPTURES_DROPPED"] or delta["RECORDS_DISCARDED"] or counted:
            problems.append(f"N={spec.length} K={codes} {FORMAT_NAMES[spec.fmt]} {SPACING_NAMES[spec.spacing]}: "
                            f"{delta['CAPTURES_DROPPED']} captures dropped and {delta['RECORDS_DISCARDED']} records "
                            f"discarded in {delta['CAPTURES_STARTED']}; first records counting drops "
                            f"(sequence, dropped) {counted[:6]}")
        elif delta["CAPTURES_STARTED"] != len(received) or delta["RECORDS_PUBLISHED"] != len(received):
            problems.append(f"{delta['CAPTURES_STARTED']} captures started and {delta['RECORDS_PUBLISHED']} published, "
                            f"{len(received)} read")
        if len(received) < captures:
            problems.append(f"only {len(received)} records of the {captures} waited for")

        # The bus must have kept the rule exactly, or the run proves nothing
        low, high = monitor.window_range()
        latencies = monitor.b_latencies()
        self.logger.info(f"W ready in {low} to {high} cycles of every {W_WINDOW}, {monitor.beats} beats in "
                         f"{len(monitor.ready)} cycles; B offered {latencies} cycles after the last W beat; "
                         f"{len(received)} records checked against the model; counters {delta}")
        if (low, high) != (quota, quota):
            problems.append(f"the testbench gave W ready in {low} to {high} cycles of a window, not exactly {quota}")
        if latencies != [self.b_latency]:
            problems.append(f"the testbench offered B {latencies} cycles after the last W beat, not exactly "
                            f"{self.b_latency}")
        return problems

    async def shapes_run(self, shapes, captures, seed=1, picked=None):
        env = self.env
        env.scoreboard.toa_refusal = "limit"
        env.scoreboard.gap_policy = "drop"
        env.scoreboard.max_errors = 20
        specs = [self.spec_for(shape, seed) for shape in shapes]
        stride = max(spec.record_size() for spec in specs)
        if picked is not None:
            specs = [specs[index] for index in picked]
        problems = []
        for spec in specs:
            problems += await self.rule_run(spec, captures, stride)
        if env.scoreboard.errors:
            problems.append(env.scoreboard.errors[0])
        for problem in problems:
            self.logger.info(f"problem: {problem}")
        if problems:
            raise TestFailure(f"{len(problems)} problems: " + "; ".join(problems[:6]))


# Case A: memory codes in slots 0 to 2 and an m-sequence in slot 3
class RuleFourCodes15(BusRuleTest):
    """N = 15, K = 4, raw, chip spacing, P = 8: three code-memory codes and an m-sequence."""

    async def scenario(self):
        env = self.env
        env.scoreboard.toa_refusal = "limit"
        env.scoreboard.gap_policy = "drop"
        env.scoreboard.max_errors = 20
        rng = np.random.default_rng(41)
        periods, _, _ = rule_figures(records.RAW, 15, 4, CHIP)
        slots, values = memory_codes(rng, 15, (15, 333, 590), (False, True, False))
        slots.append(programs.mseq(4, seed=9))
        spec = SpacedSpec(15, slots, periods=periods, memory=values, spacing=CHIP,
                          paths=[stimulus.random_paths(rng, 2, 7, 40) for _ in slots], noise_rms=4.0)
        captures = int(cocotb.plusargs.get("captures", self.captures))
        problems = await self.rule_run(spec, captures, spec.record_size())
        if env.scoreboard.errors:
            problems.append(env.scoreboard.errors[0])
        if problems:
            raise TestFailure("; ".join(problems))


@pyuvm.test(**watchdog(200_000))
class RuleFourCodes15B64(RuleFourCodes15):
    """Case A with every B 64 cycles after its last W beat."""


@pyuvm.test(**watchdog(200_000))
class RuleFourCodes15B32(RuleFourCodes15):
    """Case A with every B 32 cycles after its last W beat."""

    b_latency = 32


@pyuvm.test(**watchdog(200_000))
class RuleFourCodes15B4(RuleFourCodes15):
    """Case A with every B 4 cycles after its last W beat."""

    b_latency = 4


# Case B: a block-float record of 7 beats every 16 cycles
class RuleBlockFloat16(BusRuleTest):
    """N = 16, K = 1, block float, chip spacing, P = 2, on full-range random samples."""

    async def scenario(self):
        captures = int(cocotb.plusargs.get("captures", self.captures))
        await self.shapes_run([Shape(16, 1, records.BLOCK_FLOAT, random=True)], captures, seed=2)


@pyuvm.test(**watchdog(200_000))
class RuleBlockFloat16B64(RuleBlockFloat16):
    """Case B with every B 64 cycles after its last W beat."""


@pyuvm.test(**watchdog(200_000))
class RuleBlockFloat16B32(RuleBlockFloat16):
    """Case B with every B 32 cycles after its last W beat."""

    b_latency = 32


@pyuvm.test(**watchdog(200_000))
class RuleBlockFloat16B4(RuleBlockFloat16):
    """Case B with every B 4 cycles after its last W beat."""

    b_latency = 4


# The sweep
SWEEP_LENGTHS = tuple(range(15, 35)) + (47, 63)
SWEEP_FORMATS = (records.RAW, records.TAP_FLOAT, records.BLOCK_FLOAT)


def sweep_shapes(lengths=SWEEP_LENGTHS, codes=(1, 2, 3, 4), formats=SWEEP_FORMATS, spacings=(CHIP, HALF)):
    """Every shape of the sweep that a bus can carry at P_min (f at most 1), every other one on
    random samples."""
    out = []
    for length in lengths:
        for count in codes:
            for fmt in formats:
                for spacing in spacings:
                    _, _, quota = rule_figures(fmt, length, count, spacing)
                    if quota <= W_WINDOW:
                        out.append(Shape(length, count, fmt, spacing, random=len(out) % 2 == 1))
    return out


class RuleSweep(BusRuleTest):
    """Shapes of the sweep, one continuous run each. The plusargs choose a part of it: shard and
    shards split the shapes, captures sets the captures of each run, latency the B latency. only
    picks shapes of the part by their index in it (0,3,5), so a failing shape can be run again
    with the part's seed and ring stride."""

    subset = None

    async def scenario(self):
        shapes = sweep_shapes() if self.subset is None else self.subset
        shards = int(cocotb.plusargs.get("shards", 1))
        shard = int(cocotb.plusargs.get("shard", 0))
        shapes = shapes[shard::shards]
        self.b_latency = int(cocotb.plusargs.get("latency", self.b_latency))
        captures = int(cocotb.plusargs.get("captures", 200))
        self.logger.info(f"{len(shapes)} shapes: {', '.join(str(shape) for shape in shapes)}")
        only = cocotb.plusargs.get("only")
        picked = None if only is None else [int(index) for index in str(only).split(",")]
        await self.shapes_run(shapes, captures, seed=3 + shard, picked=picked)


# Late first-path answers at the exact W share
@pyuvm.test(**watchdog(600_000))
class RuleLateAnswers(BusRuleTest):
    """Block float in half-chip spacing at N = 15, K = 3 and N = 19, K = 2 on random samples, as in
    the second part of the sweep and on its seed and stride. Answers that come about 1,000 cycles
    late leave a backlog of headers that the bus carries for the rest of the run, and it must stay
    out of the payload FIFO."""

    window_phase = 118

    async def scenario(self):
        captures = int(cocotb.plusargs.get("captures", 100))
        part = sweep_shapes()[1::8]
        shapes = [Shape(15, 3, records.BLOCK_FLOAT, HALF, random=True),
                  Shape(19, 2, records.BLOCK_FLOAT, HALF, random=True)]
        if any(shape not in part for shape in shapes):
            raise TestFailure("the shapes are no longer in the second part of the sweep")
        await self.shapes_run(part, captures, seed=4, picked=[part.index(shape) for shape in shapes])


@pyuvm.test(**watchdog(20_000_000))
class RuleSweepFull(RuleSweep):
    """N = 15 to 34, 47 and 63, K = 1 to 4, raw, per-tap and block float, both spacings, at P_min."""


@pyuvm.test(**watchdog(600_000))
class RuleSweepShort(RuleSweep):
    """A fixed subset of the sweep: raw and float at N = 15 to 34, K = 1 to 4, in both spacings."""

    subset = [Shape(15, 1, random=True), Shape(16, 2, records.TAP_FLOAT), Shape(21, 1, records.RAW, HALF),
              Shape(23, 3, records.BLOCK_FLOAT), Shape(25, 2, random=True), Shape(31, 4, records.TAP_FLOAT, HALF),
              Shape(33, 1, records.BLOCK_FLOAT, HALF), Shape(34, 4, random=True)]
