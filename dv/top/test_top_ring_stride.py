"""Ring slots under guard bands: commits of format, K and spacing, and RING_INIT while a larger capture is live."""

import numpy as np
import pyuvm
from tbs_model import record_bytes

import records
import registers as reg
import stimulus
import top_coverage
from env import TestFailure, watchdog
from expected import config_from, with_changes
from guarded_memory import SlotGuard, guarded_stride
from registers import OKAY, SLVERR
from test_top_firstpath import four_slots
from test_top_spacing_limit import CHIP, HALF, RandomWindowPattern, SpacedSpec, SpacingTest, spacing_registers


def set_registers(fmt, codes, spacing):
    return {reg.offset("FORMAT"): fmt, reg.offset("CODE_COUNT"): codes, **spacing_registers(spacing)}


class GuardedTest(SpacingTest):
    """Every slot of the ring ends in a guard band, and each record must land whole in its own slot."""

    ring_slots = 12

    def build_phase(self):
        super().build_phase()
        self.guard = SlotGuard("guard", self)

    def connect_phase(self):
        self.env.ring.ap.connect(self.guard.analysis_export)

    def expected_size(self, sequence):
        capture = self.env.scoreboard.expected.get(sequence)
        return None if capture is None else len(capture.record)

    async def guarded_ring(self, stride, record_limit, slots=None):
        env = self.env
        self.guard.attach(env.memory.model, self.expected_size)
        await env.ring.configure(self.ring_base, stride, slots or self.ring_slots)
        self.guard.set_layout(self.ring_base, stride, slots or self.ring_slots, record_limit)
        env.ring.run()

    def finish(self, problems):
        self.guard.collect()
        problems = problems + self.guard.problems
        if self.env.scoreboard.errors:
            problems.append(self.env.scoreboard.errors[0])
        self.logger.info(f"{self.guard.records_checked} records checked whole inside their own slots")
        if problems:
            raise TestFailure("; ".join(problems[:6]))


@pyuvm.test(**watchdog(200_000))
class GuardBandsAcrossCommits(GuardedTest):
    """N = 31, P = 13, four slots defined: FORMAT, CODE_COUNT and TAP_SPACING committed together
    seven times in a continuous run, each set for three captures, on a ring of 12 slots whose stride
    holds the largest of the records plus a guard band. No burst may touch a guard band or the
    bytes around the ring, and every record must cover exactly its own bytes of its slot."""

    sets = [(records.RAW, 1, CHIP), (records.BLOCK_FLOAT, 4, HALF), (records.TAP_FLOAT, 2, CHIP),
            (records.RAW, 4, HALF), (records.TAP_FLOAT, 1, HALF), (records.BLOCK_FLOAT, 3, CHIP),
            (records.RAW, 2, CHIP)]
    captures_per_set = 3

    async def scenario(self):
        env = self.env
        board = env.scoreboard
        board.toa_refusal = "limit"
        length, periods = 31, 13
        rng = np.random.default_rng(80)
        slots = four_slots(length)
        spec = SpacedSpec(length, slots, periods=periods, fmt=self.sets[0][0], floor=0b0011, spacing=self.sets[0][2],
                          paths=[stimulus.random_paths(rng, 3, 15, 40) for _ in slots], noise_rms=4.0)
        registers = spec.registers()
        registers.update(set_registers(*self.sets[0]))
        sizes = [record_bytes(fmt, length, codes, spacing) for fmt, codes, spacing in self.sets]
        limit = max(sizes)
        stride = guarded_stride(limit)
        span = periods * length / 2
        self.backpressure(limit / records.BEAT / span)
        self.logger.info(f"record sizes {sizes}, stride {stride}, {self.ring_slots} slots")
        await self.guarded_ring(stride, limit)
        env.ring.poll_cycles = 24

        await env.program(registers)
        base_config = config_from(env.regs.committed)
        configs_by_set = [with_changes(base_config, fmt=fmt, code_count=codes, tap_spacing=spacing)
                          for fmt, codes, spacing in self.sets]
        starts = [0]

        def configs(index):
            position = sum(1 for first in starts if first <= index) - 1
            return configs_by_set[position]

        total = len(self.sets) * self.captures_per_set + 6
        run = await env.start_run(spec.stream_factory(total + 8), kind=reg.RUN_CONTINUOUS, captures=total,
                                  configs=configs)
        await env.wait_records([run.sequence_start], 20_000)

        for fmt, codes, spacing in self.sets[1:]:
            await env.ticker.until(run.start_cycle + int((starts[-1] + self.captures_per_set - 1) * span))
            first = await self.commit_after_start(run, set_registers(fmt, codes, spacing))
            starts.append(first)
            run.captures = None
            board.expected = {sequence: capture for sequence, capture in board.expected.items()
                              if sequence < run.sequence_start + first}
            board._index(run)
            self.logger.info(f"format {fmt}, K = {codes}, spacing {spacing} from capture {first}")
        top_coverage.sample_config_change("FORMAT")
        top_coverage.sample_config_change("CODE_COUNT")
        top_coverage.sample_config_change("TAP_SPACING")

        last = starts[-1] + self.captures_per_set
        await env.wait_records(range(run.sequence_start, run.sequence_start + last), int(8 * span) + 20_000)
        await self.stop_and_settle(span)
        problems, counters = await self.gap_problems(run)
        slots_used = {record.slot for record in board.received.values()}
        if len(slots_used) < self.ring_slots:
            problems.append(f"only slots {sorted(slots_used)} were used, the ring did not wrap")
        self.logger.info(f"{len(board.received)} records over {len(self.sets)} sets, counters {counters}")
        self.finish(problems)


