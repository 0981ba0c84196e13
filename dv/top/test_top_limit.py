"""Gap-free capture at the specification's limit P = 2 K ceil(N/128), under AXI backpressure."""

import math

import numpy as np
import pyuvm

import programs
import records
import registers as reg
import stimulus
from axi_memory import ReadyPattern
from env import TestFailure, watchdog
from test_top_capture import CaptureSpec, CaptureTest

# B responses come back well inside the specification's 64 cycles, or anywhere up to them
B_LATENCY = (1, 40)
B_LATENCY_FULL = (1, 64)

# The specification's W window
W_WINDOW = 256


def w_fraction(spec):
    """Record share of a capture's cycles: (payload + header beats) / (K N ceil(N/128))."""
    codes = len(spec.slots)
    beats = codes * records.payload_beats(spec.fmt, spec.length) + 2 + codes
    return beats / (codes * spec.length * math.ceil(spec.length / 128))


class WindowPattern:
    """W ready for ceil(256 f) cycles in a row out of every 256 and refused for the rest in one
    stretch, the burstiest pattern the specification allows, at a random phase."""

    def __init__(self, rng, fraction, window=W_WINDOW):
        self.block = window
        self.quota = math.ceil(fraction * window)
        self.phase = rng.randrange(window)
        self.stalled_until = -1

    def stall(self, until_cycle):
        self.stalled_until = until_cycle

    def next(self, cycle):
        if cycle <= self.stalled_until:
            return 0
        return int((cycle + self.phase) % self.block < self.quota)


def memory_codes(rng, length, bases, ternary):
    """Slots of one code-memory code of `length` chips at each base, binary or ternary, and the
    code memory registers that hold them all."""
    placed = np.zeros(1024, dtype=int)
    slots = []
    for base, with_zeros in zip(bases, ternary):
        chips = programs.ternary_code(rng, length, zeros=0.25 if with_zeros else 0.0)
        placed[(base + np.arange(length)) % 1024] = chips
        slots.append(programs.memory(base))
    return slots, programs.code_memory_registers(placed, base=0)


