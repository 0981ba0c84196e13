"""Float formats at the code lengths and code counts the other capture tests leave out."""

import numpy as np
import pyuvm

import programs
import records
import stimulus
from env import TestFailure, watchdog
from test_top_capture import CaptureSpec, CaptureTest


@pyuvm.test(**watchdog(250_000))
class FloatFormatSweep(CaptureTest):
    """Per-tap float at N = 300, 1023 and 1024, block float at N = 300 and 1023 and with K = 3.

    Every record must match the model bit for bit and decode to within half a mantissa ulp.
    """

    async def scenario(self):
        rng = np.random.default_rng(18)
        memory = programs.code_memory_registers(programs.ternary_code(rng, 1024, zeros=0.1), base=0)
        gold5 = programs.gold(5, 0b10010, 0b11110, seed_a=3, seed_b=7)
        specs = [
            CaptureSpec(300, [programs.mseq(9, seed=33)], periods=2, fmt=records.TAP_FLOAT,
                        paths=[stimulus.random_paths(rng, 3, 120, 40)]),
            CaptureSpec(300, [programs.mseq(9, seed=71)], periods=3, fmt=records.BLOCK_FLOAT,
                        paths=[stimulus.random_paths(rng, 3, 120, 40)]),
            CaptureSpec(1023, [programs.mseq(10, seed=0x0A5)], periods=1, fmt=records.TAP_FLOAT,
                        paths=[stimulus.random_paths(rng, 4, 300, 40)]),
            CaptureSpec(1023, [programs.mseq(10, seed=0x1C3)], periods=1, fmt=records.BLOCK_FLOAT,
                        paths=[stimulus.random_paths(rng, 4, 300, 40)]),
            CaptureSpec(1024, [programs.memory(0)], periods=1, fmt=records.TAP_FLOAT, memory=memory,
                        paths=[stimulus.random_paths(rng, 3, 300, 40)]),
            CaptureSpec(31, [programs.mseq(5, seed=9), gold5, programs.mseq(5, seed=21)], periods=6,
                        fmt=records.BLOCK_FLOAT, paths=[stimulus.random_paths(rng, 2, 20, 30) for _ in range(3)]),
        ]
        await self.run_specs(specs)
        if self.env.scoreboard.float_checks == 0:
            raise TestFailure("no float tap was decoded")
