"""Legal captures that must run with every checker bound and quiet: block-float shapes and a run past 65,536 captures."""

import cocotb
import numpy as np
import pyuvm
from tbs_model import ScrambleSet

import programs
import records
import registers as reg
import stimulus
from env import Run, TestFailure, counter_balance, read_counters, watchdog
from expected import RunModel
from pattern_run import PatternSpec, random_key
from test_top_firstpath import four_slots
from test_top_scrambled import PatternTest, shifted_paths
from test_top_spacing_limit import SpacedSpec, SpacingTest

CHIP, HALF = records.CHIP, records.HALF_CHIP

# B comes 1 to 8 cycles after a burst's last W beat
B_LATENCY = (0, 7)


def quick_bus(env):
    memory = env.memory.model
    memory.b_from_last_w = True
    memory.b_ready_latency = B_LATENCY


def block_spec(length, codes, periods, spacing=CHIP, seed=1):
    rng = np.random.default_rng([seed, length, codes, spacing])
    slots = four_slots(length)[:codes]
    return SpacedSpec(length, slots, periods=periods, fmt=records.BLOCK_FLOAT, spacing=spacing,
                      paths=[stimulus.random_paths(rng, 2, min(length // 2, 40), 40) for _ in slots],
                      noise_rms=3.0, seed=int(rng.integers(1 << 20)))


class BlockFloatSingles(SpacingTest):
    """Single block-float captures in shared-reference mode, W and AW always ready. The checkers are
    bound, so the runner fails the entry on any of them, and every record must match the model."""

    ring_slots = 16
    shapes = ()

    def specs(self):
        return [block_spec(length, codes, periods, spacing) for length, codes, periods, spacing in self.shapes]

    async def scenario(self):
        env = self.env
        quick_bus(env)
        specs = self.specs()
        stride = max(spec.record_size() for spec in specs)
        await self.setup_ring_stride(stride)
        runs = []
        for spec in specs:
            self.logger.info(f"N={spec.length} K={len(spec.slots)} P={spec.periods} block float, spacing "
                             f"{spec.spacing}")
            runs.append(await self.single(spec))
        await env.settle()
        env.scoreboard.check_received([run.sequence_start for run in runs])
        if env.scoreboard.errors:
            raise TestFailure(env.scoreboard.errors[0])
        if env.scoreboard.float_checks == 0:
            raise TestFailure("no float tap was decoded")


@pyuvm.test(**watchdog(100_000))
class BlockFloat17K3(BlockFloatSingles):
    """N = 17, K = 3, P = 4, chip spacing: a last block of one tap per code."""

    shapes = [(17, 3, 4, CHIP)]


@pyuvm.test(**watchdog(200_000))
class BlockFloatCodes(BlockFloatSingles):
    """K = 2 to 4 in chip spacing at N = 17, 18, 33 and 49, whose last blocks hold 1, 2, 1 and 1 taps."""

    shapes = [(17, 2, 4, CHIP), (17, 4, 8, CHIP), (18, 2, 4, CHIP), (33, 3, 6, CHIP), (49, 4, 8, CHIP),
              (31, 2, 4, CHIP)]


@pyuvm.test(**watchdog(200_000))
class BlockFloatHalfChip(BlockFloatSingles):
    """Half-chip spacing at N = 17 (a last block of 2 taps), 19, 21 and 31, K = 1 to 4."""

    shapes = [(17, 1, 2, HALF), (17, 3, 6, HALF), (19, 2, 4, HALF), (21, 4, 8, HALF), (31, 2, 4, HALF)]


@pyuvm.test(**watchdog(400_000))
class BlockFloatRandomShapes(BlockFloatSingles):
    """40 random shapes: N = 15 to 130, K = 1 to 4, either spacing, P from 1 to 8."""

    def specs(self):
        rng = np.random.default_rng(int(cocotb.plusargs.get("shapes_seed", 7)))
        out = []
        for index in range(40):
            length = int(rng.integers(15, 131))
            codes = int(rng.integers(1, 5))
            spacing = int(rng.integers(0, 2))
            periods = int(rng.integers(1, 9))
            out.append(block_spec(length, codes, periods, spacing, seed=index))
        return out


@pyuvm.test(**watchdog(200_000))
class BlockFloatScrambled(PatternTest):
    """A scrambled block-float capture: N = 86, A = 2, P = 5, P_S = 1, D0 = 0, in a counted run."""

    async def scenario(self):
        env = self.env
        quick_bus(env)
        rng = np.random.default_rng(86)
        scramble = ScrambleSet(enable=True, periodic=2, burst=1, window_start=0, anchor=2, key=random_key(rng),
                               counter=int(rng.integers(0, 1 << 62)))
        slot = programs.mseq(7, seed=9)
        spec = PatternSpec(86, 5, scramble, fmt=records.BLOCK_FLOAT, paths=shifted_paths(rng, 0), slot=slot)
        await self.run_specs([spec], scrambled=2)


@pyuvm.test(**watchdog(200_000))
class BlockFloatContinuous113(SpacingTest):
    """N = 113, K = 1, P = 1, block float, a continuous run of 60 captures. P is below the gap-free
    limit of 2, so drops are allowed, and each must be counted in the next record."""

    ring_slots = 64

    async def scenario(self):
        env = self.env
        quick_bus(env)
        board = env.scoreboard
        board.gap_policy = "drop"
        board.toa_refusal = "limit"
        spec = block_spec(113, 1, 1)
        captures = 60
        await self.setup_ring_stride(spec.record_size())
        env.ring.poll_cycles = 16
        await env.program(spec.registers())
        # The stream outlasts the captures by 40, so that the capture open at STOP can end
        run = await env.start_run(spec.stream_factory(captures + 40), kind=reg.RUN_CONTINUOUS, captures=captures + 40)
        span = spec.periods * spec.length / 2
        await env.ticker.until(run.start_cycle + int(captures * span))
        if await env.regs.read("CAPTURES_STARTED") - run.sequence_start >= captures + 20:
            raise TestFailure("the run is too far ahead of the testbench to STOP within its stream")
        await self.stop_and_settle(span)
        counts = await read_counters(env.regs)
        self.logger.info(f"counters {counts}, {len(board.received)} records checked")
        problem = counter_balance(counts, len(board.received))
        if problem:
            raise TestFailure(problem)
        if board.errors:
            raise TestFailure(board.errors[0])


class LazyExpected(dict):
    """The scoreboard's expected captures, each built by the model when its record arrives."""

    def __init__(self, build):
        super().__init__()
        self.build = build

    def get(self, sequence, default=None):
        if sequence not in self:
            capture = self.build(sequence)
            if capture is None:
                return default
            self[sequence] = capture
        return self[sequence]


class LazyRun(Run):
    """A run whose captures the model builds one at a time, for runs of tens of thousands of captures."""

    def build(self, time_zero):
        if self.captures is None:
            model = RunModel(self.stream, self.start_cycle, time_zero, self.settings)
            self.model = model
            self.captures = []
            config = self.configs
            span = config.periods * config.code_length

            def capture(sequence):
                index = sequence - self.sequence_start
                if not 0 <= index < self.count:
                    return None
                out = model.capture(config, index * span, sequence, index)
                if out is not None:
                    out.kinds = self.kinds
                    out.back_to_back = True
                return out
            self.board.expected = LazyExpected(capture)
        return self.captures


@pyuvm.test(**watchdog(1_400_000))
class PastCaptureCount16Bits(SpacingTest):
    """N = 15, K = 1, raw, P = 1 in one continuous run until more than 65,536 captures since reset
    have been started and more than 65,536 records published or discarded, so that more than 65,536
    captures have passed the whole chain. Drops and discards are allowed, each record must match the
    model and count the captures missing before it."""

    ring_slots = 1024
    captures = 65_536 + 400
    # Stimulus for the captures that may start before the published and discarded records get there
    stream_captures = 150_000

    async def scenario(self):
        env = self.env
        board = env.scoreboard
        board.toa_refusal = "limit"
        # Missing captures may be dropped or discarded, so the counts are checked below
        board.gap_policy = "any"
        spec = SpacedSpec(15, [programs.mseq(4, seed=5)], periods=1, spacing=CHIP, paths=[[(2.0, 40 + 10j)]],
                          noise_rms=3.0)
        await self.setup_ring_stride(spec.record_size())
        env.ring.poll_cycles = 256
        await env.program(spec.registers())
        total = self.stream_captures
        config = env.committed_config()
        env.converter.play(None)
        await env.regs.write("RUN_CONTROL", reg.RUN_CONTINUOUS)
        await env.regs.control(reg.START)
        await env.regs.wait_state(reg.STATE_RUN)
        origin = env.ticker.cycle + env.rng.randint(2, 6)
        stream = spec.stream_factory(total)(origin)
        env.converter.play(stream)
        run = LazyRun(stream, origin, config.run, config, env.sequence, total, env.slot_kinds(config))
        run.board = board
        board.add_run(run)
        env.sequence += total

        span = spec.periods * spec.length / 2
        deadline = origin + int((total - 400) * span)
        await env.ticker.until(origin + int(self.captures * span))
        while True:
            started = await env.regs.read("CAPTURES_STARTED")
            passed = await env.regs.read("RECORDS_PUBLISHED") + await env.regs.read("RECORDS_DISCARDED")
            if board.errors:
                raise TestFailure(board.errors[0])
            if started >= self.captures and passed >= self.captures:
                break
            if env.ticker.cycle > deadline:
                raise TestFailure(f"only {started} captures started and {passed} records published or discarded "
                                  f"by cycle {env.ticker.cycle}")
            self.logger.info(f"cycle {env.ticker.cycle}: {started} captures started, {passed} records published "
                             f"or discarded, {len(board.received)} read")
            await env.ticker.wait(20_000 if passed < self.captures - 4000 else 1_000)
        await self.stop_and_settle(span)

        # Every record counts the captures missing before it
        order = sorted(board.received)
        previous = run.sequence_start - 1
        wrong = []
        for sequence in order:
            header = board.received[sequence].header
            missing = sequence - previous - 1
            if header.dropped + header.discarded != missing:
                wrong.append((sequence, missing, header.dropped, header.discarded))
            previous = sequence
        counts = await read_counters(env.regs)
        discarded = counts["RECORDS_DISCARDED"]
        self.logger.info(f"counters {counts}; {len(order)} records checked against the model, the last {order[-1]}")
        problems = []
        if wrong:
            problems.append(f"{len(wrong)} records count the wrong number of missing captures, first "
                            f"(sequence, missing, dropped, discarded) {wrong[:4]}")
        balance = counter_balance(counts, len(order))
        if balance:
            problems.append(balance)
        if len(order) + discarded < self.captures:
            problems.append(f"{len(order)} records read and {discarded} discarded, short of {self.captures}")
        if board.errors:
            problems.append(board.errors[0])
        if problems:
            raise TestFailure("; ".join(problems))