class LimitTest(CaptureTest):
    """A continuous run of `captures` captures at the limit; none may be dropped."""

    ring_slots = 128

    async def limit_run(self, spec, captures, b_latency=B_LATENCY):
        env = self.env
        codes = len(spec.slots)
        limit_periods = 2 * codes * math.ceil(spec.length / 128)
        if spec.periods != limit_periods:
            raise TestFailure(f"spec has P = {spec.periods}, the limit is {limit_periods}")

        memory = env.memory.model
        rng = env.rng
        env.scoreboard.toa_refusal = "limit"
        fraction = w_fraction(spec)
        memory.w_ready = WindowPattern(rng, fraction)
        memory.aw_ready = ReadyPattern.for_fraction(rng, 0.5)
        memory.b_ready_latency = b_latency
        memory.reorder = True
        self.logger.info(f"N={spec.length} K={codes} P={spec.periods}: W ready {memory.w_ready.quota} of every "
                         f"{memory.w_ready.block} cycles against a need of {fraction:.3f}, B latency {b_latency}")

        await self.setup_ring_for([spec])
        env.ring.poll_cycles = 24
        await env.program(spec.registers())
        # The model prepares a few more captures than we wait for, so that the ones STOP lets finish
        # are checked too
        extra = max(6, 3000 // (spec.periods * spec.length))
        run = await env.start_run(spec.stream_factory(captures + extra), kind=reg.RUN_CONTINUOUS,
                                  captures=captures + extra)
        span = spec.periods * spec.length // 2
        await env.wait_records(range(run.sequence_start, run.sequence_start + captures),
                               (captures + 3) * span + 20 * spec.length * codes + 4000)
        await env.regs.control(reg.STOP)
        self.logger.info(f"STOP at cycle {env.ticker.cycle}")
        await env.regs.wait_state(reg.STATE_IDLE, limit=4 * span + 20_000)
        await env.settle(400)

        received = sorted(env.scoreboard.received)
        expected = list(range(run.sequence_start, run.sequence_start + len(received)))
        if received != expected:
            raise TestFailure(f"sequence numbers {received[:12]}... are not consecutive from {run.sequence_start}")
        if len(received) < captures:
            raise TestFailure(f"only {len(received)} records of the {captures} waited for")
        dropped = await env.regs.read("CAPTURES_DROPPED")
        discarded = await env.regs.read("RECORDS_DISCARDED")
        published = await env.regs.read("RECORDS_PUBLISHED")
        started = await env.regs.read("CAPTURES_STARTED")
        if dropped or discarded:
            raise TestFailure(f"{dropped} captures dropped and {discarded} records discarded at the limit")
        if published != len(received) or started != len(received):
            memory = env.memory.model
            raise TestFailure(f"{started} captures started and {published} published, {len(received)} read; "
                              f"memory has {len(memory.outstanding)} bursts outstanding, {len(memory.awaiting_w)} "
                              f"waiting for W, {len(memory.current_w)} W beats of an open burst, "
                              f"{memory.issued} bursts in all")
        irq = await env.regs.read("IRQ_STATUS")
        if irq & reg.IRQ_DROP:
            raise TestFailure("IRQ_STATUS.DROP set in a gap-free run")
        if env.scoreboard.errors:
            raise TestFailure(env.scoreboard.errors[0])
        self.logger.info(f"{len(received)} consecutive records at the limit, none dropped")
        for line in env.scoreboard.toa_summary():
            self.logger.info(f"first-path answers at the limit: {line}")


def spec_15(periods=2, slots=None):
    return CaptureSpec(15, slots or [programs.mseq(4, seed=3)], periods=periods, noise_rms=6.0)


@pyuvm.test(**watchdog(120_000))
class Limit15(LimitTest):
    """N = 15, P = 2, raw: 12 beats every 15 cycles."""

    async def scenario(self):
        await self.limit_run(spec_15(), 120)


@pyuvm.test(**watchdog(400_000))
class Limit15Long(LimitTest):
    """N = 15, P = 2, raw, 600 captures with B responses anywhere up to the specification's bound."""

    async def scenario(self):
        await self.limit_run(spec_15(), 600, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(150_000))
class Limit15FourCodes(LimitTest):
    """N = 15, K = 4, P = 8, raw, m-sequences and Gold codes."""

    async def scenario(self):
        rng = np.random.default_rng(25)
        slots = [programs.mseq(4, seed=3), programs.gold(4, 0b1100, 0b1001, 1, 5), programs.mseq(4, seed=11),
                 programs.gold(4, 0b1100, 0b1001, 7, 2)]
        spec = CaptureSpec(15, slots, periods=8, paths=[stimulus.random_paths(rng, 2, 10, 30) for _ in range(4)],
                           noise_rms=4.0)
        await self.limit_run(spec, 200, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(150_000))
class Limit15Memory(LimitTest):
    """N = 15, K = 4, P = 8, raw, four code-memory codes whose first chips sit in the last chips of
    a word, so that every code switch reads two words, and one wrapping past chip 1023."""

    async def scenario(self):
        rng = np.random.default_rng(29)
        slots, values = memory_codes(rng, 15, (15, 333, 590, 1020), (False, True, True, False))
        spec = CaptureSpec(15, slots, periods=8, memory=values,
                           paths=[stimulus.random_paths(rng, 2, 10, 30) for _ in range(4)], noise_rms=4.0)
        await self.limit_run(spec, 200, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(120_000))
class Limit15OneMemory(LimitTest):
    """N = 15, K = 1, P = 2, raw, one code-memory code starting on the last chip of a word."""

    async def scenario(self):
        rng = np.random.default_rng(34)
        slots, values = memory_codes(rng, 15, (31,), (True,))
        spec = CaptureSpec(15, slots, periods=2, memory=values, paths=[stimulus.random_paths(rng, 2, 10, 30)],
                           noise_rms=4.0)
        await self.limit_run(spec, 120, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(120_000))
class Limit31(LimitTest):
    """N = 31, P = 2, raw: 21 beats every 31 cycles."""

    async def scenario(self):
        rng = np.random.default_rng(33)
        spec = CaptureSpec(31, [programs.mseq(5, seed=9)], periods=2, paths=[stimulus.random_paths(rng, 3, 20, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 100, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(150_000))
class Limit63(LimitTest):
    """N = 63, P = 2, raw: codes long enough for first-path answers, records every 63 cycles."""

    async def scenario(self):
        rng = np.random.default_rng(30)
        spec = CaptureSpec(63, [programs.mseq(6, seed=5)], periods=2, paths=[stimulus.random_paths(rng, 3, 30, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 150, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(120_000))
class Limit127(LimitTest):
    """N = 127, P = 2, raw."""

    async def scenario(self):
        rng = np.random.default_rng(21)
        spec = CaptureSpec(127, [programs.mseq(7, seed=44)], periods=2, paths=[stimulus.random_paths(rng, 3, 50, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 40)


@pyuvm.test(**watchdog(150_000))
class Limit255(LimitTest):
    """N = 255, P = 4, raw."""

    async def scenario(self):
        rng = np.random.default_rng(22)
        spec = CaptureSpec(255, [programs.mseq(8, seed=9)], periods=4, paths=[stimulus.random_paths(rng, 4, 90, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 16)


@pyuvm.test(**watchdog(120_000))
class Limit31TwoCodes(LimitTest):
    """N = 31, K = 2, P = 4, per-tap float: the shadow code window loads at every code switch."""

    async def scenario(self):
        rng = np.random.default_rng(23)
        spec = CaptureSpec(31, [programs.mseq(5, seed=1), programs.gold(5, 0b10010, 0b11110, 3, 7)], periods=4,
                           fmt=records.TAP_FLOAT, paths=[stimulus.random_paths(rng, 2, 20, 40) for _ in range(2)],
                           noise_rms=4.0)
        await self.limit_run(spec, 48)


@pyuvm.test(**watchdog(150_000))
class Limit31FourCodes(LimitTest):
    """N = 31, K = 4, P = 8, raw, m-sequences and Gold codes."""

    async def scenario(self):
        rng = np.random.default_rng(26)
        slots = [programs.mseq(5, seed=1), programs.gold(5, 0b10010, 0b11110, 3, 7), programs.mseq(5, seed=19),
                 programs.gold(5, 0b10010, 0b11110, 21, 4)]
        spec = CaptureSpec(31, slots, periods=8, paths=[stimulus.random_paths(rng, 2, 20, 30) for _ in range(4)],
                           noise_rms=4.0)
        await self.limit_run(spec, 150, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(150_000))
class Limit31Memory(LimitTest):
    """N = 31, K = 4, P = 8, raw, two binary and two ternary code-memory codes, one at the worst word
    alignment and one wrapping past chip 1023."""

    async def scenario(self):
        rng = np.random.default_rng(27)
        slots, values = memory_codes(rng, 31, (47, 200, 513, 1010), (False, True, False, True))
        spec = CaptureSpec(31, slots, periods=8, memory=values,
                           paths=[stimulus.random_paths(rng, 2, 20, 30) for _ in range(4)], noise_rms=4.0)
        await self.limit_run(spec, 150, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(200_000))
class Limit127Memory(LimitTest):
    """N = 127, K = 4, P = 8, raw, two binary and two ternary code-memory codes, one at the worst
    word alignment and one wrapping past chip 1023."""

    async def scenario(self):
        rng = np.random.default_rng(28)
        slots, values = memory_codes(rng, 127, (79, 300, 575, 960), (True, False, True, False))
        spec = CaptureSpec(127, slots, periods=8, memory=values,
                           paths=[stimulus.random_paths(rng, 3, 60, 30) for _ in range(4)], noise_rms=4.0)
        await self.limit_run(spec, 40, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(400_000))
class Limit1023(LimitTest):
    """N = 1023, P = 16, raw: the correlator needs half of every capture."""

    async def scenario(self):
        rng = np.random.default_rng(24)
        spec = CaptureSpec(1023, [programs.mseq(10, seed=0x2A5)], periods=16,
                           paths=[stimulus.random_paths(rng, 4, 300, 40)], noise_rms=4.0)
        await self.limit_run(spec, 3)


@pyuvm.test(**watchdog(400_000))
class Limit1024Memory(LimitTest):
    """N = 1024, P = 16, raw, a ternary code that fills the code memory from a base at the worst word
    alignment."""

    async def scenario(self):
        rng = np.random.default_rng(29)
        slots, values = memory_codes(rng, 1024, (15,), (True,))
        spec = CaptureSpec(1024, slots, periods=16, memory=values, paths=[stimulus.random_paths(rng, 4, 300, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 3, b_latency=B_LATENCY_FULL)
