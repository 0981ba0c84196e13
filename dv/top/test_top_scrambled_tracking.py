"""Scrambled captures along a run: tracking with the transmitter's pattern, slips, an abort and the
gap-free condition under backpressure."""

import math
from types import SimpleNamespace

import cocotb
import numpy as np
import pyuvm
from tbs_model import KIND_SCRAMBLED, Channel, Path, ScrambleSet, registers_of
from tbs_model.tracking import SIX_PATHS

import programs
import records
import registers as reg
import stimulus
from axi_memory import ReadyPattern
from env import TestFailure, watchdog
from pattern_run import PatternSpec, header_problems, period_cycle, random_key, start_pattern_run
from scrambled_channel import Burst, error_against, fit_zero_offset, place_bursts, raw_window, zero_offset_taps
from stimulus import Stream
from test_top_limit import B_LATENCY_FULL, WindowPattern
from test_top_scrambled import AFTER_COMMIT_CYCLES, PatternTest, case, plan_with
from track_env import ACQ_STATUS, ERROR_LIMIT_DB, TRACK_STATUS, TrackingTest, tracking_registers

LENGTH = 255
WINDOW_TAPS = 64
BLOCK_MASK = (1 << 128) - 1


def plusarg(name, default):
    return int(cocotb.plusargs.get(name, default))


