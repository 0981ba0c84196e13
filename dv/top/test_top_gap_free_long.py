"""Gap-free capture at P_min over long continuous runs, with W and B at the edges of the rule."""

import bisect
import math

import cocotb
import numpy as np
import pyuvm

import programs
import records
import registers as reg
from axi_memory import PAGE_BYTES, ReadyPattern
from env import TestFailure, watchdog
from test_top_bus_rule import W_WINDOW, RuleMonitor, rule_figures
from test_top_capture import CaptureSpec
from test_top_limit import LimitTest, WindowPattern

RING_BASE = 0x20_0000_0000
RING_STRIDE = 352
RING_COUNT = 1024
B_CYCLES = 64

# Cycles from a capture's end to its record's publication, by the number of codes K
PUBLICATION_CYCLES = {1: 1600, 2: 2200, 3: 2700, 4: 2700}

TREND_RECORDS = 500
STEP_RECORDS = 100
MSEQ_SEEDS = (3, 5, 9, 14)

# How long the block may take to drain its backlog after the STOP
SETTLE_LIMIT = 100_000


def publication_window(codes):
    """Cycles within which a record of `codes` codes must be published after its capture's end:
    1,600 for K = 1, 2,200 for K = 2 and 2,700 for K = 3 or 4. A ring holds as many slots as
    captures finish in that time at the shortest captures of the run (Records and the ring).

    We take the specification's figures as they stand. They cover the first-path answer of the
    capture's last code, which has at most min(K + 1, 4) codes ahead of it on the multiplier
    array and so comes within 64 + 555 min(K + 1, 4) cycles of the last tap, plus 400 cycles for
    the header, one W refusal, the B response and publication.
    """
    return PUBLICATION_CYCLES[codes]


class PublicationLog:
    """Every RING_PRODUCER read, with the cycles it was issued and answered and the number of
    records published since RING_INIT that it shows.

    Record i of the ring (counted from RING_INIT) was published after the last read that showed
    at most i records was issued, and no later than the first read that showed more was answered.
    """

    def __init__(self, env):
        self.env = env
        self.count = env.ring.count
        self.last = 0
        self.issued = []
        self.answered = []
        self.totals = []
        read = env.regs.read

        async def logged_read(register, expect=reg.OKAY):
            issued = env.ticker.cycle
            value = await read(register, expect)
            if register == "RING_PRODUCER" and value is not None:
                total = (self.totals[-1] if self.totals else 0) + (value - self.last) % self.count
                self.last = value
                self.issued.append(issued)
                self.answered.append(env.ticker.cycle)
                self.totals.append(total)
            return value

        env.regs.read = logged_read

    def bracket(self, index, floor):
        """Earliest and latest cycle at which record `index` can have been published, or None if no
        read has shown it yet. `floor` stands for the earliest cycle when no earlier read exists."""
        first = bisect.bisect_right(self.totals, index)
        if first == len(self.totals):
            return None
        earliest = self.issued[first - 1] + 1 if first else floor
        return earliest, self.answered[first]


class WriteLog:
    """The W channel of every cycle at the ports: refused, a beat, or ready with no beat."""

    REFUSED, BEAT, IDLE = 0, 1, 2

    def __init__(self, env):
        self.env = env
        self.first = None
        self.states = bytearray()
        env.ticker.handlers.insert(0, self.tick)

    def stop(self):
        if self.tick in self.env.ticker.handlers:
            self.env.ticker.handlers.remove(self.tick)

    def tick(self, cycle, reset):
        if reset:
            return
        if self.first is None:
            self.first = cycle
        if not self.env.memory.model.w_ready_q:
            self.states.append(self.REFUSED)
        else:
            self.states.append(self.BEAT if int(self.env.dut.m_axi_wvalid.value) else self.IDLE)

    def count(self, state, after, last):
        """Cycles in state `state` from cycle after + 1 to cycle last."""
        low = max(0, after + 1 - self.first)
        return self.states[low:max(low, last + 1 - self.first)].count(state)


