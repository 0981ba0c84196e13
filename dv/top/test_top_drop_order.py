"""Dropped captures counted in the right record while the elastic buffer slips."""

import numpy as np
import pyuvm
from tbs_model.channel import SAMPLES_PER_BEAT, pack_words

import programs
import registers as reg
from env import TestFailure, watchdog
from track_env import TrackingTest

LENGTH = 19
PERIODS = 2
RECORDS = 60
# 1.5 samples a chip, so the numberer makes 2.67 chips a cycle against the two the accumulator
# takes, and the elastic buffer fills and slips
STEP_HI, STEP_LO = 1, 1 << 31


@pyuvm.test(**watchdog(60_000))
class DropOrderWhileSlipping(TrackingTest):
    """Shared reference, N = 19, K = 1, raw, P = 2, TIMING_STEP 1.5 and constant converter data, a
    continuous run. No bus carries a raw record at N = 19 every 14 cycles, so captures are dropped,
    and with the elastic buffer full the accumulator learns of a capture only after the next one has
    started at the numberer. The sequence numbers that lie between two published records must be
    exactly the captures that the later record counts as dropped or discarded, and the registers
    must count every capture that gave no record."""

    ring_slots = 128

    async def scenario(self):
        env = self.env
        regs = env.regs
        values = programs.capture_registers(LENGTH, [programs.mseq(5, seed=3)], PERIODS)
        values[reg.offset("TIMING_STEP_HI")] = STEP_HI
        values[reg.offset("TIMING_STEP_LO")] = STEP_LO
        await self.setup_ring(LENGTH, 1)
        await env.program(values)
        if await regs.status() & reg.COMMIT_ERROR:
            raise TestFailure("the shared-reference set with TIMING_STEP 1.5 was refused")

        beats = 40 * RECORDS * LENGTH
        samples = np.full(SAMPLES_PER_BEAT * beats, 40 - 25j)
        self.play(pack_words(samples))
        await self.start(reg.RUN_CONTINUOUS)
        received = await self.wait_records(RECORDS, 200_000)
        await regs.control(reg.STOP)
        await regs.wait_state(reg.STATE_IDLE, limit=20_000)
        await env.settle()

        received = [env.collector.received[sequence] for sequence in env.collector.order]
        started = await regs.read("CAPTURES_STARTED")
        dropped = await regs.read("CAPTURES_DROPPED")
        discarded = await regs.read("RECORDS_DISCARDED")
        slips = await regs.read("SLIP_TOTAL")
        self.logger.info(f"{len(received)} records of {started} captures, {dropped} dropped, {discarded} "
                         f"discarded, {slips} slips")
        if not slips:
            raise TestFailure("the elastic buffer never slipped, so the test did not reach its case")
        if not dropped:
            raise TestFailure("no capture was dropped, so the test did not reach its case")

        problems = []
        previous = -1
        for record in received:
            header = record.header
            between = header.sequence - previous - 1
            if header.dropped + header.discarded != between:
                problems.append(f"record {header.sequence} follows record {previous} and counts {header.dropped} "
                                f"dropped and {header.discarded} discarded")
            previous = header.sequence
        if problems:
            raise TestFailure(f"{len(problems)} records miscount the captures before them: " + "; ".join(problems[:6]))
        if dropped + discarded != started - len(received):
            raise TestFailure(f"{started} captures gave {len(received)} records, but CAPTURES_DROPPED is {dropped} "
                              f"and RECORDS_DISCARDED {discarded}")
