"""Register reset values, access rules, commit checks and the interrupt, as the specification states them."""

import random

import pyuvm

import programs
import records
import registers as reg
from env import TestFailure, TopTest, watchdog
from registers import DECERR, OKAY, REGISTERS, SLVERR
from test_top_capture import CaptureSpec, CaptureTest

# Registers that move on their own or hold a result of the run
LIVE = {"TIME_LO", "TIME_HI", "STATUS"}
UNMAPPED = [0x04C, 0x068, 0x0FC, 0x13C, 0x1A8, 0x1AC, 0x1E4, 0x1FC, 0x240, 0x2FC, 0x318, 0x400, 0x0FFC, 0x1100, 0x2000,
            0xFFFC]


class RegisterTest(TopTest):
    async def bring_up_without_waiting(self):
        """Clock and reset only, so the first reads fall inside the buffer clear."""
        env = self.env
        await env.bring_up_reset_only()

    def errors(self):
        if not hasattr(self, "_errors"):
            self._errors = []
        return self._errors

    def expect(self, condition, message):
        if not condition:
            self.errors().append(message)
            self.logger.error(message)

    def finish(self):
        if self.errors():
            raise TestFailure(f"{len(self.errors())} register errors, first: {self.errors()[0]}")


@pyuvm.test(**watchdog(20_000))
class ResetValues(RegisterTest):
    """Every register reads its reset value; STATUS shows CLEAR, then READY and IDLE after the clear."""

    async def run_phase(self):
        self.raise_objection()
        try:
            env = self.env
            await env.bring_up_reset_only()
            status = await env.regs.read("STATUS")
            released = env.ticker.cycle - env.release_cycle
            self.expect(status == 0, f"STATUS {status:#x} {released} cycles after reset, expected 0 (CLEAR)")
            for register in REGISTERS.values():
                if register.name in LIVE:
                    continue
                value = await env.regs.read(register.offset)
                self.expect(value == register.reset,
                            f"{register.name} ({register.offset:#05x}) resets to {value:#x}, expected {register.reset:#x}")
            high = await env.regs.read("TIME_HI")
            self.expect(high == 0, f"TIME_HI {high:#x} shortly after reset")
            status = await env.wait_ready()
            self.expect(status == reg.READY | (reg.STATE_IDLE << 12),
                        f"STATUS {status:#x} after the clear, expected READY and IDLE")
            self.expect(env.ticker.cycle - env.release_cycle >= 512,
                        f"READY {env.ticker.cycle - env.release_cycle} cycles after reset, before a 512-cycle clear")
            self.expect(not int(env.dut.irq.value), "irq high after reset")
            self.finish()
        finally:
            env.export_coverage()
            self.drop_objection()


