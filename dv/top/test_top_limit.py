"""Gap-free capture at the specification's limit P = 2 K ceil(N/128), under AXI backpressure."""

import math
from dataclasses import replace

import cocotb
import numpy as np
import pyuvm
from tbs_model.tracking import floor_removed_taps

import programs
import records
import registers as reg
import stimulus
from axi_memory import ReadyPattern
from env import TestFailure, watchdog
from test_top_capture import CaptureSpec, CaptureTest
from track_env import (ERROR_LIMIT_DB, PEAK_LOSS_LIMIT_DB, Drift, TrackingTest, drift_figures, record_taps,
                       tracking_registers)

# B responses come back well inside the specification's 64 cycles, or anywhere up to them
B_LATENCY = (1, 40)
B_LATENCY_FULL = (1, 64)

# The specification's W window
W_WINDOW = 256


def w_fraction(spec):
    """Record share of a capture's cycles: (payload + header beats) / (K N ceil(N/128))."""
    codes = len(spec.slots)
    beats = codes * records.payload_beats(spec.fmt, spec.length) + 2 + codes
    return beats / (codes * spec.length * math.ceil(spec.length / 128))


class WindowPattern:
    """W ready for ceil(256 f) cycles in a row out of every 256 and refused for the rest in one
    stretch, the burstiest pattern the specification allows, at a random phase."""

    def __init__(self, rng, fraction, window=W_WINDOW):
        self.block = window
        self.quota = math.ceil(fraction * window)
        self.phase = rng.randrange(window)
        self.stalled_until = -1

    def stall(self, until_cycle):
        self.stalled_until = until_cycle

    def next(self, cycle):
        if cycle <= self.stalled_until:
            return 0
        return int((cycle + self.phase) % self.block < self.quota)


def memory_codes(rng, length, bases, ternary):
    """Slots of one code-memory code of `length` chips at each base, binary or ternary, and the
    code memory registers that hold them all."""
    placed = np.zeros(1024, dtype=int)
    slots = []
    for base, with_zeros in zip(bases, ternary):
        chips = programs.ternary_code(rng, length, zeros=0.25 if with_zeros else 0.0)
        placed[(base + np.arange(length)) % 1024] = chips
        slots.append(programs.memory(base))
    return slots, programs.code_memory_registers(placed, base=0)