class DelayTracker:
    """Checks each record as it is read: sequence number, drop and discard counts, the back-to-back
    timestamp, and the time from its capture's end to its publication."""

    def __init__(self, env, run, span, limit, log, writes):
        self.env = env
        self.run = run
        self.span = span
        self.limit = limit
        self.log = log
        self.writes = writes
        self.bursts_seen = 0
        self.unclaimed = []
        self.breakdown = {}
        self.done = 0
        self.previous = None
        self.first_timestamp = None
        self.problems = []
        self.late = []
        self.delays = []
        self.lost = None

    def record_problem(self, message):
        if len(self.problems) < 12:
            self.problems.append(message)

    def update(self):
        board = self.env.scoreboard
        order = board.order
        if board.time_zero is None:
            return
        while self.done < len(order):
            index = self.done
            sequence = order[index]
            bracket = self.log.bracket(index, self.run.start_cycle)
            if bracket is None:
                return
            self.done += 1
            header = board.received[sequence].header
            expected = self.run.sequence_start if self.previous is None else self.previous + 1
            if sequence != expected:
                self.record_problem(f"record {sequence} follows record {self.previous}")
                self.lost = self.lost or f"record {sequence} follows record {self.previous}"
            self.previous = sequence

            # Dropped and discarded counts, in the header fields and flags
            counted = header.flags & (records.FLAG_DROPPED | records.FLAG_DISCARDED)
            if header.dropped or header.discarded or counted:
                self.record_problem(f"record {sequence} (published by cycle {bracket[1]}) counts {header.dropped} "
                                    f"captures dropped and {header.discarded} records discarded before it")
                self.lost = self.lost or f"record {sequence} counts drops or discards"

            # Captures at P_min follow one another with no gap from the run start
            if self.first_timestamp is None:
                self.first_timestamp = header.timestamp - 128 * self.span * (sequence - self.run.sequence_start)
            due = self.first_timestamp + 128 * self.span * (sequence - self.run.sequence_start)
            if header.timestamp != due:
                self.record_problem(f"record {sequence} has timestamp {header.timestamp}, {due} back to back")

            # A capture ends where the next one starts
            end = board.time_zero + header.timestamp // 128 + self.span
            earliest, latest = (cycle - end for cycle in bracket)
            self.delays.append((sequence, earliest, latest))
            self.breakdown[sequence] = self.split(board.received[sequence], header, end, bracket[1])
            if earliest > self.limit:
                self.late.append((sequence, earliest, latest))
                if len(self.late) == 1:
                    self.env.logger.info(f"record {sequence}: first publication later than {self.limit} "
                                         f"cycles after its capture's end ({earliest} to {latest})")
            if len(self.delays) % STEP_RECORDS == 0:
                self.log_trend(len(self.delays) - STEP_RECORDS, STEP_RECORDS)
            if len(self.delays) % TREND_RECORDS == 0:
                self.log_trend(len(self.delays) - TREND_RECORDS, TREND_RECORDS)

    def split(self, record, header, end, published):
        """Where a record's delay went, from its bursts at the ports: cycles from its capture's end to
        its last payload beat and to its last header beat, the ready W cycles with no beat and the
        beats of any record between those two, and the cycles from the header's B to publication."""
        memory = self.env.memory.model
        self.unclaimed += memory.done[self.bursts_seen:]
        self.bursts_seen = len(memory.done)
        start = self.env.ring.slot_address(record.slot)
        header_end = start + records.BEAT * (header.fixed_beats + header.codes)
        mine = [burst for burst in self.unclaimed
                if start <= burst.address < start + self.env.ring.stride and burst.b_cycle <= published]
        claimed = {burst.number for burst in mine}
        self.unclaimed = [burst for burst in self.unclaimed if burst.number not in claimed]
        heads = [burst for burst in mine if burst.address < header_end]
        payload = [burst for burst in mine if burst.address >= header_end]
        if not heads or not payload:
            return None
        payload_done = max(burst.w_done_cycle for burst in payload)
        header_done = max(burst.w_done_cycle for burst in heads)
        header_b = max(burst.b_cycle for burst in heads)
        return {"payload": payload_done - end, "header": header_done - end,
                "idle": self.writes.count(WriteLog.IDLE, payload_done, header_done),
                "beats": self.writes.count(WriteLog.BEAT, payload_done, header_done),
                "publication": published - header_b}

    def describe(self, sequence):
        parts = self.breakdown.get(sequence)
        if parts is None:
            return f"record {sequence}: no bursts found"
        codes = self.env.scoreboard.received[sequence].header.code_words
        answered = sum(1 for word in codes if word.toa)
        return (f"record {sequence} ({answered} of {len(codes)} codes with a TOA): last payload beat {parts['payload']} and last header beat {parts['header']} "
                f"cycles after the capture's end, between them {parts['idle']} ready W cycles with no beat and "
                f"{parts['beats']} beats, published by {parts['publication']} cycles after the header's B")

    def log_trend(self, first, count):
        """Log the longest delay among `count` records, from the first-th record read on."""
        chosen = self.delays[first:first + count]
        sequence, earliest, latest = max(chosen, key=lambda item: item[2])
        self.env.logger.info(f"records {chosen[0][0]} to {chosen[-1][0]}: longest delay from capture end to "
                             f"publication {earliest} to {latest} cycles, at record {sequence}")

    def summary(self):
        left = len(self.delays) % TREND_RECORDS
        if left:
            self.log_trend(len(self.delays) - left, left)
        if len(self.delays) > 1:
            sequences, _, latest = np.array(self.delays).T
            slope = np.polyfit(sequences, latest, 1)[0]
            self.env.logger.info(f"delay {self.delays[0][2]} cycles at record {self.delays[0][0]} and "
                                 f"{self.delays[-1][2]} at record {self.delays[-1][0]}, growing by {slope:.2f} "
                                 f"cycles a record over the run")
        if self.late:
            sequence, earliest, latest = max(self.late, key=lambda item: item[1])
            first = self.late[0]
            for chosen in sorted({first[0], sequence}):
                self.env.logger.info(self.describe(chosen))
            parts = [self.breakdown[item[0]] for item in self.late if self.breakdown.get(item[0])]
            if parts:
                self.env.logger.info(
                    f"over the {len(parts)} late records: last payload beat up to "
                    f"{max(part['payload'] for part in parts)} cycles after the capture's end, ready W cycles "
                    f"with no beat between the last payload beat and the last header beat "
                    f"{min(part['idle'] for part in parts)} to {max(part['idle'] for part in parts)}")
            self.problems.insert(0, f"{len(self.late)} of {self.done} records published more than {self.limit} "
                                f"cycles after their capture's end, the first record {first[0]} ({first[1]} to "
                                f"{first[2]} cycles), the longest record {sequence} ({earliest} to {latest} cycles)")