@pyuvm.test(**watchdog(40_000))
class AccessRules(RegisterTest):
    """RW masks, RO and WO behaviour, W1C, DECERR outside the map, shadow read-back, TIME and the code memory."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        rng = random.Random(51)

        # RW: only the defined bits stick. Run-affecting and immediate-action registers are restored
        for register in REGISTERS.values():
            if register.access != "RW" or register.name.startswith("CODE_MEM"):
                continue
            for pattern in (0xFFFFFFFF, 0, rng.getrandbits(32)):
                await regs.write(register.offset, pattern)
                value = await regs.read(register.offset)
                self.expect(value == pattern & register.mask,
                            f"{register.name} wrote {pattern:#x}, reads {value:#x}, expected {pattern & register.mask:#x}")
            await regs.write(register.offset, register.reset)
        irq = int(env.dut.irq.value)
        self.expect(not irq, "irq high with IRQ_ENABLE back at 0")

        # RO: a write changes nothing (its response is not specified, but it must not be DECERR)
        for register in REGISTERS.values():
            if register.access != "RO" or register.name in LIVE:
                continue
            before = await regs.read(register.offset)
            code = await regs.write(register.offset, ~before & 0xFFFFFFFF, expect=None)
            after = await regs.read(register.offset)
            self.expect(code in (OKAY, SLVERR), f"write to read-only {register.name} answered {code}")
            self.expect(after == before, f"read-only {register.name} changed from {before:#x} to {after:#x}")

        # CTRL is write-only and reads as 0; unused CTRL bits do nothing
        value = await regs.read("CTRL")
        self.expect(value == 0, f"CTRL reads {value:#x}")
        await regs.write("CTRL", 0xFFFFFF80)
        status = await regs.status()
        self.expect(reg.status_state(status) == reg.STATE_IDLE, f"unused CTRL bits changed the state ({status:#x})")

        # Outside the map: DECERR for reads and writes
        for address in UNMAPPED:
            await regs.read(address, expect=DECERR)
            await regs.write(address, 0x1234_5678, expect=DECERR)

        # Shadowed configuration reads back the shadow before any commit
        await regs.write("PERIODS", 77)
        await regs.write("CODE_LENGTH", 99)
        self.expect(await regs.read("PERIODS") == 77, "PERIODS does not read back its shadow value")
        self.expect(await regs.read("CODE_LENGTH") == 99, "CODE_LENGTH does not read back its shadow value")

        # The code memory window holds what was written
        words = {0x1000 + 4 * word: rng.getrandbits(32) for word in range(64)}
        await regs.write_all(words)
        for address, value in words.items():
            seen = await regs.read(address)
            self.expect(seen == value, f"CODE_MEM word {(address - 0x1000) // 4} reads {seen:#x}, wrote {value:#x}")

        # TIME counts 128 a cycle
        first = await regs.read("TIME_LO")
        first_cycle = env.ticker.cycle
        await env.ticker.wait(100)
        second = await regs.read("TIME_LO")
        elapsed = (second - first) // 128
        self.expect(abs(elapsed - (env.ticker.cycle - first_cycle)) <= 2 and (second - first) % 128 == 0,
                    f"TIME_LO moved {second - first} counts in {env.ticker.cycle - first_cycle} cycles")
        self.expect(await regs.read("TIME_HI") == 0, "TIME_HI not 0 this early")
        self.finish()


@pyuvm.test(**watchdog(40_000))
class InterruptAndW1C(RegisterTest):
    """IRQ_STATUS bits are set by their event and cleared by writing 1; irq follows STATUS and ENABLE."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        await regs.write("CODE_LENGTH", 14)
        await regs.commit(accepted=False)
        status = await regs.read("IRQ_STATUS")
        self.expect(status & reg.IRQ_COMMIT_ERROR, f"IRQ_STATUS {status:#x} after a refused commit")
        self.expect(not int(env.dut.irq.value), "irq high with every enable off")
        await regs.write("IRQ_ENABLE", reg.IRQ_COMMIT_ERROR)
        await env.ticker.wait(2)
        self.expect(int(env.dut.irq.value) == 1, "irq low with COMMIT_ERROR set and enabled")
        await regs.write("IRQ_STATUS", 0)
        self.expect(await regs.read("IRQ_STATUS") & reg.IRQ_COMMIT_ERROR, "writing 0 cleared a W1C bit")
        await regs.write("IRQ_STATUS", ~reg.IRQ_COMMIT_ERROR & 0x3FF)
        self.expect(await regs.read("IRQ_STATUS") & reg.IRQ_COMMIT_ERROR, "writing 1 to other bits cleared COMMIT_ERROR")
        await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
        self.expect(not await regs.read("IRQ_STATUS") & reg.IRQ_COMMIT_ERROR, "writing 1 did not clear COMMIT_ERROR")
        await env.ticker.wait(2)
        self.expect(not int(env.dut.irq.value), "irq still high after the clear")

        # Every enable on, no status: irq stays low
        await regs.write("IRQ_ENABLE", 0x3FF)
        await env.ticker.wait(2)
        status = await regs.read("IRQ_STATUS")
        self.expect(bool(int(env.dut.irq.value)) == bool(status & 0x3FF),
                    f"irq {int(env.dut.irq.value)} with IRQ_STATUS {status:#x} and every enable on")
        self.finish()