class RingInitWhileLive(GuardedTest):
    """A capture committed with a large record, then the committed set shrunk to a small record
    while that capture is still live. A RING_INIT to a stride that holds only the small record must
    be refused with SLVERR, leave the ring in force, and the large record must land whole in its
    slot. Once that record is published, the same RING_INIT is taken and the small records use the
    new stride.

    While the capture accumulates, no record is in flight and READOUT_BUSY must be low, so only
    the live context can refuse the RING_INIT. Once the capture has ended its record is in flight,
    so while it correlates READOUT_BUSY must be high and refuses it too.
    """

    length = 255
    periods = 8
    phase = "accumulation"
    large = (records.RAW, 4, CHIP)
    small = (records.TAP_FLOAT, 1, CHIP)
    ring_slots = 6
    warm_up = 2

    async def reach_phase(self, run):
        """Wait until the large capture is in the phase under test; returns its end at the converter port."""
        env = self.env
        regs = env.regs
        end = run.start_cycle + self.periods * self.length // 2
        started = run.sequence_start + 1
        deadline = env.ticker.cycle + 4000
        while await regs.read("CAPTURES_STARTED") < started:
            if env.ticker.cycle > deadline:
                raise TestFailure("the large capture did not start")
        if self.phase == "correlation":
            while not await regs.status() & reg.CORRELATING:
                if env.ticker.cycle > end + 4000:
                    raise TestFailure("the large capture was never seen correlating")
        return end

    async def scenario(self):
        env = self.env
        regs = env.regs
        board = env.scoreboard
        length = self.length
        rng = np.random.default_rng(90 + length)
        slots = four_slots(length)
        large_size = record_bytes(self.large[0], length, self.large[1], self.large[2])
        small_size = record_bytes(self.small[0], length, self.small[1], self.small[2])
        large_stride, small_stride = guarded_stride(large_size), guarded_stride(small_size)
        if small_stride >= large_size:
            raise TestFailure(f"a stride of {small_stride} holds the large record of {large_size} bytes")
        self.logger.info(f"large record {large_size} bytes, small {small_size}; strides {large_stride} and "
                         f"{small_stride}")
        env.memory.model.w_ready = RandomWindowPattern(env.rng, 0.6)

        spec = SpacedSpec(length, slots, periods=self.periods, fmt=self.small[0], floor=0b0011, spacing=self.small[2],
                          paths=[stimulus.random_paths(rng, 3, 40, 40) for _ in slots], noise_rms=4.0)
        small_registers = spec.registers()
        small_registers.update(set_registers(*self.small))
        await self.guarded_ring(large_stride, large_size)

        # Small captures first, so that the ring's producer has moved off slot 0
        for _ in range(self.warm_up):
            await env.program(small_registers)
            run = await env.start_run(spec.stream_factory(), kind=reg.RUN_SINGLE)
            await env.wait_records([run.sequence_start], 20_000)
            await env.regs.wait_state(reg.STATE_IDLE, limit=20_000)
        await env.settle()
        producer = await regs.read("RING_PRODUCER")
        if producer != self.warm_up:
            raise TestFailure(f"RING_PRODUCER {producer} after {self.warm_up} records")

        # The large capture, then the small set committed while it is live
        await env.program(set_registers(*self.large))
        large = await env.start_run(spec.stream_factory(), kind=reg.RUN_SINGLE)
        end = await self.reach_phase(large)
        await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
        await env.program(set_registers(*self.small))
        problems = []
        if await regs.read("IRQ_STATUS") & reg.IRQ_COMMIT_ERROR:
            raise TestFailure("the commit of the small set was refused")
        before = await regs.status()

        # RING_INIT to the small stride
        await regs.write("RING_STRIDE", small_stride)
        answer = await regs.control(reg.RING_INIT, expect=None)
        cycle = env.ticker.cycle
        after = await regs.status()
        top_coverage.sample_ring("init_refused")
        self.logger.info(f"RING_INIT to a stride of {small_stride} at cycle {cycle} answered {answer}; STATUS "
                         f"{before:#x} before and {after:#x} after; the large capture's last beat is at cycle {end}")
        if self.phase == "accumulation":
            if cycle >= end or (before | after) & reg.CORRELATING:
                problems.append(f"the RING_INIT at cycle {cycle} was not inside the large capture's accumulation, "
                                f"which ends at cycle {end}")
            if (before | after) & reg.READOUT_BUSY:
                problems.append(f"READOUT_BUSY set around the RING_INIT (STATUS {before:#x}, {after:#x}) while the "
                                f"only live capture was accumulating and no record was in flight")
        else:
            if not before & after & reg.CORRELATING:
                problems.append("the large capture was not correlating around the RING_INIT")
            if not before & after & reg.READOUT_BUSY:
                problems.append(f"READOUT_BUSY low around the RING_INIT (STATUS {before:#x}, {after:#x}) while an "
                                f"ended capture's record was in flight")
        if answer != SLVERR:
            problems.append(f"RING_INIT to a stride of {small_stride} bytes answered {answer}, not SLVERR, while a "
                            f"capture with a {large_size}-byte record was live")
        producer = await regs.read("RING_PRODUCER")
        if producer != self.warm_up:
            problems.append(f"RING_PRODUCER reads {producer} after the refused RING_INIT, expected {self.warm_up}")

        # The large record lands whole in its slot of the ring in force
        await env.wait_records([large.sequence_start], 80_000)
        record = board.received[large.sequence_start]
        if record.slot != self.warm_up or len(record.data) < large_size:
            problems.append(f"the large record was read from slot {record.slot} with {len(record.data)} bytes")
        await env.settle()

        # The same RING_INIT once nothing larger is live. Software stops reading the ring until it
        # has taken the new layout, because the producer returns to 0.
        env.ring.paused = True
        await regs.write("RING_STRIDE", small_stride)
        answer = await regs.control(reg.RING_INIT, expect=None)
        if answer != OKAY:
            problems.append(f"RING_INIT to a stride of {small_stride} answered {answer} after the large record was "
                            f"published")
            self.finish(problems)
        await self.guarded_ring(small_stride, small_size)
        env.ring.paused = False
        for _ in range(2):
            run = await env.start_run(spec.stream_factory(), kind=reg.RUN_SINGLE)
            await env.wait_records([run.sequence_start], 20_000)
            await env.regs.wait_state(reg.STATE_IDLE, limit=20_000)
        await env.settle()
        for sequence in (large.sequence_start + 1, large.sequence_start + 2):
            record = board.received.get(sequence)
            expected_slot = sequence - large.sequence_start - 1
            if record is None or record.slot != expected_slot:
                problems.append(f"record {sequence} not read from slot {expected_slot} of the new ring")

        # The large set no longer fits the stride in force
        await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
        await regs.write_all(set_registers(*self.large))
        await regs.commit(accepted=False)
        if not await regs.read("IRQ_STATUS") & reg.IRQ_COMMIT_ERROR:
            problems.append(f"a commit of the {large_size}-byte record with a stride of {small_stride} in force was "
                            f"taken")
        self.finish(problems)


@pyuvm.test(**watchdog(120_000))
class RingInitWhileAccumulatingChip(RingInitWhileLive):
    """Release 1.0's case: raw K = 4 accumulating at N = 255, P = 8, the committed set then per-tap
    float K = 1, both in chip spacing."""


@pyuvm.test(**watchdog(120_000))
class RingInitWhileAccumulatingHalfChip(RingInitWhileLive):
    """Raw K = 1 in half-chip spacing accumulating at N = 255, P = 8, the committed set then raw
    K = 1 in chip spacing."""

    large = (records.RAW, 1, HALF)
    small = (records.RAW, 1, CHIP)


@pyuvm.test(**watchdog(150_000))
class RingInitWhileCorrelatingHalfChip(RingInitWhileLive):
    """Raw K = 1 in half-chip spacing correlating at N = 511, P = 1, before its first taps reach
    the readout, the committed set then raw K = 1 in chip spacing. Its record is in flight."""

    length = 511
    periods = 1
    phase = "correlation"
    large = (records.RAW, 1, HALF)
    small = (records.RAW, 1, CHIP)