def position_fields(counter, position):
    return (counter + position // 128) & BLOCK_MASK, position % 128


# Tracking with the transmitter's pattern
PERIODS = 4
PERIODIC = 4
BURST = 16
WINDOW_START = 8
BIN_OFFSET = 16
# The transmitter's keystream starts at this burst, and software is told when it goes out
EPOCH_BURST = 3
FAR_ANCHOR = 1 << 40
LOCK_BUDGET_CYCLES = 250_000
POLL_CYCLES = 128


class PatternTracking(TrackingTest):
    """The transmitter sends its m-sequence with bursts of 16 scrambled periods every 33 periods,
    at a random phase, before START. A pattern with its anchor out of reach is committed first, so
    that the bursts cost no lock. Once the block is locked and has reported a burst, software takes
    the anchor from MISS_RUN_START and the keystream's start time it was given, and commits it with
    the key and counter. Every later scrambled capture must carry its burst's keystream position, the
    match flag and a CIR within -45 dB of the model's zero-offset scrambled CIR, and no lock may be
    lost, no capture dropped and no burst reported again."""

    clock_ppm = 40.0
    carrier_hz = 250e3
    patterns = 8
    seed = 600

    async def scenario(self):
        env = self.env
        regs = env.regs
        self.problems = []
        patterns = plusarg("patterns", self.patterns)
        rng = np.random.default_rng(self.seed)
        slot = programs.mseq(8)
        code = np.asarray(slot.chips(LENGTH))
        guard = math.ceil((WINDOW_START + WINDOW_TAPS) / LENGTH)
        pattern = PERIODIC * PERIODS + BURST + guard
        period_cycles = LENGTH / 2
        key, early_key = random_key(rng), random_key(rng)
        counter = int(rng.integers(0, 1 << 62)) << 66 | int(rng.integers(0, 1 << 62))
        early_counter = int(rng.integers(0, 1 << 62))
        phase = int(rng.integers(0, pattern))
        stretch = 1 + self.clock_ppm * 1e-6

        # Transmitter: bursts from period `phase` on, under the early key before the epoch
        beats = LOCK_BUDGET_CYCLES + int((patterns + 4) * pattern * period_cycles)
        tx_periods = 2 * beats // LENGTH + 4
        bursts = []
        number = 0
        while (phase + number * pattern + BURST) * LENGTH <= tx_periods * LENGTH:
            first = (phase + number * pattern) * LENGTH
            if number < EPOCH_BURST:
                bursts.append(Burst(first, early_key, early_counter, number * BURST * LENGTH, BURST * LENGTH))
            else:
                bursts.append(Burst(first, key, counter, (number - EPOCH_BURST) * BURST * LENGTH, BURST * LENGTH))
            number += 1
        tx = place_bursts(np.resize(code, tx_periods * LENGTH), bursts)
        channel = Channel(paths=list(SIX_PATHS), clock_ppm=self.clock_ppm, carrier_offset_hz=self.carrier_hz,
                          carrier_phase=float(rng.uniform(0, 2 * np.pi)))
        words = stimulus.transmitters([(tx, channel)], beats)

        # The pattern with an anchor out of reach, before START
        first_set = ScrambleSet(enable=True, periodic=PERIODIC, burst=BURST, window_start=WINDOW_START,
                                anchor=FAR_ANCHOR)
        values = tracking_registers(LENGTH, [slot], PERIODS, floor=0b01,
                                    extra={reg.offset("BIN_OFFSET"): BIN_OFFSET})
        values.update(registers_of(first_set))
        await self.setup_ring(LENGTH, 1)
        await env.program(values)
        if await regs.status() & reg.COMMIT_ERROR:
            raise TestFailure("the tracking set with a pattern was refused")
        await regs.write("IRQ_ENABLE", reg.IRQ_RECORD | reg.IRQ_MISS_RUN | reg.IRQ_LOCK_LOST)
        await env.ticker.wait(AFTER_COMMIT_CYCLES)
        origin = self.play(words)
        await self.start(reg.RUN_CONTINUOUS)
        self.logger.info(f"{self.clock_ppm:+} ppm, {self.carrier_hz:+} Hz, pattern of {pattern} periods, transmitter "
                         f"phase {phase}, keystream from burst {EPOCH_BURST}")

        # Lock, then a report as long as a burst
        reports = []
        deadline = env.ticker.cycle + LOCK_BUDGET_CYCLES
        state = None
        while True:
            status = await regs.status()
            state = reg.status_state(status)
            irq_status = await regs.read("IRQ_STATUS")
            if irq_status & reg.IRQ_MISS_RUN:
                line = int(env.dut.irq.value)
                start_lo = await regs.read("MISS_RUN_START_LO")
                start_hi = await regs.read("MISS_RUN_START_HI")
                length_word = await regs.read("MISS_RUN_LENGTH")
                await regs.write("IRQ_STATUS", reg.IRQ_MISS_RUN)
                report = (env.ticker.cycle, start_hi << 32 | start_lo, length_word & 0xFFFF, length_word >> 16, state)
                reports.append(report)
                self.logger.info(f"miss run reported at cycle {report[0]}: start {report[1]}, length {report[2]}, "
                                 f"report {report[3]}, state {state}, irq {line}")
                if not line:
                    self.problems.append(f"IRQ_STATUS.MISS_RUN set and enabled, irq low at cycle {report[0]}")
            if irq_status & reg.IRQ_LOCK_LOST:
                raise TestFailure(f"lock lost during pull-in at cycle {env.ticker.cycle} (IRQ_STATUS {irq_status:#x})")
            burst_like = [r for r in reports if r[2] in (BURST, BURST + 1)]
            if state == reg.STATE_RUN and burst_like:
                break
            if env.ticker.cycle > deadline:
                raise TestFailure(f"state {state} and reports {[(r[1], r[2]) for r in reports]} after "
                                  f"{LOCK_BUDGET_CYCLES} cycles, no lock with a burst's report")
            await env.ticker.wait(POLL_CYCLES)
        if env.ticker.cycle > origin + beats - (patterns + 3) * pattern * period_cycles:
            raise TestFailure("locked too late for the stimulus")
        report = burst_like[-1]

        # Software: the burst starts D chips into the run period before the one of its first miss
        run_lo = await regs.read("RUN_PERIOD_LO")
        read_cycle = env.ticker.cycle
        run_period = (await regs.read("RUN_PERIOD_HI")) << 32 | run_lo
        base = report[1] - (1 if BIN_OFFSET else 0)
        epoch_cycle = origin + bursts[EPOCH_BURST].first_chip / 2 - BIN_OFFSET / 2
        base_cycle = read_cycle + (base - run_period) * period_cycles
        anchor = base + round((epoch_cycle - base_cycle) / (pattern * period_cycles)) * pattern
        if anchor < 0:
            raise TestFailure(f"anchor {anchor} before the run start")
        final_set = ScrambleSet(enable=True, periodic=PERIODIC, burst=BURST, window_start=WINDOW_START,
                                anchor=anchor, key=key, counter=counter)
        await regs.write_all(registers_of(final_set))
        await regs.commit()
        committed = env.ticker.cycle
        status = await regs.status()
        if status & reg.COMMIT_ERROR:
            raise TestFailure(f"the anchor's commit was refused (STATUS {status:#x})")
        if not status & reg.COMMIT_PENDING:
            self.problems.append(f"COMMIT_PENDING clear right after the anchor's commit (STATUS {status:#x})")
        self.logger.info(f"RUN_PERIOD {run_period} at cycle {read_cycle}, anchor {anchor} committed at cycle "
                         f"{committed}, {(run_period - anchor) / pattern:.1f} patterns behind")

        # Records until `patterns` scrambled ones have arrived
        collector = env.collector
        limit = env.ticker.cycle + (patterns + 3) * pattern * period_cycles + 20_000
        first_scrambled_reports = None
        while True:
            scrambled = [sequence for sequence in collector.order
                         if collector.received[sequence].header.scrambled]
            if scrambled and first_scrambled_reports is None:
                first_scrambled_reports = (await regs.read("MISS_RUN_LENGTH")) >> 16
            if len(scrambled) >= patterns:
                break
            if env.ticker.cycle > limit:
                raise TestFailure(f"{len(scrambled)} scrambled records of {patterns} by cycle {env.ticker.cycle} "
                                  f"(state {reg.status_state(await regs.status())})")
            await env.ticker.wait(1024)
        status = await regs.status()
        irq_status = await regs.read("IRQ_STATUS")
        last_reports = (await regs.read("MISS_RUN_LENGTH")) >> 16
        dropped = await regs.read("CAPTURES_DROPPED")
        track = await regs.read(TRACK_STATUS)
        acq = await regs.read(ACQ_STATUS)
        await regs.control(reg.STOP)
        await regs.wait_state(reg.STATE_IDLE, limit=int(pattern * period_cycles) + 20_000)
        await env.settle(limit=60_000)

        if reg.status_state(status) != reg.STATE_RUN:
            self.problems.append(f"state {reg.status_state(status)} at the end, not RUN")
        if irq_status & reg.IRQ_LOCK_LOST:
            self.problems.append(f"IRQ_STATUS {irq_status:#x}: lock lost")
        if dropped:
            self.problems.append(f"{dropped} captures dropped")
        if last_reports != first_scrambled_reports:
            self.problems.append(f"miss runs reported went from {first_scrambled_reports} to {last_reports} once "
                                 f"scrambled captures had begun")
        self.logger.info(f"end: TRACK_STATUS {track:#x}, ACQ_STATUS {acq:#x}, reports {last_reports}")
        self.check_records(collector, bursts, tx, origin, stretch, guard, pattern, key, counter)
        if self.problems:
            raise TestFailure(f"{len(self.problems)} problems, first: {self.problems[0]}")

    def check_records(self, collector, bursts, tx, origin, stretch, guard, pattern, key, counter):
        low, high = self.env.scoreboard.time_zero_window
        time_zero = (low + high) / 2
        burst_cycles = np.array([origin + burst.first_chip * stretch / 2 for burst in bursts])
        scrambled_sequences = []
        errors = []
        for sequence in collector.order:
            record = collector.received[sequence]
            header = record.header
            if header.flags & records.FLAG_LOCK_LOST:
                self.problems.append(f"record {sequence} carries the lock-lost flag")
            if not header.scrambled:
                if scrambled_sequences and header.missed:
                    self.problems.append(f"record {sequence}: {header.missed} missed periods after the anchor")
                if scrambled_sequences and header.periods != PERIODS:
                    self.problems.append(f"record {sequence}: periodic with {header.periods} periods done")
                continue
            scrambled_sequences.append(sequence)

            # The burst this capture holds, from its timestamp
            start = time_zero + header.timestamp / 128
            offsets = start + BIN_OFFSET * stretch / 2 - burst_cycles
            number = int(np.argmin(np.abs(offsets)))
            slot = number - EPOCH_BURST
            if abs(offsets[number]) > 2 or slot < 0:
                self.problems.append(f"record {sequence}: capture at cycle {start:.1f} lies {offsets[number]:+.1f} "
                                     f"cycles from burst {number}, not on a keystream burst")
                continue
            position = slot * BURST * LENGTH
            want = (1, 1, BURST + guard, *position_fields(counter, position), 1)
            got = (header.kind, header.codes, header.periods, header.ks_block, header.ks_bit, header.match)
            if got != want:
                self.problems.append(f"record {sequence} (burst {number}): (kind, K, periods, block, bit, match) "
                                     f"{got}, expected {want}")
            _, taps = raw_window(record)
            burst = bursts[number]
            error, delta, _ = fit_zero_offset(taps, lambda delta: zero_offset_taps(
                tx, burst, list(SIX_PATHS), BIN_OFFSET, WINDOW_START, LENGTH, guard, delta), span=1.5, coarse=13)
            errors.append(error)
            self.logger.info(f"record {sequence}: burst {number}, slot {slot}, {offsets[number]:+.2f} cycles, "
                             f"error {error:.1f} dB at {delta:+.3f} chip, {header.slips} slips")
            if error > ERROR_LIMIT_DB:
                self.problems.append(f"record {sequence} (burst {number}): error {error:.1f} dB against the model's "
                                     f"zero-offset scrambled CIR, limit {ERROR_LIMIT_DB} dB")
        gaps = {later - earlier for earlier, later in zip(scrambled_sequences, scrambled_sequences[1:])}
        if gaps - {PERIODIC + 1}:
            self.problems.append(f"scrambled records {scrambled_sequences} are not every {PERIODIC + 1} records")
        if errors:
            self.logger.info(f"{len(errors)} scrambled records, error {min(errors):.1f} to {max(errors):.1f} dB")


@pyuvm.test(**watchdog(500_000))
class PatternTrackingPlus(PatternTracking):
    """+40 ppm and +250 kHz, eight patterns after the anchor."""


@pyuvm.test(**watchdog(500_000))
class PatternTrackingMinus(PatternTracking):
    """-40 ppm and -250 kHz, eight patterns after the anchor."""

    clock_ppm = -40.0
    carrier_hz = -250e3
    seed = 601


@pyuvm.test(**watchdog(1_200_000))
class PatternTrackingPlusFull(PatternTracking):
    """+40 ppm and +250 kHz, 100 patterns."""

    patterns = 100


@pyuvm.test(**watchdog(1_200_000))
class PatternTrackingMinusFull(PatternTracking):
    """-40 ppm and -250 kHz, 100 patterns."""

    clock_ppm = -40.0
    carrier_hz = -250e3
    seed = 601
    patterns = 100


# A scrambled capture that slips
SLIP_BURST = 32
# Chips arrive 0.1% faster than two a cycle, so the elastic buffer fills within four captures
SLIP_STEP = round(2 * (1 - 1e-3) * (1 << 32))


@pyuvm.test(**watchdog(120_000))
class SlipsInScrambledCaptures(TrackingTest):
    """Shared reference, N = 255, A = 0, P_S = 32, and a timing step 0.1% short of 2.0 that the
    transmitter's clock matches, so chips arrive faster than the accumulator side takes them and
    the elastic buffer slips units in the later captures. The slipped chips are missing from the
    sums, but the code must stay aligned: every scrambled CIR after the first is held to -45 dB
    against the model's zero-offset CIR of its burst, at delay 0 and with only the gain fitted."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        rng = np.random.default_rng(620)
        scramble = ScrambleSet(enable=True, periodic=0, burst=SLIP_BURST, window_start=0, anchor=2,
                               key=random_key(rng), counter=int(rng.integers(0, 1 << 62)))
        paths = [Path(6.0, 40 + 0j), Path(9.5, 12j)]
        spec = PatternSpec(LENGTH, 2, scramble, noise_rms=0.0)
        plan = plan_with(spec, 6, after=0)
        code = spec.code()
        guard = scramble.guard(LENGTH)
        total = plan[-1].start_period + plan[-1].periods + 4
        bursts = {index: Burst(planned.start_period * LENGTH, scramble.key, scramble.counter, planned.position,
                               SLIP_BURST * LENGTH)
                  for index, planned in enumerate(plan) if planned.kind == KIND_SCRAMBLED}
        tx = place_bursts(np.resize(code, total * LENGTH), bursts.values())
        stretch = SLIP_STEP / (1 << 32) / 2
        channel = Channel(paths=paths, clock_ppm=(stretch - 1) * 1e6)
        beats = int(total * LENGTH * stretch / 2) + 64
        words = stimulus.transmitters([(tx, channel)], beats)

        values = spec.registers()
        values[reg.offset("TIMING_STEP_HI")] = SLIP_STEP >> 32
        values[reg.offset("TIMING_STEP_LO")] = SLIP_STEP & 0xFFFFFFFF
        await self.env.ring.configure(self.ring_base, spec.record_limit(), self.ring_slots)
        env.ring.run()
        await env.program(values)
        if await regs.status() & reg.COMMIT_ERROR:
            raise TestFailure("the set with a short timing step was refused")
        await env.ticker.wait(AFTER_COMMIT_CYCLES)

        # START with adc_valid low, then the transmitter from the run's first beat
        await regs.write("RUN_CONTROL", reg.RUN_COUNTED)
        await regs.write("CAPTURE_COUNT", len(plan))
        env.converter.play(None)
        await regs.control(reg.START)
        await regs.wait_state(reg.STATE_RUN)
        origin = env.ticker.cycle + 3
        env.converter.play(Stream(words, np.ones(words.size, dtype=bool), origin))
        received = await self.wait_records(len(plan), beats + 20_000)
        await regs.wait_state(reg.STATE_IDLE, limit=20_000)
        slip_total = await regs.read("SLIP_TOTAL")
        dropped = await regs.read("CAPTURES_DROPPED")
        irq_status = await regs.read("IRQ_STATUS")
        await env.settle()

        by_sequence = {record.header.sequence: record for record in received}
        first = received[0].header.sequence
        self.problems = header_problems(SimpleNamespace(plan=plan, sequence_start=first), by_sequence)
        slipped_checked = 0
        total_slips = 0
        for index, record in enumerate(received):
            header = record.header
            total_slips += header.slips
            if index not in bursts:
                continue
            _, taps = raw_window(record)
            reference = zero_offset_taps(tx, bursts[index], paths, 0, 0, LENGTH, guard)
            ratio, gain = error_against(taps, reference)
            error = 10 * np.log10(ratio)
            self.logger.info(f"record {header.sequence}: {header.slips} slips, error {error:.1f} dB, gain {gain:.4f}")
            if index == min(bursts):
                continue
            if error > ERROR_LIMIT_DB:
                self.problems.append(f"record {header.sequence}: {header.slips} slips, error {error:.1f} dB against "
                                     f"the model's zero-offset CIR, limit {ERROR_LIMIT_DB} dB")
            slipped_checked += header.slips > 0
        if not slipped_checked:
            self.problems.append("no checked scrambled capture slipped, so the test did not reach its case")
        if slip_total != total_slips:
            self.problems.append(f"SLIP_TOTAL {slip_total}, the records hold {total_slips}")
        if total_slips and not irq_status & reg.IRQ_SLIP:
            self.problems.append(f"IRQ_STATUS {irq_status:#x} without SLIP")
        if dropped:
            self.problems.append(f"{dropped} captures dropped")
        self.logger.info(f"{slipped_checked} checked scrambled records slipped, {total_slips} slips in all")
        if self.problems:
            raise TestFailure(f"{len(self.problems)} problems, first: {self.problems[0]}")


# Abort in a scrambled capture
@pyuvm.test(**watchdog(100_000))
class AbortInScrambledCapture(PatternTest):
    """N = 31, P = 4, A = 1, P_S = 8, D0 = 5: ABORT halfway through the second scrambled capture, then a
    new run. The captures before it give their records, the aborted one none, and the new run's
    slots and keystream positions start again from its run start, so its records match the plan
    from run period 0 byte for byte."""

    async def scenario(self):
        env = self.env
        board = env.scoreboard
        board.gap_policy = "skip"
        rng = np.random.default_rng(630)
        spec = case(rng, 31, 4, 1, 8, 5, anchor=3, seed=63)
        span = spec.scramble.span(spec.length)
        await self.setup_ring(spec.record_limit())
        plan = plan_with(spec, 4)
        total = plan[-1].start_period + plan[-1].periods + 2
        await self.program(spec.registers())
        run = await start_pattern_run(env, spec.stream_factory(plan, total), plan, kind=reg.RUN_CONTINUOUS)
        scrambled = [index for index, planned in enumerate(plan) if planned.kind == KIND_SCRAMBLED]
        target = scrambled[1]
        middle = period_cycle(run, spec.length, plan[target].start_period + span // 2)
        end = period_cycle(run, spec.length, plan[target].start_period + span)
        await env.ticker.until(middle)
        await env.regs.control(reg.ABORT)
        if env.ticker.cycle >= end - 8:
            raise TestFailure("the abort landed too late")
        await env.regs.wait_state(reg.STATE_IDLE, limit=400)
        run.count = target + 1
        for sequence in range(run.sequence_start + target, run.sequence_start + len(plan)):
            board.expected.pop(sequence, None)
        env.sequence = run.sequence_start + target + 1
        await env.wait_records(range(run.sequence_start, run.sequence_start + target), 6000)
        self.problems += header_problems(SimpleNamespace(plan=plan[:target], sequence_start=run.sequence_start),
                                         board.received)

        # A new run: positions restart with the run
        again = plan_with(spec, 3)
        total = again[-1].start_period + again[-1].periods + 2
        second = await start_pattern_run(env, spec.stream_factory(again, total), again)

        # Run to the end whatever the scoreboard finds, so that every record of the new run is judged
        board.max_errors = 1 << 20
        await self.run_out(second, total * spec.length // 2 + 8000, poll=128)
        wrong = sorted({int(error.split()[1]) for error in board.errors if error.startswith("record ")})
        self.logger.info(f"records that differ from the model: {wrong}, scrambled ones of the new run at "
                         f"{[second.sequence_start + i for i, p in enumerate(again) if p.kind == KIND_SCRAMBLED]}")
        self.problems += header_problems(second, board.received)
        if run.sequence_start + target in board.received:
            self.problems.append("the aborted scrambled capture produced a record")
        first_scrambled = board.received[second.sequence_start + [i for i, p in enumerate(again)
                                                                  if p.kind == KIND_SCRAMBLED][0]].header
        if (first_scrambled.ks_block, first_scrambled.ks_bit) != position_fields(spec.scramble.counter, 0):
            self.problems.append(f"the new run's first scrambled record starts at block {first_scrambled.ks_block:#x} "
                                 f"bit {first_scrambled.ks_bit}, not at position 0")
        dropped = await env.regs.read("CAPTURES_DROPPED")
        if dropped:
            self.problems.append(f"{dropped} captures dropped")
        self.finish()


# Gap-free scrambled captures under backpressure
def pattern_fraction(spec):
    """W share of one pattern: A x B + 4 + beats(64 taps) beats in T x N / 2 cycles."""
    scramble = spec.scramble
    periodic = records.record_size(spec.fmt, spec.length, 1, spacing=spec.spacing) // 16
    scrambled = records.scrambled_record_size(spec.fmt, spec.spacing) // 16
    return (scramble.periodic * periodic + scrambled) / (scramble.pattern(spec.length, spec.periods) * spec.length / 2)


def result_bank_margin(spec):
    """(P_S + G) N / 2 - (C + 64), C = K ceil(N/2) ceil(N/128) for the periodic capture before."""
    scramble = spec.scramble
    correlation = math.ceil(spec.length / 2) * math.ceil(spec.length / 128)
    return scramble.span(spec.length) * spec.length / 2 - (correlation + 64)


@pyuvm.test(**watchdog(150_000))
class GapFreeScrambled(PatternTest):
    """Scrambled captures at the result bank's limit, N = 15 (P_S = 5, G = 5, 75 cycles against 72)
    and N = 31 (P_S = 3, G = 3, 93 against 80), with the periodic captures at their own limit P = 2,
    raw records, W ready for ceil(256 f) cycles in a row of every 256 with f the pattern's share, B
    within 64 cycles and AW at half rate. Every capture must give its record, none dropped."""

    ring_slots = 128

    async def scenario(self):
        env = self.env
        memory = env.memory.model
        board = env.scoreboard
        board.toa_refusal = "limit"
        rng = np.random.default_rng(640)
        specs = [case(rng, 15, 2, 2, 5, 0, anchor=3, seed=64), case(rng, 31, 2, 1, 3, 0, anchor=3, seed=65)]
        await self.setup_ring(max(spec.record_limit() for spec in specs), self.ring_slots)
        env.ring.poll_cycles = 24
        for spec in specs:
            fraction = pattern_fraction(spec)
            margin = result_bank_margin(spec)
            if margin < 0:
                raise TestFailure(f"N = {spec.length}: the case is outside the gap-free condition ({margin} cycles)")
            memory.w_ready = WindowPattern(env.rng, fraction)
            memory.aw_ready = ReadyPattern.for_fraction(env.rng, 0.5)
            memory.b_ready_latency = B_LATENCY_FULL
            memory.reorder = True
            self.logger.info(f"N = {spec.length}, A = {spec.scramble.periodic}, P_S = {spec.scramble.burst}: result "
                             f"bank margin {margin} cycles, W ready {memory.w_ready.quota} of 256 for f = "
                             f"{fraction:.3f}")
            plan = plan_with(spec, 40, after=0)
            total = plan[-1].start_period + plan[-1].periods + 2
            await self.program(spec.registers())
            run = await start_pattern_run(env, spec.stream_factory(plan, total), plan)
            limit = total * spec.length // 2 + 8000
            await env.wait_records(range(run.sequence_start, run.sequence_start + run.count), limit)
            await env.regs.wait_state(reg.STATE_IDLE, limit=limit)
            self.problems += header_problems(run, board.received)
            memory.w_ready = ReadyPattern(env.rng)
            await env.settle(400)
        dropped = await env.regs.read("CAPTURES_DROPPED")
        discarded = await env.regs.read("RECORDS_DISCARDED")
        irq_status = await env.regs.read("IRQ_STATUS")
        if dropped or discarded or irq_status & reg.IRQ_DROP:
            self.problems.append(f"{dropped} captures dropped and {discarded} records discarded "
                                 f"(IRQ_STATUS {irq_status:#x})")
        self.finish()