@pyuvm.test(**watchdog(60_000))
class CommitChecks(CaptureTest):
    """A commit that fails a check is refused whole: the next capture still runs the set committed before."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        good = CaptureSpec(31, [programs.mseq(5, seed=3)], periods=2)
        await self.setup_ring(records.RAW, 31, 1, slots=16)
        await env.program(good.registers())
        committed = dict(regs.committed)
        status = await regs.status()
        if not status & reg.COMMIT_PENDING:
            raise TestFailure("STATUS.COMMIT_PENDING not set after a commit while idle")

        bad = [
            ("N = 14", {"CODE_LENGTH": 14}),
            ("N = 1025", {"CODE_LENGTH": 1025}),
            ("K = 0", {"CODE_COUNT": 0}),
            ("K = 5", {"CODE_COUNT": 5}),
            ("P = 0", {"PERIODS": 0}),
            ("P = 65537", {"PERIODS": 65537}),
            ("format 3", {"FORMAT": 3}),
            ("slot 1 unused with K = 2", {"CODE_COUNT": 2}),
            ("degree 3", {"SLOT0_LFSR_A": programs.Lfsr(3, 0b110, 1).register()}),
            ("degree 11", {"SLOT0_LFSR_A": (11 << 24) | (1 << 10) | 0x201}),
            ("record above the stride in force", {"CODE_COUNT": 2, **{
                name: value for name, value in zip(("SLOT1_KIND", "SLOT1_LFSR_A"),
                                                   (0, programs.mseq(5, seed=9).lfsr_a.register()))}}),
        ]
        errors = []
        for label, values in bad:
            await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
            await regs.write_all(values)
            await regs.commit(accepted=False)
            status = await regs.status()
            irq = await regs.read("IRQ_STATUS")
            if not status & reg.COMMIT_ERROR or not irq & reg.IRQ_COMMIT_ERROR:
                errors.append(f"{label}: commit not refused (STATUS {status:#x}, IRQ_STATUS {irq:#x})")
            for name in values:
                offset = reg.offset(name)
                await regs.write(offset, committed.get(offset, REGISTERS[name].reset))

        # A new stride takes effect only at RING_INIT, which refuses one below the committed record
        await regs.write("RING_STRIDE", 16 * 4)
        code = await regs.control(reg.RING_INIT, expect=None)
        if code != SLVERR:
            errors.append(f"RING_INIT with a 64-byte stride under a 336-byte record answered {code}, not SLVERR")
            await regs.write("RING_STRIDE", env.ring.stride)
            await regs.control(reg.RING_INIT)
        await regs.write("RING_STRIDE", env.ring.stride)

        # The capture must use the good set, committed before the refusals
        regs.shadow = dict(committed)
        regs.committed = dict(committed)
        run = await env.start_run(good.stream_factory(), kind=reg.RUN_SINGLE)
        await env.wait_records([run.sequence_start], 8000)
        await regs.wait_state(reg.STATE_IDLE, limit=4000)
        status = await regs.status()
        if status & reg.COMMIT_PENDING:
            errors.append("STATUS.COMMIT_PENDING still set after a capture took the committed set")
        await env.settle()
        if errors:
            raise TestFailure("; ".join(errors))


@pyuvm.test(**watchdog(40_000))
class CtrlBitPriorities(CaptureTest):
    """Several CTRL bits in one write: COMMIT before START, ABORT or STOP cancel START, DISARM wins over ARM."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        await self.setup_ring(records.RAW, 63, 1, slots=8)
        old = CaptureSpec(31, [programs.mseq(5, seed=3)], periods=2)
        await env.program(old.registers())

        errors = []
        for bits, label in ((reg.ABORT | reg.START, "ABORT"), (reg.STOP | reg.START, "STOP")):
            await regs.write("RUN_CONTROL", reg.RUN_SINGLE)
            await regs.control(bits)
            await env.ticker.wait(40)
            status = await regs.status()
            if reg.status_state(status) != reg.STATE_IDLE:
                errors.append(f"{label} with START in one write left state {reg.status_state(status)}")
        started = await regs.read("CAPTURES_STARTED")
        if started:
            errors.append(f"{started} captures started by writes that cancel their START")

        await regs.control(reg.ARM | reg.DISARM)
        if await regs.status() & reg.ARMED:
            errors.append("ARM and DISARM in one write left the block armed")
        await regs.control(reg.ARM)
        if not await regs.status() & reg.ARMED:
            errors.append("ARM alone did not arm")
        await regs.control(reg.DISARM)
        if await regs.status() & reg.ARMED:
            errors.append("DISARM did not disarm")

        # COMMIT and START together: the capture runs the new set
        new = CaptureSpec(63, [programs.mseq(6, seed=11)], periods=3, fmt=records.TAP_FLOAT)
        await regs.write_all(new.registers())
        run = await env.start_run(new.stream_factory(), kind=reg.RUN_SINGLE, control=reg.COMMIT | reg.START)
        await env.wait_records([run.sequence_start], 8000)
        await regs.wait_state(reg.STATE_IDLE, limit=4000)
        await env.settle()
        header = env.scoreboard.received[run.sequence_start].header
        if header.length != 63:
            errors.append(f"COMMIT with START captured N = {header.length}, the set before the commit")
        if errors:
            raise TestFailure("; ".join(errors))


