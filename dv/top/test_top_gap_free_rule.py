"""Gap-free capture at P_min with the bus at the edges of the specification's rule."""

import math

import numpy as np
import pyuvm

import programs
import records
import stimulus
from env import TestFailure, watchdog
from test_top_capture import CaptureSpec
from test_top_limit import LimitTest, WindowPattern, memory_codes


class LowHighPattern(WindowPattern):
    """wready low for `low` cycles and high for `high`, over and over, from a random phase."""

    def __init__(self, rng, low, high):
        self.low = low
        self.high = high
        self.block = low + high
        self.quota = high
        # A window whose ready stretch begins `low` cycles after the drawn phase
        self.phase = (rng.randrange(low + high) - low) % self.block
        self.stalled_until = -1


class RuleTest(LimitTest):
    """A continuous run at P_min with W ready in exactly ceil(256 f) cycles of every 256 and every
    B handshake a fixed number of cycles after its burst's last W beat. No capture may be dropped
    and every record must match the model."""

    ring_slots = 100

    async def rule_run(self, spec, captures, low, b_cycles):
        env = self.env
        codes = len(spec.slots)
        beats = records.record_size(spec.fmt, spec.length, codes) // records.BEAT
        span = spec.periods * spec.length // 2
        if spec.periods != 2 * codes * math.ceil(spec.length / 128):
            raise TestFailure(f"P = {spec.periods} is not the limit")
        high = math.ceil(256 * beats / span)
        if low + high != 256:
            raise TestFailure(f"a pattern of {low} low and {high} high is not one 256-cycle window")

        memory = env.memory.model
        memory.w_ready = LowHighPattern(env.rng, low, high)
        # The memory answers B one cycle after it marks a burst eligible
        memory.b_ready_latency = (b_cycles - 1, b_cycles - 1)
        memory.reorder = False
        env.scoreboard.toa_refusal = "limit"
        self.logger.info(f"N={spec.length} K={codes} P={spec.periods}: {beats} beats in {span} cycles, W low {low} "
                         f"and high {high} cycles, B {b_cycles} cycles after the last W beat")

        received = await self.continuous_at_limit(spec, captures, poll_cycles=8)
        self.logger.info(f"{len(received)} consecutive records, none dropped; memory {memory.backpressure}")


@pyuvm.test(**watchdog(200_000))
class RuleRawFifteenFourCodes(RuleTest):
    """N = 15, K = 4, raw, P = 8: 42 beats in 60 cycles, W low 76 and high 180, B after 64 cycles.
    Slots 0 to 2 hold code-memory codes and slot 3 an m-sequence."""

    async def scenario(self):
        rng = np.random.default_rng(41)
        slots, values = memory_codes(rng, 15, (40, 300, 700), (False, True, False))
        slots.append(programs.mseq(4, seed=5))
        spec = CaptureSpec(15, slots, periods=8, memory=values,
                           paths=[stimulus.random_paths(rng, 2, 10, 30) for _ in range(4)], noise_rms=4.0)
        await self.rule_run(spec, 400, low=76, b_cycles=64)


@pyuvm.test(**watchdog(200_000))
class RuleBlockFloatSixteen(RuleTest):
    """N = 16, K = 1, block float, P = 2: 7 beats in 16 cycles, W low 144 and high 112, B after 4
    cycles."""

    seed = 42
    b_cycles = 4

    async def scenario(self):
        rng = np.random.default_rng(self.seed)
        slots, values = memory_codes(rng, 16, (100,), (True,))
        spec = CaptureSpec(16, slots, periods=2, fmt=records.BLOCK_FLOAT, memory=values,
                           paths=[stimulus.random_paths(rng, 2, 8, 30)], noise_rms=4.0)
        await self.rule_run(spec, 375, low=144, b_cycles=self.b_cycles)


@pyuvm.test(**watchdog(200_000))
class RuleBlockFloatSixteenSlowB(RuleBlockFloatSixteen):
    """The same as RuleBlockFloatSixteen with every B response 64 cycles after the last W beat."""

    seed = 43
    b_cycles = 64
