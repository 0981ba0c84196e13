"""Runs started by the trigger pin."""

import cocotb
import pyuvm

import programs
import registers as reg
import top_coverage
from env import TestFailure, watchdog
from test_top_capture import CaptureSpec, CaptureTest

TIME_PER_CYCLE = 128
# The edge comes this long after ARM, once the run's own register writes are done
EDGE_DELAY_CYCLES = 200
PULSE_CYCLES = 4


@pyuvm.test(**watchdog(60_000))
class TriggeredSingle(CaptureTest):
    """An armed trigger starts a single capture, disarms, and is timestamped; later edges only timestamp.

    The record must match the model, and TRIGGER_TIME must be the time of the cycle in which the
    pin rose, on the time base that the first record fixes.
    """

    async def pulse(self):
        """Raise trigger_in just after a clock edge for a few cycles; returns the cycle it rose in."""
        dut = self.env.dut
        await self.env.ticker.wait(1)
        dut.trigger_in.value = 1
        rose = self.env.ticker.cycle + 1
        await self.env.ticker.wait(PULSE_CYCLES)
        dut.trigger_in.value = 0
        return rose

    async def trigger_time(self):
        low = await self.env.regs.read("TRIGGER_TIME_LO")
        high = await self.env.regs.read("TRIGGER_TIME_HI")
        return high << 32 | low

    async def scenario(self):
        env = self.env
        regs = env.regs
        spec = CaptureSpec(15, [programs.mseq(4)], periods=2, noise_rms=0.0)
        await self.setup_ring_for([spec])
        await env.program(spec.registers())
        problems = []

        # Armed in IDLE: the edge starts the run and clears ARMED
        await regs.write("IRQ_STATUS", 0x3FF)
        await regs.write("RUN_CONTROL", reg.RUN_SINGLE)
        await regs.control(reg.ARM)
        if not await regs.status() & reg.ARMED:
            problems.append("STATUS.ARMED clear after ARM")
        started = {}

        async def fire():
            await env.ticker.wait(EDGE_DELAY_CYCLES)
            started["edge"] = await self.pulse()

        cocotb.start_soon(fire())
        run = await env.start_run(spec.stream_factory(), kind=reg.RUN_SINGLE, control=0)
        top_coverage.sample_run("trigger")
        await env.wait_records([run.sequence_start], 8_000)
        await regs.wait_state(reg.STATE_IDLE, limit=8_000)
        status = await regs.status()
        if status & reg.ARMED:
            problems.append(f"STATUS {status:#x}: still armed after the trigger started a run")
        irq = await regs.read("IRQ_STATUS")
        if not irq & reg.IRQ_TRIGGER:
            problems.append(f"IRQ_STATUS {irq:#x} without TRIGGER")

        # The edge's time, once the first record has fixed the cycle at which TIME reads 0
        time_zero = env.scoreboard.time_zero
        stamp = await self.trigger_time()
        self.logger.info(f"armed edge in cycle {started['edge']}, time zero at cycle {time_zero}, "
                         f"TRIGGER_TIME {stamp} ({stamp / TIME_PER_CYCLE} cycles)")
        if time_zero is None:
            problems.append("no record fixed the time base")
        elif stamp != TIME_PER_CYCLE * (started["edge"] - time_zero):
            problems.append(f"TRIGGER_TIME {stamp:#x}, the pin rose in cycle {started['edge'] - time_zero} "
                            f"of the time base")

        # Not armed: a second edge is timestamped and starts nothing
        await regs.write("IRQ_STATUS", 0x3FF)
        published = await regs.read("RECORDS_PUBLISHED")
        second = await self.pulse()
        await env.ticker.wait(2 * spec.periods * spec.length + 2_000)
        state = reg.status_state(await regs.status())
        if state != reg.STATE_IDLE:
            problems.append(f"state {state} after an edge while not armed")
        if await regs.read("RECORDS_PUBLISHED") != published:
            problems.append("an edge while not armed gave a record")
        irq = await regs.read("IRQ_STATUS")
        if not irq & reg.IRQ_TRIGGER:
            problems.append(f"IRQ_STATUS {irq:#x} without TRIGGER after an edge while not armed")
        stamp = await self.trigger_time()
        if time_zero is not None and stamp != TIME_PER_CYCLE * (second - time_zero):
            problems.append(f"TRIGGER_TIME {stamp:#x} after an unarmed edge in cycle {second - time_zero}")

        await env.settle()
        env.scoreboard.check_received([run.sequence_start])
        if problems:
            raise TestFailure("; ".join(problems))