@pyuvm.test(**watchdog(60_000))
class TrackingCommitChecks(CaptureTest):
    """In tracking mode a commit needs TIMING_STEP = 2.0 and BIN_OFFSET < N. Shared-reference mode
    takes the same values, and a refused commit leaves the set committed before."""

    async def commit_outcome(self, values, accepted):
        """Write values into the shadow set and commit; returns the problems seen."""
        regs = self.env.regs
        await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
        await regs.write_all(values)
        await regs.commit(accepted=accepted)
        status = await regs.status()
        irq = await regs.read("IRQ_STATUS")
        refused = bool(status & reg.COMMIT_ERROR) and bool(irq & reg.IRQ_COMMIT_ERROR)
        if accepted and irq & reg.IRQ_COMMIT_ERROR:
            return [f"commit refused (STATUS {status:#x}, IRQ_STATUS {irq:#x})"]
        if not accepted and not refused:
            return [f"commit not refused (STATUS {status:#x}, IRQ_STATUS {irq:#x})"]
        return []

    async def scenario(self):
        env = self.env
        regs = env.regs
        errors = []
        good = CaptureSpec(31, [programs.mseq(5, seed=3)], periods=2)
        await self.setup_ring(records.RAW, 63, 1, slots=16)
        await env.program(good.registers())
        committed = dict(regs.committed)

        # Tracking commits that break the step or the bin offset, each with a larger N and P so
        # that an accepted set would show in the record
        tracking = {"MODE": 1, "CODE_LENGTH": 63, "PERIODS": 4,
                    "SLOT0_LFSR_A": programs.mseq(6, seed=5).lfsr_a.register()}
        bad = [
            ("step 2.0 plus 2^-24", {"TIMING_STEP_LO": 0x100, "TIMING_STEP_HI": 2, "BIN_OFFSET": 0}),
            ("step 3.0", {"TIMING_STEP_LO": 0, "TIMING_STEP_HI": 3, "BIN_OFFSET": 0}),
            ("step 1.999", {"TIMING_STEP_LO": 0xFFBE76C8, "TIMING_STEP_HI": 1, "BIN_OFFSET": 0}),
            ("BIN_OFFSET = N", {"TIMING_STEP_LO": 0, "TIMING_STEP_HI": 2, "BIN_OFFSET": 63}),
            ("BIN_OFFSET = 1023", {"TIMING_STEP_LO": 0, "TIMING_STEP_HI": 2, "BIN_OFFSET": 1023}),
        ]
        for label, values in bad:
            for problem in await self.commit_outcome({**tracking, **values}, accepted=False):
                errors.append(f"tracking, {label}: {problem}")
            for name in {**tracking, **values}:
                offset = reg.offset(name)
                await regs.write(offset, committed.get(offset, REGISTERS[name].reset))
        if errors:
            raise TestFailure("; ".join(errors))

        # The refused sets left the shared-reference set in force
        regs.shadow = dict(committed)
        regs.committed = dict(committed)
        run = await env.start_run(good.stream_factory(), kind=reg.RUN_SINGLE)
        await env.wait_records([run.sequence_start], 8000)
        await regs.wait_state(reg.STATE_IDLE, limit=4000)

        # The same values in shared-reference mode are accepted. A step of 2 + 2^-24 keeps mu at
        # zero for every chip of the capture, so no chip reaches back before the run start.
        shared = CaptureSpec(63, [programs.mseq(6, seed=5)], periods=4)
        values = shared.registers()
        values.update({reg.offset("TIMING_STEP_LO"): 0x100, reg.offset("BIN_OFFSET"): 100})
        for problem in await self.commit_outcome(values, accepted=True):
            errors.append(f"shared reference, step 2.0 plus 2^-24 and BIN_OFFSET 100: {problem}")
        run = await env.start_run(shared.stream_factory(), kind=reg.RUN_SINGLE)
        await env.wait_records([run.sequence_start], 12000)
        await regs.wait_state(reg.STATE_IDLE, limit=4000)

        # Tracking with the step at 2.0 and the offset at N - 1 is accepted
        values = {**tracking, "TIMING_STEP_LO": 0, "TIMING_STEP_HI": 2, "BIN_OFFSET": 62}
        for problem in await self.commit_outcome(values, accepted=True):
            errors.append(f"tracking, step 2.0 and BIN_OFFSET = N - 1: {problem}")
        await env.settle()
        if errors:
            raise TestFailure("; ".join(errors))
