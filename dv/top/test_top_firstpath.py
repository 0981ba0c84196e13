"""First-path answers by load: captures spaced apart, and changes of P in a run at the gap-free limit."""

import numpy as np
import pyuvm

import programs
import registers as reg
import top_coverage
from axi_memory import ReadyPattern
from env import TestFailure, watchdog
from expected import config_from, with_changes
from test_top_capture import CaptureSpec, CaptureTest
from test_top_corners import CHAIN_CYCLES
from test_top_limit import B_LATENCY_FULL, LimitTest, WindowPattern, w_fraction

SPACED_PERIODS = (2, 3, 8)


def four_slots(length):
    """Four codes of one length: m-sequences from other seeds and, where the degree has them, Gold codes."""
    degree = length.bit_length()
    gold_taps = {4: (0b1100, 0b1001), 5: (0b10010, 0b11110), 7: (0b1000100, 0b1001111)}
    slots = [programs.mseq(degree, seed=3), programs.mseq(degree, seed=11)]
    if degree in gold_taps:
        taps_a, taps_b = gold_taps[degree]
        slots += [programs.gold(degree, taps_a, taps_b, 1, 5), programs.gold(degree, taps_a, taps_b, 7, 2)]
    else:
        slots += [programs.mseq(degree, seed=19), programs.mseq(degree, seed=37)]
    return slots


