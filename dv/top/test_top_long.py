"""Full-scale input for 65,536 periods: no bin or tap overflows, the record is still bit-exact."""

import numpy as np
import pyuvm

import programs
import records
import registers as reg
import stimulus
from env import TestFailure, watchdog
from stimulus import Stream
from test_top_capture import CaptureSpec, CaptureTest

PERIODS = 65536
LENGTH = 15
QUARTER_TURN_HALF = 1 << 29


@pyuvm.test(**watchdog(520_000))
class FullScale65536(CaptureTest):
    """N = 15, P = 65,536, K = 4 with floor removal, every sample at the converter's limits.

    A programmed carrier phase of 45 degrees turns each full-scale chip to about 720 on one
    rail, which the derotator's clamp must hold at 511, so the Q bins reach 511 x 65,536,
    just inside 26 bits.
    """

    async def scenario(self):
        env = self.env
        slots = [programs.mseq(4, seed=seed) for seed in (1, 2, 4, 8)]
        spec = CaptureSpec(LENGTH, slots, periods=PERIODS, floor=0b0011)
        registers = spec.registers()
        registers[reg.offset("CARRIER_PHASE")] = QUARTER_TURN_HALF
        code = spec.codes()[0]
        await self.setup_ring(records.RAW, LENGTH, 4, slots=8)
        env.ring.poll_cycles = 4000
        await env.program(registers)
        beats = PERIODS * LENGTH // 2 + 64

        def factory(origin):
            words = stimulus.full_scale_words(code, beats)
            return Stream(words, np.ones(words.size, dtype=bool), origin)

        run = await env.start_run(factory, kind=reg.RUN_SINGLE)
        await env.wait_records([run.sequence_start], beats + 20_000, poll=4000)
        await env.regs.wait_state(reg.STATE_IDLE, limit=4000)
        await env.settle()

        capture = run.captures[0]
        largest = max(int(np.abs(rail).max()) for rail in capture.bins)
        if largest != 511 * PERIODS:
            raise TestFailure(f"largest bin {largest}: the stimulus did not reach 511 x {PERIODS}")
        header = env.scoreboard.received[run.sequence_start].header
        if header.periods != PERIODS:
            raise TestFailure(f"record says {header.periods} periods")