class LimitTest(CaptureTest):
    """A continuous run of `captures` captures at the limit; none may be dropped."""

    ring_slots = 128

    async def continuous_at_limit(self, spec, captures, poll_cycles):
        """Program `spec`, run it continuously until `captures` captures have started, STOP and
        settle, and fail on anything that breaks a gap-free run. Returns the sequence numbers
        read."""
        env = self.env
        await self.setup_ring_for([spec])
        env.ring.poll_cycles = poll_cycles
        await env.program(spec.registers())
        # The stream runs on past the captures we wait for, so that the one open at STOP can end,
        # and the captures it lets finish are checked too
        extra = max(6, 3000 // (spec.periods * spec.length))
        run = await env.start_run(spec.stream_factory(captures + extra), kind=reg.RUN_CONTINUOUS,
                                  captures=captures + extra)
        span = spec.periods * spec.length // 2
        await self.wait_starts(run, captures, span)
        stopped = await self.stop_run(span)
        self.logger.info(f"STOP at cycle {stopped}")
        await env.settle(400)

        problems, received = await self.gap_free_problems(run, captures)
        if problems:
            raise TestFailure("; ".join(problems))
        return received

    async def gap_free_problems(self, run, captures):
        """What breaks a gap-free run: records not consecutive from the run's first or fewer than
        `captures`, any capture dropped or record discarded, counters that disagree with the
        records read, IRQ_STATUS.DROP, or a scoreboard error. Returns the problems and the
        sequence numbers read."""
        env = self.env
        received = sorted(env.scoreboard.received)
        problems = []
        if received != list(range(run.sequence_start, run.sequence_start + len(received))):
            problems.append(f"sequence numbers {received[:12]}... are not consecutive from {run.sequence_start}")
        if len(received) < captures:
            problems.append(f"only {len(received)} records of the {captures} waited for")
        dropped = await env.regs.read("CAPTURES_DROPPED")
        discarded = await env.regs.read("RECORDS_DISCARDED")
        published = await env.regs.read("RECORDS_PUBLISHED")
        started = await env.regs.read("CAPTURES_STARTED")
        if dropped or discarded:
            problems.append(f"{dropped} captures dropped and {discarded} records discarded at the limit")
        if published != len(received) or started != len(received):
            memory = env.memory.model
            problems.append(f"{started} captures started and {published} published, {len(received)} read; "
                            f"memory has {len(memory.outstanding)} bursts outstanding, {len(memory.awaiting_w)} "
                            f"waiting for W, {len(memory.current_w)} W beats of an open burst, "
                            f"{memory.issued} bursts in all")
        if await env.regs.read("IRQ_STATUS") & reg.IRQ_DROP:
            problems.append("IRQ_STATUS.DROP set in a gap-free run")
        problems += env.scoreboard.errors[:1]
        return problems, received

    async def limit_run(self, spec, captures, b_latency=B_LATENCY):
        env = self.env
        codes = len(spec.slots)
        limit_periods = 2 * codes * math.ceil(spec.length / 128)
        if spec.periods != limit_periods:
            raise TestFailure(f"spec has P = {spec.periods}, the limit is {limit_periods}")

        memory = env.memory.model
        rng = env.rng
        env.scoreboard.toa_refusal = "limit"
        fraction = w_fraction(spec)
        memory.w_ready = WindowPattern(rng, fraction)
        memory.aw_ready = ReadyPattern.for_fraction(rng, 0.5)
        memory.b_ready_latency = b_latency
        memory.reorder = True
        self.logger.info(f"N={spec.length} K={codes} P={spec.periods}: W ready {memory.w_ready.quota} of every "
                         f"{memory.w_ready.block} cycles against a need of {fraction:.3f}, B latency {b_latency}")

        received = await self.continuous_at_limit(spec, captures, poll_cycles=24)
        self.logger.info(f"{len(received)} consecutive records at the limit, none dropped")
        for line in env.scoreboard.toa_summary():
            self.logger.info(f"first-path answers at the limit: {line}")


def spec_15(periods=2, slots=None):
    return CaptureSpec(15, slots or [programs.mseq(4, seed=3)], periods=periods, noise_rms=6.0)


@pyuvm.test(**watchdog(120_000))
class Limit15(LimitTest):
    """N = 15, P = 2, raw: 12 beats every 15 cycles."""

    async def scenario(self):
        await self.limit_run(spec_15(), 120)


@pyuvm.test(**watchdog(400_000))
class Limit15Long(LimitTest):
    """N = 15, P = 2, raw, 600 captures with B responses anywhere up to the specification's bound."""

    async def scenario(self):
        await self.limit_run(spec_15(), 600, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(150_000))
class Limit15FourCodes(LimitTest):
    """N = 15, K = 4, P = 8, raw, m-sequences and Gold codes."""

    async def scenario(self):
        rng = np.random.default_rng(25)
        slots = [programs.mseq(4, seed=3), programs.gold(4, 0b1100, 0b1001, 1, 5), programs.mseq(4, seed=11),
                 programs.gold(4, 0b1100, 0b1001, 7, 2)]
        spec = CaptureSpec(15, slots, periods=8, paths=[stimulus.random_paths(rng, 2, 10, 30) for _ in range(4)],
                           noise_rms=4.0)
        await self.limit_run(spec, 200, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(150_000))
class Limit15Memory(LimitTest):
    """N = 15, K = 4, P = 8, raw, four code-memory codes whose first chips sit in the last chips of
    a word, so that every code switch reads two words, and one wrapping past chip 1023."""

    async def scenario(self):
        rng = np.random.default_rng(29)
        slots, values = memory_codes(rng, 15, (15, 333, 590, 1020), (False, True, True, False))
        spec = CaptureSpec(15, slots, periods=8, memory=values,
                           paths=[stimulus.random_paths(rng, 2, 10, 30) for _ in range(4)], noise_rms=4.0)
        await self.limit_run(spec, 200, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(120_000))
class Limit15OneMemory(LimitTest):
    """N = 15, K = 1, P = 2, raw, one code-memory code starting on the last chip of a word."""

    async def scenario(self):
        rng = np.random.default_rng(34)
        slots, values = memory_codes(rng, 15, (31,), (True,))
        spec = CaptureSpec(15, slots, periods=2, memory=values, paths=[stimulus.random_paths(rng, 2, 10, 30)],
                           noise_rms=4.0)
        await self.limit_run(spec, 120, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(120_000))
class Limit31(LimitTest):
    """N = 31, P = 2, raw: 21 beats every 31 cycles."""

    async def scenario(self):
        rng = np.random.default_rng(33)
        spec = CaptureSpec(31, [programs.mseq(5, seed=9)], periods=2, paths=[stimulus.random_paths(rng, 3, 20, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 100, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(120_000))
class Limit21(LimitTest):
    """N = 21, P = 2, raw: 21 beats every 21 cycles, so W must take every cycle."""

    async def scenario(self):
        rng = np.random.default_rng(34)
        spec = CaptureSpec(21, [programs.mseq(5, seed=11)], periods=2, paths=[stimulus.random_paths(rng, 2, 12, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 100, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(120_000))
class Limit33(LimitTest):
    """N = 33, P = 2, raw: 30 beats every 33 cycles."""

    async def scenario(self):
        rng = np.random.default_rng(35)
        spec = CaptureSpec(33, [programs.mseq(6, seed=13)], periods=2, paths=[stimulus.random_paths(rng, 2, 20, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 100, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(150_000))
class Limit63(LimitTest):
    """N = 63, P = 2, raw: codes long enough for first-path answers, records every 63 cycles."""

    async def scenario(self):
        rng = np.random.default_rng(30)
        spec = CaptureSpec(63, [programs.mseq(6, seed=5)], periods=2, paths=[stimulus.random_paths(rng, 3, 30, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 150, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(120_000))
class Limit127(LimitTest):
    """N = 127, P = 2, raw."""

    async def scenario(self):
        rng = np.random.default_rng(21)
        spec = CaptureSpec(127, [programs.mseq(7, seed=44)], periods=2, paths=[stimulus.random_paths(rng, 3, 50, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 40)


@pyuvm.test(**watchdog(150_000))
class Limit255(LimitTest):
    """N = 255, P = 4, raw."""

    async def scenario(self):
        rng = np.random.default_rng(22)
        spec = CaptureSpec(255, [programs.mseq(8, seed=9)], periods=4, paths=[stimulus.random_paths(rng, 4, 90, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 16)


@pyuvm.test(**watchdog(120_000))
class Limit31TwoCodes(LimitTest):
    """N = 31, K = 2, P = 4, per-tap float: the shadow code window loads at every code switch."""

    async def scenario(self):
        rng = np.random.default_rng(23)
        spec = CaptureSpec(31, [programs.mseq(5, seed=1), programs.gold(5, 0b10010, 0b11110, 3, 7)], periods=4,
                           fmt=records.TAP_FLOAT, paths=[stimulus.random_paths(rng, 2, 20, 40) for _ in range(2)],
                           noise_rms=4.0)
        await self.limit_run(spec, 48)


@pyuvm.test(**watchdog(150_000))
class Limit31FourCodes(LimitTest):
    """N = 31, K = 4, P = 8, raw, m-sequences and Gold codes."""

    async def scenario(self):
        rng = np.random.default_rng(26)
        slots = [programs.mseq(5, seed=1), programs.gold(5, 0b10010, 0b11110, 3, 7), programs.mseq(5, seed=19),
                 programs.gold(5, 0b10010, 0b11110, 21, 4)]
        spec = CaptureSpec(31, slots, periods=8, paths=[stimulus.random_paths(rng, 2, 20, 30) for _ in range(4)],
                           noise_rms=4.0)
        await self.limit_run(spec, 150, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(150_000))
class Limit31Memory(LimitTest):
    """N = 31, K = 4, P = 8, raw, two binary and two ternary code-memory codes, one at the worst word
    alignment and one wrapping past chip 1023."""

    async def scenario(self):
        rng = np.random.default_rng(27)
        slots, values = memory_codes(rng, 31, (47, 200, 513, 1010), (False, True, False, True))
        spec = CaptureSpec(31, slots, periods=8, memory=values,
                           paths=[stimulus.random_paths(rng, 2, 20, 30) for _ in range(4)], noise_rms=4.0)
        await self.limit_run(spec, 150, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(200_000))
class Limit127Memory(LimitTest):
    """N = 127, K = 4, P = 8, raw, two binary and two ternary code-memory codes, one at the worst
    word alignment and one wrapping past chip 1023."""

    async def scenario(self):
        rng = np.random.default_rng(28)
        slots, values = memory_codes(rng, 127, (79, 300, 575, 960), (True, False, True, False))
        spec = CaptureSpec(127, slots, periods=8, memory=values,
                           paths=[stimulus.random_paths(rng, 3, 60, 30) for _ in range(4)], noise_rms=4.0)
        await self.limit_run(spec, 40, b_latency=B_LATENCY_FULL)


@pyuvm.test(**watchdog(400_000))
class Limit1023(LimitTest):
    """N = 1023, P = 16, raw: the correlator needs half of every capture."""

    async def scenario(self):
        rng = np.random.default_rng(24)
        spec = CaptureSpec(1023, [programs.mseq(10, seed=0x2A5)], periods=16,
                           paths=[stimulus.random_paths(rng, 4, 300, 40)], noise_rms=4.0)
        await self.limit_run(spec, 3)


@pyuvm.test(**watchdog(400_000))
class Limit1024Memory(LimitTest):
    """N = 1024, P = 16, raw, a ternary code that fills the code memory from a base at the worst word
    alignment."""

    async def scenario(self):
        rng = np.random.default_rng(29)
        slots, values = memory_codes(rng, 1024, (15,), (True,))
        spec = CaptureSpec(1024, slots, periods=16, memory=values, paths=[stimulus.random_paths(rng, 4, 300, 40)],
                           noise_rms=4.0)
        await self.limit_run(spec, 3, b_latency=B_LATENCY_FULL)


# A 16-period capture of the six-path channel is held to this, because the model itself gives
# -41 to -49 dB there, and the use-case-1 error is judged on 256 periods
SHORT_CAPTURE_LIMIT_DB = -35.0
USE_CASE_PERIODS = 256


class TrackingLimitMemory(TrackingTest):
    """Use case 1 in a continuous tracking run at the limit, K = 4 code-memory codes, under the
    limit's backpressure.

    Every slot holds the transmitted 255-chip m-sequence, rotated and placed at its own base, so
    each code's CIR is the channel's shifted by the rotation. No capture may be dropped. Every
    record must keep the use-case-1 peak loss, and every 16 consecutive records, which add up to
    the use case's 256 periods because no period is dropped, must meet both use-case-1 figures.
    """

    length = 255
    captures = 32
    clock_ppm = 40.0
    carrier_hz = 250e3
    pull_in_periods = 160
    record_limit_db = SHORT_CAPTURE_LIMIT_DB
    bases = (15, 270, 525, 780)
    rotations = (0, 64, 129, 200)
    ring_slots = 128

    def placed_codes(self, code):
        """Memory slots and CODE_MEM values; slot k reads the code advanced by its rotation.
        Overlapping spans must agree chip for chip, which the check below confirms."""
        placed = np.zeros(1024, dtype=int)
        for base, rotation in zip(self.bases, self.rotations):
            placed[(base + np.arange(code.size)) % 1024] = np.roll(code, -rotation)
        slots = [programs.memory(base) for base in self.bases]
        values = programs.code_memory_registers(placed, base=0)
        for base, rotation, chips in zip(self.bases, self.rotations, programs.codes_of(slots, code.size, values)):
            if not np.array_equal(chips, np.roll(code, -rotation)):
                raise TestFailure(f"slot at base {base} does not read the code rotated by {rotation}")
        return slots, values

    def backpressure(self, codes):
        memory = self.env.memory.model
        fraction = (codes * records.payload_beats(records.RAW, self.length) + 2 + codes) / \
            (codes * self.length * math.ceil(self.length / 128))
        memory.w_ready = WindowPattern(self.env.rng, fraction)
        memory.aw_ready = ReadyPattern.for_fraction(self.env.rng, 0.5)
        memory.b_ready_latency = B_LATENCY_FULL
        memory.reorder = True
        self.logger.info(f"W ready {memory.w_ready.quota} of every {memory.w_ready.block} cycles against a need of "
                         f"{fraction:.3f}, B latency {B_LATENCY_FULL}")

    async def scenario(self):
        env = self.env
        length, codes = self.length, len(self.bases)
        periods = 2 * codes * math.ceil(length / 128)
        captures = int(cocotb.plusargs.get("captures", self.captures))
        window = USE_CASE_PERIODS // periods
        if captures < window:
            raise TestFailure(f"{captures} captures cannot hold {USE_CASE_PERIODS} periods")

        # Stimulus for the captures waited for, those STOP lets finish and the pull-in
        drift = Drift(self.clock_ppm, self.carrier_hz, length=length, periods=periods, captures=captures + 4,
                      pull_in_periods=self.pull_in_periods)
        code = drift.code
        slots, memory_values = self.placed_codes(code)
        self.backpressure(codes)
        await self.setup_ring(length, codes)
        env.ring.poll_cycles = 24
        await env.program(tracking_registers(length, slots, periods, floor=0b1111, extra=memory_values))
        words, _ = drift.words()
        origin = self.play(words)
        start = await self.start(reg.RUN_CONTINUOUS)
        await self.wait_records(captures, drift.beats + 40_000, poll=256)
        await env.regs.control(reg.STOP)
        await env.regs.wait_state(reg.STATE_IDLE, limit=4 * periods * length + 20_000, poll=64)
        await env.settle(limit=40_000)

        problems = await self.drop_problems()
        received = [env.collector.received[sequence] for sequence in env.collector.order]

        # Per record: header, exact rotations, per-code peak loss
        reference_peak = replace(drift, captures=1).zero_offset_amplitude()[0]
        aligned_records = []
        errors = []
        for record in received:
            header, taps = record_taps(record)
            try:
                self.check_header(header, periods)
            except TestFailure as error:
                problems.append(str(error))
            if header.codes != codes or header.flags & records.FLAG_NO_FLOOR:
                problems.append(f"record {header.sequence}: {header.codes} codes, flags {header.flag_names()}")
                continue
            aligned = [np.roll(tap, -rotation) for tap, rotation in zip(taps, self.rotations)]
            for index in range(1, codes):
                if not np.array_equal(aligned[index], aligned[0]):
                    problems.append(f"record {header.sequence}: code {index} is not code 0 rotated by "
                                    f"{self.rotations[index]} taps")
            figures = [drift_figures(drift, tap, reference_peak) for tap in aligned]
            errors.append(round(float(max(error for error, _ in figures)), 1))
            worst_loss = max(loss for _, loss in figures)
            if worst_loss > PEAK_LOSS_LIMIT_DB:
                problems.append(f"record {header.sequence}: peak loss {worst_loss:.3f} dB, limit "
                                f"{PEAK_LOSS_LIMIT_DB} dB")
            # A slip unit missing from one period costs a short capture several dB, which the
            # model's slipped captures show too, so those records are judged by the sums alone
            if errors[-1] > self.record_limit_db and not header.slips:
                problems.append(f"record {header.sequence}: error {errors[-1]} dB")
            aligned_records.append(aligned)
        self.logger.info(f"{len(received)} records of {periods} periods, worst code's error {errors} dB")

        # Use case 1 on every run of 256 consecutive periods
        long_drift = Drift(self.clock_ppm, self.carrier_hz, length=length, periods=USE_CASE_PERIODS)
        long_peak = long_drift.zero_offset_amplitude()[0]
        window_figures = []
        for first in range(len(aligned_records) - window + 1):
            for index in range(codes):
                taps = sum(record[index] for record in aligned_records[first:first + window])
                error, loss = drift_figures(long_drift, taps, long_peak)
                window_figures.append((error, loss))
                if error > ERROR_LIMIT_DB or loss > PEAK_LOSS_LIMIT_DB:
                    problems.append(f"records {first}..{first + window - 1}, code {index}: error {error:.1f} dB, "
                                    f"peak loss {loss:.3f} dB")
        if not window_figures:
            problems.append(f"{len(aligned_records)} good records, fewer than the {window} of one use-case-1 average")
        else:
            runs = len(aligned_records) - window + 1
            self.logger.info(f"use case 1 over {runs} runs of {window} records: worst error "
                             f"{max(error for error, _ in window_figures):.1f} dB, worst peak loss "
                             f"{max(loss for _, loss in window_figures):.3f} dB")

        # The model on the same words, for the log and the slip count
        model = drift.run_model(words[start - origin:])
        model_removed = [floor_removed_taps(capture.bins, code) for capture in model.captures]
        model_errors = [round(float(drift_figures(drift, taps, reference_peak)[0]), 1) for taps in model_removed]
        model_windows = [drift_figures(long_drift, sum(model_removed[first:first + window]), long_peak)[0]
                         for first in range(len(model_removed) - window + 1)]
        slips = [record.header.slips for record in received]
        model_slips = [len(capture.slips) for capture in model.captures[:len(received)]]
        self.logger.info(f"model: lock at period {model.run_period}, errors {model_errors} dB, worst error over "
                         f"{window} captures {max(model_windows, default=np.nan):.1f} dB")
        self.logger.info(f"slips {sum(slips)} in records {[i for i, s in enumerate(slips) if s]}, model "
                         f"{sum(model_slips)} in captures {[i for i, s in enumerate(model_slips) if s]}")
        if len(model.captures) < len(received):
            problems.append(f"the model has {len(model.captures)} captures on this stimulus, the block "
                            f"{len(received)}")
        if abs(sum(slips) - sum(model_slips)) > 1:
            problems.append(f"{sum(slips)} slips in the records, the model has {sum(model_slips)}")
        if problems:
            raise TestFailure("; ".join(problems[:8]) + (f"; {len(problems) - 8} more" if len(problems) > 8 else ""))

    async def drop_problems(self):
        """Consecutive sequence numbers from the first capture, and every drop counter at zero."""
        env = self.env
        order = env.collector.order
        problems = []
        if order != list(range(order[0], order[0] + len(order))) or order[0] != 0:
            problems.append(f"sequence numbers {order[:12]}... are not consecutive from 0")
        counters = {name: await env.regs.read(name) for name in
                    ("CAPTURES_STARTED", "CAPTURES_DROPPED", "RECORDS_PUBLISHED", "RECORDS_DISCARDED")}
        if counters["CAPTURES_DROPPED"] or counters["RECORDS_DISCARDED"]:
            problems.append(f"{counters['CAPTURES_DROPPED']} captures dropped and {counters['RECORDS_DISCARDED']} "
                            f"records discarded at the limit")
        if counters["CAPTURES_STARTED"] != len(order) or counters["RECORDS_PUBLISHED"] != len(order):
            problems.append(f"{counters['CAPTURES_STARTED']} captures started and {counters['RECORDS_PUBLISHED']} "
                            f"published, {len(order)} read")
        for sequence in order:
            header = env.collector.received[sequence].header
            if header.dropped or header.discarded:
                problems.append(f"record {sequence}: header counts {header.dropped} dropped and {header.discarded} "
                                f"discarded")
        if await env.regs.read("IRQ_STATUS") & reg.IRQ_DROP:
            problems.append("IRQ_STATUS.DROP set in a gap-free run")
        self.logger.info(f"records {order[0]}..{order[-1]}, counters {counters}")
        return problems


@pyuvm.test(**watchdog(400_000))
class TrackingLimit255Memory(TrackingLimitMemory):
    """N = 255, K = 4, P = 16, +40 ppm and +250 kHz, 32 captures."""


@pyuvm.test(**watchdog(900_000))
class TrackingLimit255MemoryMinus(TrackingLimitMemory):
    """The same at -40 ppm and -250 kHz for 330 captures, long enough for the elastic buffer to
    fill and slip at the limit."""

    captures = 330
    clock_ppm = -40.0
    carrier_hz = -250e3


@pyuvm.test(**watchdog(700_000))
class TrackingLimit1023Memory(TrackingLimitMemory):
    """N = 1023, K = 4, P = 64, +40 ppm and +250 kHz: captures long enough for every record to meet
    the use-case-1 error alone. The memory holds one 1023-chip m-sequence and its chip 0 again at
    chip 1023, so bases 0 and 1 give the code and the code advanced by one chip."""

    length = 1023
    captures = 6
    pull_in_periods = 120
    record_limit_db = ERROR_LIMIT_DB
    bases = (0, 1, 1, 0)
    rotations = (0, 1, 1, 0)
