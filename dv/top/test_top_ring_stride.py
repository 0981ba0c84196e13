"""Ring slots under guard bands: commits of format, K and spacing, RING_INIT while a larger capture is live,
and RING_INIT across the beats of a record discarded at the ring."""

import numpy as np
import pyuvm
from tbs_model import record_bytes
from tbs_model.capture import FP_WINDOW_MAX
from tbs_model.firstpath import FirstPathEstimator

import records
import registers as reg
import stimulus
import top_coverage
from env import RecordSeen, TestFailure, watchdog
from expected import config_from, with_changes
from guarded_memory import SlotGuard, guarded_stride
from registers import OKAY, SLVERR
from test_top_firstpath import four_slots, two_paths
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


# Micro-ops that locating both paths of a two-path code takes at least, one a cycle on the
# estimator's one array, and the stages of its intake
TWO_PATH_MICRO_OPS = 130
ESTIMATOR_INTAKE = 8

# Threshold factor 4 over a noise window clear of the paths, so that the model finds both paths
# of every code against the other transmitters' cross-talk
FIRST_PATH_CONTROL = (32 << 16) | (4 << 8)


@pyuvm.test(**watchdog(40_000))
class RingInitAcrossDiscardedBeats(GuardedTest):
    """Per-tap float K = 4 in half-chip spacing at N = 127, P = 1, single captures on a ring of two
    slots that software reads but never frees. Record 0 is published and fills the ring, so record 1
    is discarded at its first payload beat. While its beats pass, READOUT_BUSY stays high and a
    RING_INIT to a stride that holds every live record is refused with SLVERR, leaving producer and
    consumer alone. READOUT_BUSY must fall once the beats have passed and before the record's
    first-path answers can exist. The same RING_INIT is then taken, and record 2 lands in slot 0 of
    the new ring, bit for bit the model's, counting the discard.

    Every code carries two paths, so the four answers need at least 4 x 130 micro-ops of the one
    array after code 0's last tap. That places the last answer at least 528 cycles after code 0
    can have left the correlator, while the beats end about 4 x 64 cycles after it.
    """

    length = 127
    fmt = records.TAP_FLOAT
    spacing = HALF

    def build_phase(self):
        super().build_phase()
        self.irq_cycle = None

    def watch_irq(self, cycle, reset):
        if self.irq_cycle is None and not reset and int(self.env.dut.irq.value):
            self.irq_cycle = cycle

    async def peek(self, slot):
        """Software reads a published record and leaves its slot held."""
        env = self.env
        ring = env.ring
        start = ring.slot_address(slot)
        if env.memory.model.outstanding_overlapping(start, start + ring.stride):
            raise TestFailure(f"slot {slot} published with bursts to it unanswered")
        header = records.parse_header(env.memory.model.read(start, records.BEAT * 6))
        data = env.memory.model.read(start, header.size())
        ring.ap.write(RecordSeen(slot, data, env.ticker.cycle, header))

    def two_path_codes(self, capture):
        config = capture.config
        estimator = FirstPathEstimator(factor=config.fp_factor, window_chips=min(config.fp_window, FP_WINDOW_MAX),
                                       fixed_point=True)
        count = 0
        for (r_i, r_q, m_i, m_q), result in zip(capture.taps, capture.codes):
            path = estimator.estimate(np.asarray(r_i) + 1j * np.asarray(r_q), np.asarray(m_i) + 1j * np.asarray(m_q),
                                      result.noise_mean)
            count += path.earlier_path
        return count

    async def load_ring(self, base, stride, count):
        regs = self.env.regs
        await regs.write("RING_BASE_LO", base & 0xFFFFFFF0)
        await regs.write("RING_BASE_HI", (base >> 32) & 0xFF)
        await regs.write("RING_STRIDE", stride)
        await regs.write("RING_COUNT", count)

    async def scenario(self):
        env = self.env
        regs = env.regs
        board = env.scoreboard
        memory = env.memory.model
        length = self.length
        rng = np.random.default_rng(58)
        slots = four_slots(length)
        spec = SpacedSpec(length, slots, periods=1, fmt=self.fmt, floor=0b0011, spacing=self.spacing,
                          paths=[two_paths(rng, length) for _ in slots], noise_rms=2.0, noise_start=64, noise_log2=5)
        registers = spec.registers()
        registers[reg.offset("FP_CONTROL")] = FIRST_PATH_CONTROL
        codes = len(slots)
        size = spec.record_size()
        payload_beats = size // records.BEAT - 2 - codes
        correlation = -(-length // 2) * -(-length // 128)
        stride = guarded_stride(size)
        new_base, new_stride, new_count = self.ring_base + 0x10_0000, stride + 256, 4
        problems = []
        self.logger.info(f"records of {size} bytes ({payload_beats} payload beats), stride {stride}; "
                         f"{correlation} correlator cycles a code")

        # Ring of two slots, read by software but never freed
        await self.guarded_ring(stride, size, slots=2)
        env.ring.paused = True
        env.ticker.handlers.append(self.watch_irq)
        await env.program(registers)

        # Record 0 fills the ring
        first = await env.start_run(spec.stream_factory(), kind=reg.RUN_SINGLE)
        deadline = env.ticker.cycle + 20_000
        while await regs.read("RING_PRODUCER") != 1:
            if env.ticker.cycle > deadline:
                raise TestFailure("record 0 was not published")
            await env.ticker.wait(16)
        await self.peek(0)
        await regs.wait_state(reg.STATE_IDLE, limit=20_000)
        status = await regs.status()
        if status & (reg.READOUT_BUSY | reg.CORRELATING):
            problems.append(f"STATUS {status:#x} with record 0 published and nothing else started")

        # Only DISCARD drives irq from here on, so its first cycle is seen at the port
        await regs.write("IRQ_STATUS", 0x3FF)
        await regs.write("IRQ_ENABLE", reg.IRQ_DISCARD)
        await self.load_ring(new_base, new_stride, new_count)
        self.irq_cycle = None
        if int(env.dut.irq.value):
            raise TestFailure("irq high with IRQ_STATUS cleared")
        bursts_before = len(memory.done)

        # Record 1, discarded at the ring
        second = await env.start_run(spec.stream_factory(), kind=reg.RUN_SINGLE)
        capture = board.expected[second.sequence_start]
        end = capture.end_cycle
        two_path = self.two_path_codes(capture)
        earliest_answer = end + correlation + ESTIMATOR_INTAKE + two_path * TWO_PATH_MICRO_OPS
        self.logger.info(f"capture 1 ends at cycle {end}; {two_path} of {codes} codes have two paths in the model, "
                         f"so its last answer comes at cycle {earliest_answer} at the earliest")
        if two_path < codes:
            problems.append(f"only {two_path} of {codes} codes have two paths, the answer bound is weak")
        rise = None
        polls = 0
        deadline = end + codes * correlation + 4000
        while self.irq_cycle is None:
            status = await regs.status()
            polls += 1
            cycle = env.ticker.cycle
            if status & reg.READOUT_BUSY:
                if rise is None:
                    rise = cycle
                if cycle < end:
                    problems.append(f"READOUT_BUSY high at cycle {cycle}, before capture 1 ended at {end}")
            elif rise is not None and self.irq_cycle is None:
                problems.append(f"READOUT_BUSY fell at cycle {cycle}, before record 1 met the ring")
            if cycle > deadline:
                raise TestFailure(f"IRQ_STATUS.DISCARD not raised by cycle {deadline} (STATUS {status:#x})")
        discard = self.irq_cycle
        irq = await regs.read("IRQ_STATUS")
        if not irq & reg.IRQ_DISCARD or irq & reg.IRQ_RECORD:
            problems.append(f"IRQ_STATUS {irq:#x} when irq rose, expected DISCARD and no RECORD")

        # RING_INIT while the discarded beats pass
        before = await regs.status()
        answer = await regs.control(reg.RING_INIT, expect=None)
        refused_at = env.ticker.cycle
        after = await regs.status()
        producer = await regs.read("RING_PRODUCER")
        consumer = await regs.read("RING_CONSUMER")
        top_coverage.sample_ring("init_refused")
        self.logger.info(f"DISCARD at cycle {discard}, READOUT_BUSY first seen at {rise}; RING_INIT at cycle "
                         f"{refused_at} answered {answer}, STATUS {before:#x} before and {after:#x} after")
        if not before & after & reg.READOUT_BUSY:
            problems.append(f"READOUT_BUSY low around the RING_INIT (STATUS {before:#x}, {after:#x}) while the "
                            f"discarded record's beats were passing")
        if answer != SLVERR:
            problems.append(f"RING_INIT answered {answer}, not SLVERR, while a discarded record's beats were passing")
        if (producer, consumer) != (1, 0):
            problems.append(f"RING_PRODUCER {producer} and RING_CONSUMER {consumer} after the refused RING_INIT, "
                            f"expected 1 and 0")
        if after & reg.RING_HALTED:
            problems.append("RING_HALTED set by a refused RING_INIT")

        # READOUT_BUSY falls with the last beat, ahead of the answers
        limit = end + codes * correlation + payload_beats + 1200
        while True:
            status = await regs.status()
            polls += 1
            if not status & reg.READOUT_BUSY:
                fall = env.ticker.cycle
                break
            if env.ticker.cycle > limit:
                raise TestFailure(f"READOUT_BUSY still high at cycle {env.ticker.cycle}, {env.ticker.cycle - end} "
                                  f"cycles after capture 1 ended (STATUS {status:#x})")
        self.logger.info(f"READOUT_BUSY fell by cycle {fall}: {fall - discard} cycles after DISCARD, {fall - end} "
                         f"after the capture's end, {earliest_answer - fall} before its last answer can exist; "
                         f"{polls} STATUS reads")
        if fall >= earliest_answer:
            problems.append(f"READOUT_BUSY fell only at cycle {fall}, when the discarded record's answers could have "
                            f"come (from cycle {earliest_answer})")
        if len(memory.done) != bursts_before or memory.outstanding:
            problems.append(f"{len(memory.done) - bursts_before} bursts written for the discarded record")
        if await regs.read("IRQ_STATUS") & reg.IRQ_RECORD:
            problems.append("IRQ_STATUS.RECORD set with nothing published")

        # The same RING_INIT, now taken
        answer = await regs.control(reg.RING_INIT, expect=None)
        producer = await regs.read("RING_PRODUCER")
        consumer = await regs.read("RING_CONSUMER")
        self.logger.info(f"RING_INIT at cycle {env.ticker.cycle} answered {answer}; producer {producer}, consumer "
                         f"{consumer}")
        if answer != OKAY:
            problems.append(f"RING_INIT answered {answer} once the discarded record's beats had passed")
            self.finish(problems)
        if (producer, consumer) != (0, 0):
            problems.append(f"RING_PRODUCER {producer} and RING_CONSUMER {consumer} after RING_INIT")
        ring = env.ring
        ring.base, ring.stride, ring.count, ring.consumer = new_base, new_stride, new_count, 0
        ring.producer_after_clear = None
        self.guard.set_layout(new_base, new_stride, new_count, size)
        await regs.write("IRQ_ENABLE", reg.IRQ_RECORD | reg.IRQ_DISCARD)

        # Record 2 in slot 0 of the new ring, counting the discard. Its codes may find the discarded
        # capture's answers still outstanding and be refused room, which the specification allows.
        board.gap_policy = "discard"
        board.toa_refusal = "limit"
        ring.paused = False
        third = await env.start_run(spec.stream_factory(), kind=reg.RUN_SINGLE)
        await env.wait_records([third.sequence_start], 20_000)
        await regs.wait_state(reg.STATE_IDLE, limit=20_000)
        await env.settle()
        record = board.received[third.sequence_start]
        header = record.header
        if record.slot != 0:
            problems.append(f"record {third.sequence_start} read from slot {record.slot} of the new ring")
        if header.discarded != 1 or not header.flags & records.FLAG_DISCARDED:
            problems.append(f"record {third.sequence_start} counts {header.discarded} discarded, flags "
                            f"{header.flag_names()}")
        refused = [code for code, word in enumerate(header.code_words) if word.toa == 0]
        self.logger.info(f"record {third.sequence_start}: codes {refused} answered as not computed, for want of room "
                         f"behind the discarded capture's answers")
        counters = {name: await regs.read(name) for name in
                    ("CAPTURES_STARTED", "CAPTURES_DROPPED", "RECORDS_PUBLISHED", "RECORDS_DISCARDED")}
        wanted = {"CAPTURES_STARTED": 3, "CAPTURES_DROPPED": 0, "RECORDS_PUBLISHED": 2, "RECORDS_DISCARDED": 1}
        if counters != wanted:
            problems.append(f"counters {counters}, expected {wanted}")
        if sorted(board.received) != [first.sequence_start, third.sequence_start]:
            problems.append(f"records {sorted(board.received)} read")
        self.finish(problems)
