"""Corner cases: configuration changes in a run, drops, a full ring, bus errors, aborts, code memory, run kinds."""

import cocotb
import numpy as np
import pyuvm

import programs
import records
import registers as reg
import stimulus
import top_coverage
from env import Run, TestFailure, watchdog
from expected import config_from, with_changes
from tbs_model import code_memory_write_refused
from registers import DECERR, OKAY, SLVERR
from test_top_capture import CaptureSpec, CaptureTest


# Cycles from a beat at the converter port to its chips being numbered, as a bound
CHAIN_CYCLES = 32
RECOVERY_CAPTURES = 8


def capture_start(run, spec, index):
    """TB cycle of capture `index`'s first beat, for a stream with adc_valid always high."""
    return run.start_cycle + (index * spec.periods * spec.length) // 2


def capture_end(run, spec, index):
    return run.start_cycle + ((index + 1) * spec.periods * spec.length - 1) // 2


def correlation_cycles(spec):
    return len(spec.slots) * -(-spec.length // 2) * -(-spec.length // 128)


class CornerTest(CaptureTest):
    async def continuous(self, spec, captures, extra=12, configs=None):
        env = self.env
        await env.program(spec.registers())
        return await env.start_run(spec.stream_factory(captures + extra), kind=reg.RUN_CONTINUOUS,
                                   captures=captures + extra, configs=configs)

    async def stop_continuous(self, run, spec, limit=30_000):
        """STOP a run of constant captures; the capture in progress is the last one, nothing after it."""
        env = self.env
        span = spec.periods * spec.length

        def index_at(cycle):
            return (2 * (cycle - run.start_cycle)) // span

        # The chain between the port and the chip numberer is several cycles deep, so a STOP
        # just after a capture's first beat may still find the previous capture running
        before = env.ticker.cycle
        await env.regs.control(reg.STOP)
        candidates = set(range(index_at(before - CHAIN_CYCLES), index_at(env.ticker.cycle) + 1))
        top_coverage.sample_run("stop")
        await env.regs.wait_state(reg.STATE_IDLE, limit=limit)
        started = await env.regs.read("CAPTURES_STARTED")
        last = started - 1 - run.sequence_start
        if last not in candidates:
            raise TestFailure(f"STOP between cycles {before} and {env.ticker.cycle} (capture {sorted(candidates)}), "
                              f"but CAPTURES_STARTED says capture {last} was the last")
        for sequence in range(started, run.sequence_start + run.count):
            env.scoreboard.expected.pop(sequence, None)
        run.count = last + 1
        env.sequence = started
        return last

    async def stop_and_idle(self, limit=30_000):
        await self.env.regs.control(reg.STOP)
        await self.env.regs.wait_state(reg.STATE_IDLE, limit=limit)

    async def expect_register(self, name, value):
        seen = await self.env.regs.read(name)
        if seen != value:
            raise TestFailure(f"{name} reads {seen}, expected {value}")

    def slot_of(self, burst):
        ring = self.env.ring
        return (burst.address - ring.base) // ring.stride, (burst.address - ring.base) % ring.stride


@pyuvm.test(**watchdog(60_000))
class BackEndChangeMidRun(CornerTest):
    """FORMAT, PERIODS and FLOOR_REMOVAL, then CODE_COUNT, committed mid-capture: the next capture takes them, no gap."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(31)
        spec = CaptureSpec(63, [programs.mseq(6, seed=3)], periods=4, paths=[stimulus.random_paths(rng, 3, 30, 40)])
        registers = spec.registers()
        registers.update(programs.mseq(6, seed=21).registers(1))
        first = config_from(registers)
        second = with_changes(first, fmt=records.TAP_FLOAT, periods=6, floor_removal=1)
        third = with_changes(second, code_count=2)
        change_at = [2, 5]

        def configs(index):
            return first if index <= change_at[0] else second if index <= change_at[1] else third

        await self.setup_ring(records.RAW, 63, 2)
        await env.program(registers)
        run = await env.start_run(spec.stream_factory(24), kind=reg.RUN_CONTINUOUS, captures=12, configs=configs)

        # Mid-capture 2: format, periods and floor removal
        await env.ticker.until(capture_start(run, spec, 2) + 40)
        await env.regs.write_all({"FORMAT": records.TAP_FLOAT, "PERIODS": 6, "FLOOR_REMOVAL": 1})
        await env.regs.commit()
        if env.ticker.cycle >= capture_end(run, spec, 2) - 8:
            raise TestFailure("the commit was too slow to land inside capture 2")
        pending = await env.regs.status()
        top_coverage.sample_config_change("FORMAT")
        top_coverage.sample_config_change("PERIODS")
        top_coverage.sample_config_change("FLOOR_REMOVAL")

        # Mid-capture 5 (6 periods from capture 3 on): the second code
        start_5 = capture_start(run, spec, 3) + 2 * 6 * 63 // 2
        await env.ticker.until(start_5 + 60)
        await env.regs.write("CODE_COUNT", 2)
        await env.regs.commit()
        if env.ticker.cycle >= start_5 + 6 * 63 // 2 - 8:
            raise TestFailure("the commit was too slow to land inside capture 5")
        top_coverage.sample_config_change("CODE_COUNT")

        await env.wait_records(range(run.sequence_start, run.sequence_start + 9), 20_000)
        await self.stop_and_idle()
        await env.settle()
        if not pending & reg.COMMIT_PENDING:
            raise TestFailure("STATUS.COMMIT_PENDING not set between COMMIT and the next capture start")
        await self.expect_register("CAPTURES_DROPPED", 0)


@pyuvm.test(**watchdog(60_000))
class RunLevelChangeRestarts(CornerTest):
    """CODE_LENGTH and the slot committed mid-capture: the run ends after that capture and restarts with N = 31."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(32)
        spec = CaptureSpec(63, [programs.mseq(6, seed=3)], periods=2, paths=[stimulus.random_paths(rng, 3, 30, 40)])
        await self.setup_ring(records.RAW, 63, 1)
        run = await self.continuous(spec, 6, extra=60)
        changed_at = 3

        await env.ticker.until(capture_start(run, spec, changed_at) + 20)
        new_slot = programs.mseq(5, seed=9)
        await env.regs.write("CODE_LENGTH", 31)
        await env.regs.write_all(new_slot.registers(0))
        await env.regs.commit()
        committed = env.ticker.cycle
        if committed >= capture_end(run, spec, changed_at) - 4:
            raise TestFailure("the commit was too slow to land inside capture 3")
        top_coverage.sample_config_change("CODE_LENGTH")
        top_coverage.sample_run("restart")

        # The old run keeps captures 0..3; the new one starts on a beat the block chooses
        run.count = changed_at + 1
        env.scoreboard.expected = {seq: cap for seq, cap in env.scoreboard.expected.items()
                                   if seq < run.sequence_start + run.count}
        env.sequence = run.sequence_start + run.count
        config = env.committed_config()
        restart = Run(run.stream, None, config.run, config, env.sequence, 24, env.slot_kinds(config),
                      earliest=capture_end(run, spec, changed_at) + 1,
                      latest=capture_end(run, spec, changed_at) + 3000)
        env.scoreboard.add_run(restart)
        env.sequence += restart.count
        await env.wait_records(range(run.sequence_start, run.sequence_start + run.count), 10_000)
        await env.wait_records(range(restart.sequence_start, restart.sequence_start + 4), 10_000)
        await self.stop_and_idle()
        await env.settle()
        if env.scoreboard.errors:
            raise TestFailure(env.scoreboard.errors[0])


@pyuvm.test(**watchdog(60_000))
class ReadoutStallDrops(CornerTest):
    """W held low while captures keep completing: whole captures are dropped and counted, no record is torn."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(33)
        spec = CaptureSpec(63, [programs.mseq(6, seed=7)], periods=2, paths=[stimulus.random_paths(rng, 3, 30, 40)])
        await self.setup_ring(records.RAW, 63, 1)
        env.scoreboard.gap_policy = "drop"
        run = await self.continuous(spec, 40, extra=40)
        stall_from = capture_start(run, spec, 4) + 10
        stall_until = stall_from + 1500
        await env.ticker.until(stall_from)
        env.memory.model.w_ready.stall(stall_until)
        await env.ticker.until(stall_until + 200)
        await env.wait_sequence(run.sequence_start + 39, 20_000)
        self.logger.info(f"cycle {env.ticker.cycle}: record {run.sequence_start + 39} seen, stream ends at cycle "
                         f"{run.stream.end}")
        await self.stop_continuous(run, spec)
        await env.settle()

        received = sorted(env.scoreboard.received)
        self.logger.info("published (sequence at cycle, capture end): " + ", ".join(
            f"{sequence} at {env.scoreboard.received[sequence].cycle} "
            f"({capture_start(run, spec, sequence - run.sequence_start + 1)})" for sequence in received))
        missing = sorted(set(range(received[0], received[-1] + 1)) - set(received))
        dropped = await env.regs.read("CAPTURES_DROPPED")
        if not missing:
            raise TestFailure("a 1500-cycle W stall dropped no capture, so the test did not reach its case")
        if dropped != len(missing):
            raise TestFailure(f"CAPTURES_DROPPED {dropped}, but sequences {missing} are missing")
        counted = sum(env.scoreboard.received[sequence].header.dropped for sequence in received)
        if counted != len(missing):
            raise TestFailure(f"headers count {counted} drops, {len(missing)} sequences are missing")
        irq = await env.regs.read("IRQ_STATUS")
        if not irq & reg.IRQ_DROP:
            raise TestFailure("IRQ_STATUS.DROP not set after drops")
        await self.expect_register("RECORDS_DISCARDED", 0)

        # Once W is back and the FIFO and both buffers have drained, P = 2 at N = 63 is gap-free again
        recovered = stall_until + RECOVERY_CAPTURES * spec.periods * spec.length // 2
        late = [sequence for sequence in missing if capture_start(run, spec, sequence - run.sequence_start) > recovered]
        if late:
            raise TestFailure(f"captures {late} dropped after cycle {recovered}, {RECOVERY_CAPTURES} captures after "
                              f"the W stall ended")


@pyuvm.test(**watchdog(60_000))
class RingFullDiscards(CornerTest):
    """Software stops reading: the ring holds RING_COUNT - 1 records, later ones are discarded whole and counted."""

    ring_slots = 4

    async def scenario(self):
        env = self.env
        spec = CaptureSpec(31, [programs.mseq(5, seed=4)], periods=8)
        await self.setup_ring(records.RAW, 31, 1, slots=4)
        env.scoreboard.gap_policy = "discard"
        # STOP follows the first record from 29 on, and with the ring this small most records wait
        # for their first-path answer (up to 1,200 cycles) holding a slot, so several in a row are
        # discarded. The stream must outlast that, or the capture after it never ends and STOP
        # never completes.
        run = await self.continuous(spec, 30, extra=20)
        await env.wait_records([run.sequence_start + 1], 5000)
        env.ring.paused = True
        await env.ticker.wait(12 * 124)
        producer = await env.regs.read("RING_PRODUCER")
        held = (producer - env.ring.consumer) % env.ring.count
        if held != env.ring.count - 1:
            raise TestFailure(f"ring holds {held} records while full, expected {env.ring.count - 1}")
        status = await env.regs.read("IRQ_STATUS")
        if not status & reg.IRQ_DISCARD:
            raise TestFailure("IRQ_STATUS.DISCARD not set with the ring full")
        top_coverage.sample_ring("full")
        env.ring.paused = False
        await env.wait_sequence(run.sequence_start + 29, 20_000)
        await self.stop_continuous(run, spec)
        await env.settle()

        received = sorted(env.scoreboard.received)
        missing = sorted(set(range(received[0], received[-1] + 1)) - set(received))
        discarded = await env.regs.read("RECORDS_DISCARDED")
        counted = sum(env.scoreboard.received[sequence].header.discarded for sequence in received)
        if not missing or discarded != len(missing) or counted != len(missing):
            raise TestFailure(f"missing {missing}, RECORDS_DISCARDED {discarded}, headers count {counted}")
        await self.expect_register("CAPTURES_DROPPED", 0)


class BusErrorTest(CornerTest):
    def classify(self, burst, codes):
        slot, offset = self.slot_of(burst)
        header_bytes = records.BEAT * (2 + codes)
        return slot, offset < header_bytes, offset


@pyuvm.test(**watchdog(60_000))
class PayloadBusErrors(BusErrorTest):
    """SLVERR and DECERR on payload bursts: the record becomes a stub with flag 5, published in its turn.

    In slot 2 the failing burst is the last payload burst, and its response is held until the
    original header has gone out. The first header written to that slot is then answered 300
    cycles late, so a stub written before that answer would be overtaken in memory by the
    original.
    """

    async def scenario(self):
        env = self.env
        memory = env.memory.model
        rng = np.random.default_rng(34)
        spec = CaptureSpec(63, [programs.mseq(6, seed=9)], periods=4, paths=[stimulus.random_paths(rng, 3, 30, 40)])
        size = records.record_size(spec.fmt, spec.length, 1)
        await self.setup_ring(records.RAW, 63, 1)
        memory.reorder = True
        memory.b_ready_latency = (1, 30)
        plan = {2: ("SLVERR", SLVERR, "last"), 5: ("DECERR", DECERR, "last"), 7: ("SLVERR", SLVERR, "first")}
        injected = {}
        held = {}

        def failing(burst):
            slot, header, offset = self.classify(burst, 1)
            if slot not in plan or header:
                return False
            where = plan[slot][2]
            if where == "first":
                return offset == records.BEAT * 3
            return burst.end == env.ring.slot_address(slot) + size

        def respond(burst):
            if not failing(burst):
                return OKAY
            slot = self.slot_of(burst)[0]
            name, code, _ = plan[slot]
            injected[slot] = name
            env.scoreboard.stub_slots[slot] = True
            top_coverage.sample_bus_error(name, "payload")
            return code

        def hold(burst):
            slot, header, offset = self.classify(burst, 1)
            if slot != 2:
                return False
            if header and offset == 0 and "header" not in held:
                held["header"] = burst
                return True
            if failing(burst):
                held["payload"] = burst
                return True
            return False

        memory.respond = respond
        memory.hold = hold
        # The block may wait for the payload's responses before it sends the header, so the
        # failing response is held for the header only up to 300 cycles
        run = await self.continuous(spec, 9)
        while "payload" not in held:
            await env.ticker.wait(8)
        deadline = env.ticker.cycle + 300
        while "header" not in held and env.ticker.cycle < deadline:
            await env.ticker.wait(8)
        self.logger.info("the original header went out " + ("before" if "header" in held else "after")
                         + " the failing payload burst was answered")
        memory.release(lambda burst: burst is held["payload"])
        while "header" not in held:
            await env.ticker.wait(8)
        await env.ticker.wait(300)
        memory.release(lambda burst: burst is held["header"])
        await env.wait_records(range(run.sequence_start, run.sequence_start + 9), 20_000)
        await self.stop_continuous(run, spec)
        await env.settle()
        if set(injected) != set(plan):
            raise TestFailure(f"errors went to slots {sorted(injected)}, expected {sorted(plan)}")
        for slot in plan:
            sequence = run.sequence_start + slot
            if not env.scoreboard.received[sequence].header.stub:
                raise TestFailure(f"record {sequence} met a payload {injected[slot]} but carries no bus-error flag")
        irq = await env.regs.read("IRQ_STATUS")
        if not irq & reg.IRQ_BUS_ERROR:
            raise TestFailure("IRQ_STATUS.BUS_ERROR not set")


class HeaderBusError(BusErrorTest):
    """An error on a header write halts the ring: nothing more is published until RING_INIT."""

    response = SLVERR

    async def scenario(self):
        env = self.env
        memory = env.memory.model
        spec = CaptureSpec(63, [programs.mseq(6, seed=12)], periods=4)
        await self.setup_ring(records.RAW, 63, 1)
        name = {SLVERR: "SLVERR", DECERR: "DECERR"}[self.response]
        failed = []

        def respond(burst):
            slot, header, offset = self.classify(burst, 1)
            if slot == 3 and header and not failed:
                failed.append(burst)
                top_coverage.sample_bus_error(name, "header")
                return self.response
            return OKAY

        memory.respond = respond
        env.scoreboard.gap_policy = "any"
        run = await self.continuous(spec, 10)
        await env.wait_records(range(run.sequence_start, run.sequence_start + 3), 8000)
        while not failed:
            await env.ticker.wait(16)
        await env.ticker.wait(6 * 126)
        status = await env.regs.status()
        irq = await env.regs.read("IRQ_STATUS")
        producer = await env.regs.read("RING_PRODUCER")
        if not status & reg.RING_HALTED or not irq & reg.IRQ_FATAL:
            raise TestFailure(f"after a header {name}: STATUS {status:#x}, IRQ_STATUS {irq:#x}")
        if producer != 3:
            raise TestFailure(f"RING_PRODUCER {producer} after a failed header in slot 3")
        top_coverage.sample_ring("halt")
        await self.stop_and_idle()
        await env.ticker.wait(400)
        started = await env.regs.read("CAPTURES_STARTED")
        discarded = await env.regs.read("RECORDS_DISCARDED")
        later = started - (run.sequence_start + 4)
        if not later <= discarded <= later + 1:
            raise TestFailure(f"{later} records after the failed one, RECORDS_DISCARDED {discarded}")

        # Re-initialize and take one more capture into slot 0
        status = await env.regs.status()
        if status & reg.READOUT_BUSY:
            raise TestFailure("READOUT_BUSY still set long after the run stopped")
        memory.respond = lambda burst: OKAY
        env.sequence = started
        await env.ring.configure(env.ring.base, env.ring.stride, env.ring.count)
        status = await env.regs.status()
        if status & reg.RING_HALTED:
            raise TestFailure("RING_INIT did not clear RING_HALTED")
        env.scoreboard.runs = [r for r in env.scoreboard.runs if r is not run]
        env.scoreboard.last_sequence = None
        env.scoreboard.loose_sequences.add(started)
        single = await self.single(spec)
        record = env.scoreboard.received[single.sequence_start]
        if record.slot != 0:
            raise TestFailure(f"first record after RING_INIT went to slot {record.slot}")
        if not later <= record.header.discarded <= later + 1 or not record.header.flags & records.FLAG_DISCARDED:
            raise TestFailure(f"first record after RING_INIT counts {record.header.discarded} discarded, "
                              f"expected {later} or {later + 1}")


@pyuvm.test(**watchdog(60_000))
class HeaderSlverrHalts(HeaderBusError):
    response = SLVERR


@pyuvm.test(**watchdog(60_000))
class HeaderDecerrHalts(HeaderBusError):
    response = DECERR


@pyuvm.test(**watchdog(60_000))
class RingInitRefusedWhileBusy(CornerTest):
    """RING_INIT with a record in flight gets SLVERR and changes nothing."""

    async def scenario(self):
        env = self.env
        spec = CaptureSpec(63, [programs.mseq(6, seed=2)], periods=4)
        await self.setup_ring(records.RAW, 63, 1)
        # W is held far past the specification's rate, so captures may be dropped meanwhile
        env.scoreboard.gap_policy = "drop"
        run = await self.continuous(spec, 6, extra=20)
        await env.wait_records([run.sequence_start + 1], 5000)
        env.memory.model.w_ready.stall(env.ticker.cycle + 600)
        await env.ticker.until(capture_end(run, spec, 3) + correlation_cycles(spec) + 20)
        status = await env.regs.status()
        if not status & reg.READOUT_BUSY:
            raise TestFailure(f"no record in flight with W stalled (STATUS {status:#x})")
        await env.regs.control(reg.RING_INIT, expect=SLVERR)
        top_coverage.sample_ring("init_refused")
        await env.wait_sequence(run.sequence_start + 8, 10_000)
        await self.stop_continuous(run, spec)
        await env.settle()


class AbortTest(CornerTest):
    """ABORT in the middle of capture 2, then one single capture straight away."""

    phase = "accumulation"

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(35)
        spec = CaptureSpec(255, [programs.mseq(8, seed=5)], periods=4, paths=[stimulus.random_paths(rng, 3, 80, 40)])
        await self.setup_ring(records.RAW, 255, 1)
        env.scoreboard.gap_policy = "skip"
        run = await self.continuous(spec, 3)
        offset = 60 if self.phase == "correlation" else 420
        await env.ticker.until(capture_start(run, spec, 2) + offset)
        status = await env.regs.status()
        correlating = bool(status & reg.CORRELATING)
        if correlating != (self.phase == "correlation"):
            raise TestFailure(f"STATUS.CORRELATING is {int(correlating)} at the {self.phase} abort point, "
                              f"so the test does not reach its case")
        await env.regs.control(reg.ABORT)
        if env.ticker.cycle >= capture_end(run, spec, 2) - 8:
            raise TestFailure("the abort landed too late")
        top_coverage.sample_abort(self.phase)
        await env.regs.wait_state(reg.STATE_IDLE, limit=200)

        # Captures 0 and 1 finish, capture 2 is gone
        run.count = 3
        for sequence in range(run.sequence_start + 3, run.sequence_start + 7):
            env.scoreboard.expected.pop(sequence, None)
        env.sequence = run.sequence_start + 3
        await env.wait_records([run.sequence_start, run.sequence_start + 1], 5000)

        # One capture started as soon as the abort is taken is delivered, not dropped
        single = await self.single(spec)
        await env.settle()
        if run.sequence_start + 2 in env.scoreboard.received:
            raise TestFailure("the aborted capture produced a record")
        record = env.scoreboard.received[single.sequence_start]
        if record.header.dropped or record.header.flags & records.FLAG_DROPPED:
            raise TestFailure("the capture after the abort counts a drop")
        await self.expect_register("CAPTURES_DROPPED", 0)
        await self.expect_register("CAPTURES_STARTED", single.sequence_start + 1)


@pyuvm.test(**watchdog(60_000))
class AbortDuringAccumulation(AbortTest):
    phase = "accumulation"


@pyuvm.test(**watchdog(60_000))
class AbortDuringCorrelation(AbortTest):
    phase = "correlation"


@pyuvm.test(**watchdog(60_000))
class CodeMemoryWrites(CornerTest):
    """Code-memory writes in a run on a memory slot get SLVERR and change nothing, and writes in a run
    whose memory slot lies outside slots 0..K-1 are taken. The responses come from the model's rule."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(36)
        chips = programs.ternary_code(rng, 100)
        memory = programs.code_memory_registers(chips, base=40)
        spec = CaptureSpec(100, [programs.memory(40)], periods=2, memory=memory,
                           paths=[stimulus.random_paths(rng, 3, 40, 40)])
        await self.setup_ring(records.RAW, 100, 1)
        run = await self.continuous(spec, 6)

        # A memory slot is live: refused, and the word keeps its value
        await env.ticker.until(capture_start(run, spec, 2) + 30)
        word = 0x1000 + 4 * 4
        before = await env.regs.read(word)
        committed = env.committed_config()
        if not code_memory_write_refused(committed, committed, run_active=True, armed=False):
            raise TestFailure("the model takes a code-memory write in a run on a memory slot")
        await env.regs.write(word, ~before & 0xFFFFFFFF, expect=SLVERR)
        after = await env.regs.read(word)
        if after != before:
            raise TestFailure(f"refused code-memory write changed the word from {before:#x} to {after:#x}")
        top_coverage.sample_code_memory_write("refused")
        env.regs.shadow[word] = before
        await env.wait_records(range(run.sequence_start, run.sequence_start + 6), 10_000)
        await self.stop_continuous(run, spec)
        await env.settle()

        # Only LFSR slots among 0..K-1 (the memory slot sits in slot 1 with K = 1): taken mid-run
        lfsr = CaptureSpec(100, [programs.mseq(7, seed=3)], periods=2)
        registers = lfsr.registers()
        registers.update(programs.memory(40).registers(1))
        await env.program(registers)
        run = await env.start_run(lfsr.stream_factory(20), kind=reg.RUN_CONTINUOUS, captures=20)
        await env.ticker.until(capture_start(run, lfsr, 2) + 30)
        committed = env.committed_config()
        if code_memory_write_refused(committed, committed, run_active=True, armed=False, live=[committed]):
            raise TestFailure("the model refuses a code-memory write with no memory slot among 0..K-1")
        await env.regs.write(word, 0x5A5A_1234)
        top_coverage.sample_code_memory_write("accepted")
        value = await env.regs.read(word)
        if value != 0x5A5A_1234:
            raise TestFailure(f"accepted code-memory write reads back {value:#x}")
        await env.wait_records(range(run.sequence_start, run.sequence_start + 4), 10_000)
        await self.stop_continuous(run, lfsr)
        await env.settle()


@pyuvm.test(**watchdog(120_000))
class CodeMemoryCountDropped(CornerTest):
    """N = 255, K = 2 with slot 1 a memory code, P = 8. CODE_COUNT = 1 is committed in capture 2, and a
    code-memory write follows while capture 2 still uses slot 1. The response comes from the model's
    rule, and every record must match the model, capture 2's code 1 on the unchanged code."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(43)
        chips = programs.ternary_code(rng, 255)
        memory = programs.code_memory_registers(chips, base=0)
        spec = CaptureSpec(255, [programs.mseq(8, seed=5), programs.memory(0)], periods=8, memory=memory,
                           paths=[stimulus.random_paths(rng, 3, 40, 40) for _ in range(2)])
        registers = spec.registers()
        first = config_from(registers)
        second = with_changes(first, code_count=1)
        change_at = 2

        def configs(index):
            return first if index <= change_at else second

        await self.setup_ring(records.RAW, 255, 2)
        await env.program(registers)
        run = await env.start_run(spec.stream_factory(14), kind=reg.RUN_CONTINUOUS, captures=8, configs=configs)

        # K = 1 committed in capture 2, which keeps K = 2
        await env.ticker.until(capture_start(run, spec, change_at) + 40)
        await env.regs.write("CODE_COUNT", 1)
        await env.regs.commit()
        top_coverage.sample_config_change("CODE_COUNT")

        # Word 5 holds chips 80 to 95 of code 1
        word = 0x1000 + 4 * 5
        before = env.regs.shadow[word]
        refused = code_memory_write_refused(env.committed_config(), second, run_active=True, armed=False,
                                            live=[configs(change_at)])
        self.logger.info(f"code-memory write in capture {change_at} after K = 1 was committed: the model "
                         f"gives {'SLVERR' if refused else 'OKAY'}")
        await env.regs.write(word, ~before & 0xFFFFFFFF, expect=SLVERR if refused else OKAY)
        if env.ticker.cycle >= capture_end(run, spec, change_at):
            raise TestFailure("the write came after capture 2 had ended, so the case was not reached")
        top_coverage.sample_code_memory_write("refused" if refused else "accepted")
        after = await env.regs.read(word)
        if after != (before if refused else ~before & 0xFFFFFFFF):
            raise TestFailure(f"CODE_MEM word 5 reads {after:#x} after a write answered "
                              f"{'SLVERR' if refused else 'OKAY'}")

        # Once the K = 2 captures are through, only slot 0 is in use: the rule takes the write
        await env.wait_records(range(run.sequence_start, run.sequence_start + change_at + 2), 20_000)
        refused = code_memory_write_refused(env.committed_config(), second, run_active=True, armed=False)
        await env.regs.write(word, 0x1234_5678, expect=SLVERR if refused else OKAY)
        top_coverage.sample_code_memory_write("refused" if refused else "accepted")
        await env.wait_records(range(run.sequence_start, run.sequence_start + 6), 20_000)
        await self.stop_continuous(run, spec, limit=40_000)
        await env.settle()


@pyuvm.test(**watchdog(80_000))
class CodeMemoryArmed(CornerTest):
    """ARM with a memory slot committed, then a code rewrite: the writes are refused, the trigger
    starts a run that must match the model on the unchanged code, and writes stay refused in the
    run. After the run, with the trigger spent, the rewrite is taken."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(44)
        chips = programs.ternary_code(rng, 63)
        memory = programs.code_memory_registers(chips, base=100)
        spec = CaptureSpec(63, [programs.memory(100)], periods=64, memory=memory,
                           paths=[stimulus.random_paths(rng, 3, 30, 40)])
        await self.setup_ring(records.RAW, 63, 1)
        await env.program(spec.registers())
        await env.regs.write("RUN_CONTROL", reg.RUN_SINGLE)
        await env.regs.control(reg.ARM)
        committed = env.committed_config()
        words = [0x1000 + 4 * w for w in range(6, 10)]
        rewrite = {word: rng.integers(0, 1 << 32) for word in words}

        async def write_code(run_active, armed):
            refused = code_memory_write_refused(committed, committed, run_active, armed)
            for word in words:
                before = env.regs.shadow.get(word, 0)
                await env.regs.write(word, int(rewrite[word]), expect=SLVERR if refused else OKAY)
                after = await env.regs.read(word)
                if after != (before if refused else int(rewrite[word])):
                    raise TestFailure(f"CODE_MEM {word:#x} reads {after:#x} after a write answered "
                                      f"{'SLVERR' if refused else 'OKAY'}")
            top_coverage.sample_code_memory_write("refused" if refused else "accepted")

        # Armed: refused
        await write_code(run_active=False, armed=True)

        # The trigger starts the run on the unchanged code, and writes are refused in it
        async def fire():
            await env.ticker.wait(200)
            await env.ticker.wait(1)
            env.dut.trigger_in.value = 1
            await env.ticker.wait(4)
            env.dut.trigger_in.value = 0

        cocotb.start_soon(fire())
        run = await env.start_run(spec.stream_factory(), kind=reg.RUN_SINGLE, control=0)
        top_coverage.sample_run("trigger")
        await write_code(run_active=True, armed=False)
        if env.ticker.cycle >= run.start_cycle + spec.periods * spec.length // 2:
            raise TestFailure("the writes outlasted the capture, so the run was not active for all of them")
        await env.wait_records([run.sequence_start], 8_000)
        await env.regs.wait_state(reg.STATE_IDLE, limit=8_000)
        await env.settle()

        # Idle and no longer armed: taken
        if await env.regs.status() & reg.ARMED:
            raise TestFailure("still armed after the trigger started a run")
        await write_code(run_active=False, armed=False)


@pyuvm.test(**watchdog(60_000))
class CountedRunAndStop(CornerTest):
    """A counted run gives exactly CAPTURE_COUNT records and RUN_DONE; STOP ends a continuous run after the current capture."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(37)
        spec = CaptureSpec(63, [programs.mseq(6, seed=13)], periods=2, paths=[stimulus.random_paths(rng, 2, 30, 40)])
        await self.setup_ring(records.RAW, 63, 1)
        await env.regs.write("IRQ_STATUS", 0x3FF)
        await env.program(spec.registers())
        run = await env.start_run(spec.stream_factory(12), kind=reg.RUN_COUNTED, count=5)
        await env.wait_records(range(run.sequence_start, run.sequence_start + 5), 10_000)
        await env.regs.wait_state(reg.STATE_IDLE, limit=2000)
        irq = await env.regs.read("IRQ_STATUS")
        if not irq & reg.IRQ_RUN_DONE:
            raise TestFailure("IRQ_STATUS.RUN_DONE not set at the end of a counted run")
        await env.settle(300)
        await self.expect_register("CAPTURES_STARTED", 5)
        top_coverage.sample_run("counted")

        # Continuous, then STOP in the middle of capture 4: captures 0..4 complete, nothing after.
        # The STOP waits out the chain's depth so that capture 4 has reached the chip numberer.
        run = await self.continuous(spec, 5, extra=6)
        await env.ticker.until(capture_start(run, spec, 4) + CHAIN_CYCLES + 8)
        last = await self.stop_continuous(run, spec)
        if last != 4:
            raise TestFailure(f"STOP in the middle of capture 4 ended the run after capture {last}")
        await env.wait_records(range(run.sequence_start, run.sequence_start + 5), 5000)
        await env.settle(400)
        await self.expect_register("CAPTURES_STARTED", env.sequence)