def two_paths(rng, length):
    """A first path and a stronger one 1 to 6 chips later, at random phases."""
    first = rng.uniform(2, min(length // 3, 40))
    return [(first, 30 * np.exp(1j * rng.uniform(0, 2 * np.pi))),
            (first + rng.uniform(1, 6), 50 * np.exp(1j * rng.uniform(0, 2 * np.pi)))]


class SpacedCaptures(CaptureTest):
    """Single captures, each started once the previous record is in the ring, so every code finds
    room in the estimator and must carry the model's TOA."""

    codes = 1
    lengths = (15, 31, 63, 127, 255)

    async def scenario(self):
        env = self.env
        env.scoreboard.toa_refusal = "never"
        rng = np.random.default_rng(40 + self.codes)
        specs = []
        for length in self.lengths:
            slots = four_slots(length)[:self.codes] if self.codes > 1 else [programs.mseq(length.bit_length(), seed=5)]
            for periods in SPACED_PERIODS:
                paths = [two_paths(rng, length) for _ in slots]
                specs.append(CaptureSpec(length, slots, periods=periods, paths=paths, noise_rms=3.0,
                                         seed=int(rng.integers(1 << 20))))
        await self.run_specs(specs)

        board = env.scoreboard
        expected = sum(len(spec.slots) for spec in specs)
        for line in board.toa_summary():
            self.logger.info(f"spaced captures: {line}")
        if board.toa_checks != expected or board.toa_skips:
            raise TestFailure(f"{board.toa_checks} TOAs checked and {board.toa_skips} refused, expected {expected} "
                              f"checked")


@pyuvm.test(**watchdog(300_000))
class FirstPathSpacedOneCode(SpacedCaptures):
    """N = 15 to 255, K = 1, P = 2, 3 and 8: a TOA for every code."""


@pyuvm.test(**watchdog(400_000))
class FirstPathSpacedFourCodes(SpacedCaptures):
    """N = 15 to 255, K = 4, P = 2, 3 and 8: a TOA for every code."""

    codes = 4


class PeriodChange(LimitTest):
    """A continuous run that goes from long captures to the gap-free limit and back, by committed
    changes of P, with the limit's W, AW and B backpressure throughout. No capture may be dropped."""

    length = 31
    long_periods = 16
    short_periods = 2
    long_before = 4
    short_captures = 40
    long_after = 6

    def spec(self, periods):
        # A weak first path ahead of a stronger one keeps the estimator busy longest
        rng = np.random.default_rng(50 + self.length)
        return CaptureSpec(self.length, [programs.mseq(self.length.bit_length(), seed=7)], periods=periods,
                           paths=[two_paths(rng, self.length)], noise_rms=4.0)

    def capture_cycle(self, run, first_chip):
        return run.start_cycle + first_chip // 2

    async def scenario(self):
        env = self.env
        board = env.scoreboard
        board.toa_refusal = "limit"
        long_spec = self.spec(self.long_periods)
        short_spec = self.spec(self.short_periods)
        memory = env.memory.model
        memory.w_ready = WindowPattern(env.rng, w_fraction(short_spec))
        memory.aw_ready = ReadyPattern.for_fraction(env.rng, 0.5)
        memory.b_ready_latency = B_LATENCY_FULL
        memory.reorder = True

        await self.setup_ring_for([long_spec])
        env.ring.poll_cycles = 24
        await env.program(long_spec.registers())
        long_config = config_from(env.regs.committed)
        short_config = with_changes(long_config, periods=self.short_periods)
        switches = {"short": self.long_before, "long": None}

        def configs(index):
            back = switches["long"]
            if index < switches["short"] or (back is not None and index >= back):
                return long_config
            return short_config

        total = self.long_before + self.short_captures + self.long_after + 4
        chips = (self.long_before + self.long_after + 4) * self.long_periods * self.length \
            + (self.short_captures + 8) * self.short_periods * self.length
        stream = long_spec.stream_factory(-(-chips // (self.long_periods * self.length)) + 1)
        run = await env.start_run(stream, kind=reg.RUN_CONTINUOUS, captures=total, configs=configs)

        # Long to short: commit in the middle of the last long capture
        long_cycles = self.long_periods * self.length // 2
        last_long = self.long_before - 1
        last_start = self.capture_cycle(run, last_long * self.long_periods * self.length)
        commit_at = last_start + CHAIN_CYCLES + long_cycles // 4
        await env.ticker.until(commit_at)
        await env.regs.write("PERIODS", self.short_periods)
        await env.regs.commit()
        if env.ticker.cycle >= commit_at + long_cycles // 2:
            raise TestFailure("the commit to short captures was too slow to land inside the last long capture")
        self.logger.info(f"P = {self.short_periods} committed at cycle {env.ticker.cycle}, inside capture {last_long}")
        top_coverage.sample_config_change("PERIODS")

        # Short to long: commit after some short captures, then find the first long capture from the
        # capture count, which stands still for a long capture but moves on every short one
        first_short_chip = self.long_before * self.long_periods * self.length
        back_at = self.capture_cycle(run, first_short_chip + (self.short_captures - 4) * self.short_periods
                                     * self.length)
        await env.ticker.until(back_at)
        await env.regs.write("PERIODS", self.long_periods)
        before = await env.regs.read("CAPTURES_STARTED") - run.sequence_start
        await env.regs.commit()
        committed = env.ticker.cycle
        await env.ticker.until(committed + CHAIN_CYCLES + 3 * self.short_periods * self.length // 2 + 8)
        started = await env.regs.read("CAPTURES_STARTED") - run.sequence_start
        await env.ticker.wait(long_cycles // 3)
        again = await env.regs.read("CAPTURES_STARTED") - run.sequence_start
        if started != again:
            raise TestFailure(f"the capture count moved from {started} to {again} within a third of a long capture "
                              f"after the commit to P = {self.long_periods}")
        first_long = started - 1
        if not before <= first_long <= before + 3:
            raise TestFailure(f"capture {first_long} is the first long one, but {before} had started at the commit")
        self.logger.info(f"P = {self.long_periods} committed at cycle {committed}; captures {self.long_before} to "
                         f"{first_long - 1} are short and capture {first_long} is long")

        # The model's captures from the first long one on
        switches["long"] = first_long
        run.captures = None
        board.expected = {sequence: capture for sequence, capture in board.expected.items()
                          if sequence < run.sequence_start + first_long}
        board._index(run)
        last = first_long + self.long_after
        if len(run.captures) <= last:
            raise TestFailure(f"the stream holds {len(run.captures)} captures, fewer than {last + 1}")

        await env.wait_records(range(run.sequence_start, run.sequence_start + last),
                               (self.long_after + 4) * long_cycles + 20_000)
        await env.regs.control(reg.STOP)
        await env.regs.wait_state(reg.STATE_IDLE, limit=4 * long_cycles + 20_000)
        await env.settle(400)

        received = sorted(board.received)
        if received != list(range(run.sequence_start, run.sequence_start + len(received))):
            raise TestFailure(f"sequence numbers {received[:12]}... are not consecutive")
        dropped = await env.regs.read("CAPTURES_DROPPED")
        discarded = await env.regs.read("RECORDS_DISCARDED")
        started = await env.regs.read("CAPTURES_STARTED")
        published = await env.regs.read("RECORDS_PUBLISHED")
        if dropped or discarded:
            raise TestFailure(f"{dropped} captures dropped and {discarded} records discarded across the changes of P")
        if started != published or published != len(received):
            raise TestFailure(f"{started} captures started, {published} published and {len(received)} read")
        for line in board.toa_summary():
            self.logger.info(f"first-path answers across the changes of P: {line}")
        if board.errors:
            raise TestFailure(board.errors[0])
        self.logger.info(f"{len(received)} consecutive records across P = {self.long_periods}, "
                         f"{self.short_periods} and back, none dropped")


@pyuvm.test(**watchdog(200_000))
class PeriodChange31(PeriodChange):
    """N = 31: P = 16 (496 chips a capture), then the limit P = 2 (62 chips), then P = 16 again."""


@pyuvm.test(**watchdog(200_000))
class PeriodChange15(PeriodChange):
    """N = 15: P = 32 (480 chips a capture), then the limit P = 2 (30 chips), then P = 32 again."""

    length = 15
    long_periods = 32
    short_captures = 60
