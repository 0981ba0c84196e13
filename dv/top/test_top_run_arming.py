"""Runs that end before their run-start beat reaches the chip numberer, and a counted run that gets a dropped
capture back."""

import numpy as np
import pyuvm

import programs
import records
import registers as reg
import stimulus
from env import Run, TestFailure, watchdog
from stimulus import Stream
from test_top_capture import CaptureSpec, CaptureTest

SINGLE_RUNS = 4
SINGLE_RUNS_APART = 3000
SINGLE_BEATS = 400
# A command this soon after the run start lands before the run-start beat has passed the chain
EARLY_END_CYCLES = 16


class RunArmingTest(CaptureTest):
    async def expect_register(self, name, value):
        seen = await self.env.regs.read(name)
        if seen != value:
            raise TestFailure(f"{name} reads {seen}, expected {value}")

    async def run_ended_early(self, spec, command, mode=0):
        """START a continuous run with samples flowing and send `command` right behind it, before the
        run-start beat can reach the numberer, or in tracking mode once the run has sat in ACQUIRE long
        enough for the beat to arrive. Then wait for IDLE."""
        env = self.env
        await env.regs.write("IRQ_STATUS", 0x7FF)
        await env.regs.write("RUN_CONTROL", reg.RUN_CONTINUOUS)
        starts = []

        def watch(cycle, reset):
            if not reset and int(env.dut.control_ingress_run_start.value):
                starts.append(cycle)
        env.ticker.handlers.append(watch)
        words = spec.words(400)
        env.converter.play(Stream(words, np.ones(words.size, dtype=bool), env.ticker.cycle + 2))
        await env.regs.control(reg.START)
        if mode:
            await env.regs.wait_state(reg.STATE_ACQUIRE, limit=200, poll=1)
            await env.ticker.wait(120)
        await env.regs.control(command)
        accepted = env.ticker.cycle
        await env.regs.wait_state(reg.STATE_IDLE, limit=2000)
        env.ticker.handlers.remove(watch)
        if len(starts) != 1:
            raise TestFailure(f"run starts in cycles {starts}, expected one")
        early = accepted - starts[0]
        if (mode and early < 100) or (not mode and early > EARLY_END_CYCLES):
            raise TestFailure(f"command accepted {early} cycles after the run start, the case was not reached")
        if not await env.regs.read("IRQ_STATUS") & reg.IRQ_RUN_DONE:
            raise TestFailure("no RUN_DONE after the early end")
        await env.ticker.wait(500)
        env.converter.play(None)
        await self.expect_register("CAPTURES_STARTED", env.sequence)

    async def single_runs(self, spec):
        """Single runs STARTed while samples flow, as from a real converter, so that chips of the last
        run reach the numberer with capture enable high before the new run-start beat does. Each run
        starts on a beat the block chooses, which its record gives."""
        env = self.env
        await env.regs.write("RUN_CONTROL", reg.RUN_SINGLE)
        for _ in range(SINGLE_RUNS):
            words = spec.words(SINGLE_BEATS)
            stream = Stream(words, np.ones(words.size, dtype=bool), env.ticker.cycle + 2)
            env.converter.play(stream)
            await env.ticker.wait(100)
            config = env.committed_config()
            earliest = env.ticker.cycle
            run = Run(stream, None, config.run, config, env.sequence, 1, env.slot_kinds(config),
                      earliest=earliest, latest=earliest + 100)
            run.back_to_back = False
            env.scoreboard.add_run(run)
            env.sequence += 1
            await env.regs.control(reg.START)
            await env.wait_records([run.sequence_start], 6000)
            await env.regs.wait_state(reg.STATE_IDLE, limit=2000)
            env.converter.play(None)
            await env.ticker.wait(SINGLE_RUNS_APART)
        await env.settle()
        if env.scoreboard.errors:
            raise TestFailure(env.scoreboard.errors[0])
        await self.expect_register("CAPTURES_STARTED", env.sequence)
        await self.expect_register("RECORDS_PUBLISHED", env.sequence)
        await self.expect_register("CAPTURES_DROPPED", 0)


@pyuvm.test(**watchdog(120_000))
class EarlyEndLeavesNoArming(RunArmingTest):
    """STOP or ABORT a shared-reference run a few cycles after it enters RUN, or STOP a tracking run in
    ACQUIRE. Every single run after each of them gives its record."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(41)
        spec = CaptureSpec(31, [programs.mseq(5, seed=3), programs.mseq(5, seed=11)], periods=4,
                           paths=[stimulus.random_paths(rng, 2, 20, 40), stimulus.random_paths(rng, 1, 20, 30)])
        await self.setup_ring(records.RAW, 31, 2)
        await env.program(spec.registers())

        # A single run on a beat the testbench chooses fixes the timestamps
        run = await env.start_run(spec.stream_factory(1), kind=reg.RUN_SINGLE)
        await env.wait_records([run.sequence_start], 6000)
        await env.regs.wait_state(reg.STATE_IDLE, limit=2000)
        for command in (reg.STOP, reg.ABORT):
            await self.run_ended_early(spec, command)
            await self.single_runs(spec)

        # Tracking run stopped in ACQUIRE, then shared-reference single runs again
        tracking = dict(spec.registers())
        tracking[reg.offset("MODE")] = 1
        tracking[reg.offset("BIN_OFFSET")] = 4
        await env.program(tracking)
        await self.run_ended_early(spec, reg.STOP, mode=1)
        await env.program(spec.registers())
        await self.single_runs(spec)


@pyuvm.test(**watchdog(120_000))
class CountedRunTakesDropBack(RunArmingTest):
    """A counted run of three at N = 31, K = 4 and P = 2, below the gap-free limit, loses captures for
    want of a clean buffer. Each drop is given back after capture enable fell at the count, and the run
    still ends with three records and RUN_DONE."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(43)
        slots = [programs.mseq(5, seed=seed) for seed in (1, 5, 9, 17)]
        spec = CaptureSpec(31, slots, periods=2, paths=[stimulus.random_paths(rng, 2, 20, 40)])
        await self.setup_ring(records.RAW, 31, 4)
        env.scoreboard.gap_policy = "drop"
        await env.program(spec.registers())
        await env.regs.write("IRQ_STATUS", 0x7FF)
        run = await env.start_run(spec.stream_factory(24), kind=reg.RUN_COUNTED, count=3, captures=24)
        status = await env.regs.wait_state(reg.STATE_IDLE, limit=20_000, poll=16)
        started = await env.regs.read("CAPTURES_STARTED")
        dropped = await env.regs.read("CAPTURES_DROPPED")
        for sequence in range(started, run.sequence_start + run.count):
            env.scoreboard.expected.pop(sequence, None)
        run.count = started - run.sequence_start
        env.sequence = started
        await env.settle()
        if not dropped:
            raise TestFailure("no capture was dropped, so the test did not reach its case")
        if started != 3 + dropped:
            raise TestFailure(f"CAPTURES_STARTED {started} with {dropped} dropped in a counted run of 3")
        await self.expect_register("RECORDS_PUBLISHED", 3)
        if len(env.scoreboard.received) != 3:
            raise TestFailure(f"records {sorted(env.scoreboard.received)}, expected three")
        if not await env.regs.read("IRQ_STATUS") & reg.IRQ_RUN_DONE:
            raise TestFailure(f"no RUN_DONE at the end of the counted run (STATUS {status:#x})")