class LongRuleTest(LimitTest):
    """A continuous run of `captures` captures at P_min in shared-reference mode from reset, on
    random converter samples. W is ready in exactly ceil(256 f) consecutive cycles of every 256,
    AW always, and every B comes 64 cycles after its burst's last W beat. Software reads
    RING_PRODUCER every 8 cycles and hands every published slot back at once.

    No capture may be dropped and no record discarded (CAPTURES_DROPPED, RECORDS_DISCARDED,
    IRQ_STATUS.DROP and DISCARD, and every header's counts and flags), sequence numbers must follow
    one another, every record must match the model, and every record must be published within
    the time that publication_window gives for its K. A capture's end is taken from its header's
    timestamp plus P N / 2 cycles, and timestamps must follow one another by exactly that span.
    Publication is bracketed by the RING_PRODUCER reads around it, and a record fails only when
    even the earliest cycle it can have been published is past the bound. The longest delay of
    every 100 and every 500 records is logged.

    The run is stopped at the first drop or discard unless the plusarg keep_going is set, and the
    plusarg samples_seed replaces the seed of the converter samples.
    """

    length = 15
    codes = 4
    fmt = records.TAP_FLOAT
    captures = 1_000
    seed = 1
    ring_base = RING_BASE
    ring_stride = RING_STRIDE
    ring_count = RING_COUNT
    # Slots start this many bytes before a 4 KB page end, None for the plain layout
    page_end_bytes = None
    spec_ring = False

    def spec(self):
        degree = self.length.bit_length()
        slots = [programs.mseq(degree, seed=seed) for seed in MSEQ_SEEDS[:self.codes]]
        periods, _, _ = rule_figures(self.fmt, self.length, self.codes, records.CHIP)
        seed = int(cocotb.plusargs.get("samples_seed", self.seed))
        return CaptureSpec(self.length, slots, periods=periods, fmt=self.fmt, random_samples=True, seed=seed)

    def ring_layout(self, spec):
        """Base, stride and slot count, checked against the register rules."""
        span = spec.periods * spec.length / 2
        base, stride, count = self.ring_base, self.ring_stride, self.ring_count
        if self.page_end_bytes is not None:
            base = self.ring_base + PAGE_BYTES - self.page_end_bytes
            stride = PAGE_BYTES
        if self.spec_ring:
            window = publication_window(len(spec.slots))
            count = math.ceil(window / span)
            self.logger.info(f"{count} slots: captures of {span:g} cycles that finish in {window} cycles")
        size = records.record_size(spec.fmt, spec.length, len(spec.slots))
        if stride < size or stride % records.BEAT or stride >> 24 or base % records.BEAT or base >> 40:
            raise TestFailure(f"ring base {base:#x} stride {stride} does not hold {size}-byte records")
        if self.page_end_bytes is not None:
            offsets = {(base + slot * stride) % PAGE_BYTES for slot in range(count)}
            if offsets != {PAGE_BYTES - self.page_end_bytes}:
                raise TestFailure(f"slot starts at page offsets {sorted(offsets)[:4]}")
        return base, stride, count

    def bus(self, quota):
        memory = self.env.memory.model
        window = WindowPattern(self.env.rng, quota / W_WINDOW)
        window.quota = quota
        memory.w_ready = window
        memory.aw_ready = ReadyPattern(self.env.rng)
        memory.b_from_last_w = True
        # The memory answers B one cycle after it marks a burst eligible
        memory.b_ready_latency = (B_CYCLES - 1, B_CYCLES - 1)
        memory.reorder = False
        return window

    async def scenario(self):
        env = self.env
        board = env.scoreboard
        spec = self.spec()
        codes = len(spec.slots)
        periods, share, quota = rule_figures(spec.fmt, spec.length, codes, records.CHIP)
        span = spec.periods * spec.length // 2
        limit = publication_window(codes)
        captures = int(cocotb.plusargs.get("captures", self.captures))
        keep_going = bool(int(cocotb.plusargs.get("keep_going", 0)))
        board.toa_refusal = "limit"
        # Drops and discards are named below, so the record after a gap is compared without its counts
        board.gap_policy = lambda missing: "any"
        board.max_errors = 20

        base, stride, count = self.ring_layout(spec)
        window = self.bus(quota)
        self.logger.info(f"N={spec.length} K={codes} P={periods} format {spec.fmt}: "
                         f"{records.record_size(spec.fmt, spec.length, codes) // records.BEAT} beats in {span} cycles, "
                         f"f = {share} = {float(share):.4f}, W high {quota} and low {W_WINDOW - quota} cycles "
                         f"(phase {window.phase}), B {B_CYCLES} cycles after the last W beat, ring {count} slots of "
                         f"{stride} bytes from {base:#x}, {captures} captures, each published within {limit} cycles of its end")

        await env.ring.configure(base, stride, count)
        env.ring.poll_cycles = 8
        log = PublicationLog(env)
        env.ring.run()
        await env.program(spec.registers())
        extra = max(6, 3000 // (spec.periods * spec.length))
        monitor = RuleMonitor(env)
        writes = WriteLog(env)
        run = await env.start_run(spec.stream_factory(captures + extra), kind=reg.RUN_CONTINUOUS,
                                  captures=captures + extra)
        monitor.start()
        tracker = DelayTracker(env, run, span, limit, log, writes)
        try:
            stopped_early = await self.watch(run, captures, span, tracker, keep_going)
            await self.stop_run(span)
            started = await env.regs.read("CAPTURES_STARTED")
            for sequence in [sequence for sequence in board.expected if sequence >= started]:
                del board.expected[sequence]
            env.sequence = started
            await env.settle(400, limit=SETTLE_LIMIT)
        finally:
            monitor.stop()
        tracker.update()
        writes.stop()
        tracker.summary()

        problems = []
        if stopped_early:
            problems.append(f"run stopped at capture {started - run.sequence_start}: {stopped_early}")
        problems += tracker.problems
        if tracker.done != len(board.order):
            problems.append(f"{len(board.order) - tracker.done} records read with no RING_PRODUCER read showing them")
        gap_problems, received = await self.gap_free_problems(run, captures)
        problems += gap_problems
        if await env.regs.read("IRQ_STATUS") & reg.IRQ_DISCARD:
            problems.append("IRQ_STATUS.DISCARD set in a gap-free run")

        # The bus must have kept the rule exactly, or the run proves nothing
        low, high = monitor.window_range()
        latencies = monitor.b_latencies()
        self.logger.info(f"W ready in {low} to {high} cycles of every {W_WINDOW}, {monitor.beats} beats in "
                         f"{len(monitor.ready)} cycles; B offered {latencies} cycles after the last W beat; "
                         f"{len(received)} records; memory {env.memory.model.backpressure}")
        if (low, high) != (quota, quota):
            problems.append(f"the testbench gave W ready in {low} to {high} cycles of a window, not exactly {quota}")
        if latencies != [B_CYCLES]:
            problems.append(f"the testbench offered B {latencies} cycles after the last W beat, not {B_CYCLES}")

        for problem in problems:
            self.logger.info(f"problem: {problem}")
        if problems:
            raise TestFailure(f"{len(problems)} problems: " + "; ".join(problems[:6]))

    async def watch(self, run, captures, span, tracker, keep_going):
        """Wait until `captures` captures have started, checking records as they come. Returns why
        the run was cut short, or None."""
        env = self.env
        deadline = run.start_cycle + captures * span + 20_000
        next_counters = env.ticker.cycle
        while True:
            await env.ticker.wait(256)
            tracker.update()
            if env.scoreboard.errors:
                return f"scoreboard: {env.scoreboard.errors[0]}"
            if env.ticker.cycle >= next_counters:
                next_counters = env.ticker.cycle + 2048
                dropped = await env.regs.read("CAPTURES_DROPPED")
                discarded = await env.regs.read("RECORDS_DISCARDED")
                if (dropped or discarded) and tracker.lost is None:
                    tracker.lost = f"CAPTURES_DROPPED {dropped} and RECORDS_DISCARDED {discarded}"
                    self.logger.info(f"cycle {env.ticker.cycle}, about capture "
                                     f"{(env.ticker.cycle - run.start_cycle) // span}: {tracker.lost}")
            if tracker.lost is not None and not keep_going:
                return tracker.lost
            if env.ticker.cycle >= run.start_cycle + (captures - 1) * span:
                started = await env.regs.read("CAPTURES_STARTED") - run.sequence_start
                if started >= captures:
                    return None
                if env.ticker.cycle > deadline:
                    raise TestFailure(f"only {started} of {captures} captures started by cycle {env.ticker.cycle}")


# N = 15, K = 4, per-tap float: 22 beats in 60 cycles, W high 94 of 256
@pyuvm.test(**watchdog(200_000))
class TapFloat15FourCodes(LongRuleTest):
    """N = 15, K = 4 m-sequences, per-tap float, chip spacing, P = 8, 1,000 captures."""


@pyuvm.test(**watchdog(1_000_000))
class TapFloat15FourCodesLong(TapFloat15FourCodes):
    """The same for 10,000 captures."""

    captures = 10_000
    seed = 2


# N = 15, K = 3, per-tap float: 17 beats in 45 cycles, W high 97 of 256
@pyuvm.test(**watchdog(800_000))
class TapFloat15ThreeCodesLong(LongRuleTest):
    """N = 15, K = 3 m-sequences, per-tap float, chip spacing, P = 6, 10,000 captures."""

    codes = 3
    captures = 10_000
    seed = 3


# N = 25, K = 2, per-tap float: 18 beats in 50 cycles, W high 93 of 256
@pyuvm.test(**watchdog(800_000))
class TapFloat25TwoCodesLong(LongRuleTest):
    """N = 25, K = 2 m-sequences cut to 25 chips, per-tap float, chip spacing, P = 4, 10,000
    captures."""

    length = 25
    codes = 2
    captures = 10_000
    seed = 4


# N = 32, K = 2, block float: 20 beats in 64 cycles, W high 80 of 256 with no spare cycle
@pyuvm.test(**watchdog(1_000_000))
class BlockFloat32TwoCodesLong(LongRuleTest):
    """N = 32, K = 2 m-sequences cut to 32 chips, block float, chip spacing, P = 4, 10,000
    captures."""

    length = 32
    codes = 2
    fmt = records.BLOCK_FLOAT
    captures = 10_000
    seed = 5


# Every slot starts 2 beats before a 4 KB page end, so every record's first burst is 2 beats long
@pyuvm.test(**watchdog(150_000))
class PageEnd15FourCodes(TapFloat15FourCodes):
    """The N = 15, K = 4 run on a ring whose 4 KB stride puts every slot start 32 bytes before a
    page end, 300 captures."""

    captures = 300
    page_end_bytes = 2 * records.BEAT
    seed = 6


@pyuvm.test(**watchdog(300_000))
class PageEnd15FourCodesLong(PageEnd15FourCodes):
    """The same for 2,000 captures."""

    captures = 2_000
    seed = 7


# The page-end run on the ring that the specification sizes, on the same converter samples
@pyuvm.test(**watchdog(150_000))
class SpecRingPageEnd(PageEnd15FourCodes):
    """PageEnd15FourCodes on a ring of as many slots as captures finish in 2,700 cycles, 45 at
    60-cycle captures, 300 captures."""

    spec_ring = True


@pyuvm.test(**watchdog(300_000))
class SpecRingPageEndLong(PageEnd15FourCodesLong):
    """PageEnd15FourCodesLong on the ring that the specification sizes, 2,000 captures."""

    spec_ring = True
