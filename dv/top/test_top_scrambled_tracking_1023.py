"""Tracking with the transmitter's pattern at N = 1023, P at the gap-free limit and P_S = 1."""

import math

import cocotb
import numpy as np
import pyuvm
from tbs_model import Channel, ScrambleSet, registers_of
from tbs_model.tracking import SIX_PATHS

import programs
import records
import registers as reg
import stimulus
from env import TestFailure, watchdog
from pattern_run import random_key
from scrambled_channel import Burst, fit_zero_offset, place_bursts, raw_window, zero_offset_taps
from test_top_scrambled import AFTER_COMMIT_CYCLES
from track_env import ACQ_EVENTS, ACQ_PHASE, ACQ_STATUS, ERROR_LIMIT_DB, TRACK_STATUS, TrackingTest, tracking_registers

LENGTH = 1023
DEGREE = 10
WINDOW_TAPS = 64
BLOCK_MASK = (1 << 128) - 1

# P_min = 2 K ceil(N/128) for one code in chip spacing
PERIODS = 2 * math.ceil(LENGTH / 128)
BURST = 1
WINDOW_START = 0
# Paths land at taps 8 to 18 of the window, clear of the noise taps 32 to 63
BIN_OFFSET = 8
# The transmitter's keystream starts at this burst, and software is told when it goes out
EPOCH_BURST = 3
FAR_ANCHOR = 1 << 40
LOCK_BUDGET_CYCLES = 250_000
POLL_CYCLES = 256


def plusarg(name, default):
    return int(cocotb.plusargs.get(name, default))


def position_fields(counter, position):
    return (counter + position // 128) & BLOCK_MASK, position % 128


class PatternTracking1023(TrackingTest):
    """The transmitter sends a 1023-chip m-sequence with one scrambled period every T = A P + 2
    periods, at a random phase, before START. A pattern with its anchor out of reach is committed
    first. Once the block is locked and has reported a burst, software takes the anchor from
    MISS_RUN_START and the keystream's start time it was given, and commits it with the key and
    counter. After that every scrambled capture must carry its burst's keystream position and the
    match flag, its CIR must be within -45 dB of the model's zero-offset scrambled CIR, and every
    periodic capture must close with no missed period and flag 8 clear, because the guard period
    holds the burst's last chips. No lock may be lost in RUN and no capture dropped. A loss in
    PULL_IN restarts the search, as the spec allows, and is counted and logged."""

    clock_ppm = 40.0
    carrier_hz = 250e3
    periodic = 1
    patterns = 4
    seed = 700

    async def scenario(self):
        env = self.env
        regs = env.regs
        self.problems = []
        patterns = plusarg("patterns", self.patterns)
        rng = np.random.default_rng(self.seed)
        slot = programs.mseq(DEGREE)
        code = np.asarray(slot.chips(LENGTH))
        guard = math.ceil((WINDOW_START + WINDOW_TAPS) / LENGTH)
        pattern = self.periodic * PERIODS + BURST + guard
        period_cycles = LENGTH / 2
        key, early_key = random_key(rng), random_key(rng)
        counter = int(rng.integers(0, 1 << 62)) << 66 | int(rng.integers(0, 1 << 62))
        early_counter = int(rng.integers(0, 1 << 62))
        phase = int(rng.integers(0, pattern))
        stretch = 1 + self.clock_ppm * 1e-6

        # Result bank: the drain waits for the periodic correlation, the next burst ends a pattern later
        correlation = math.ceil(LENGTH / 2) * math.ceil(LENGTH / 128)
        drain_done = correlation + 64
        next_end = pattern * period_cycles
        self.logger.info(f"N = {LENGTH}, P = {PERIODS}, A = {self.periodic}, P_S = {BURST}, G = {guard}, T = "
                         f"{pattern}: drain done {drain_done} cycles after a scrambled capture's start, the next "
                         f"one ends after {next_end:.0f}")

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
        first_set = ScrambleSet(enable=True, periodic=self.periodic, burst=BURST, window_start=WINDOW_START,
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
        losses = []
        deadline = env.ticker.cycle + LOCK_BUDGET_CYCLES
        run_cycle = None
        last_state = None
        while True:
            status = await regs.status()
            state = reg.status_state(status)
            if state != last_state:
                acq = await regs.read(ACQ_STATUS)
                events = await regs.read(ACQ_EVENTS)
                acquired = await regs.read(ACQ_PHASE)
                self.logger.info(f"state {state} at cycle {env.ticker.cycle} ({env.ticker.cycle - origin} after the "
                                 f"stimulus began): ACQ_STATUS {acq:#x}, ACQ_EVENTS {events:#x}, ACQ_PHASE "
                                 f"{acquired & 0x7FF}")
                last_state = state
            if state == reg.STATE_RUN and run_cycle is None:
                run_cycle = env.ticker.cycle
            irq_status = await regs.read("IRQ_STATUS")
            if irq_status & reg.IRQ_MISS_RUN:
                start_lo = await regs.read("MISS_RUN_START_LO")
                start_hi = await regs.read("MISS_RUN_START_HI")
                length_word = await regs.read("MISS_RUN_LENGTH")
                await regs.write("IRQ_STATUS", reg.IRQ_MISS_RUN)
                report = (env.ticker.cycle, start_hi << 32 | start_lo, length_word & 0xFFFF, length_word >> 16, state)
                reports.append(report)
                self.logger.info(f"miss run reported at cycle {report[0]}: start {report[1]}, length {report[2]}, "
                                 f"report {report[3]}, state {state}")

            # A loss before RUN restarts the search, which the spec allows, so it is counted and reported
            if irq_status & reg.IRQ_LOCK_LOST:
                if run_cycle is not None:
                    raise TestFailure(f"lock lost in RUN before the anchor, at cycle {env.ticker.cycle}")
                losses.append(env.ticker.cycle)
                reports = []
                await regs.write("IRQ_STATUS", reg.IRQ_LOCK_LOST)
                self.logger.warning(f"lock lost before RUN at cycle {env.ticker.cycle} "
                                    f"({env.ticker.cycle - origin} after the stimulus began)")
            burst_like = [r for r in reports if r[2] in (BURST, BURST + 1) and r[4] == reg.STATE_RUN]
            if burst_like:
                break
            if env.ticker.cycle > deadline:
                raise TestFailure(f"state {state} and reports {[(r[1], r[2]) for r in reports]} after "
                                  f"{LOCK_BUDGET_CYCLES} cycles, no lock with a burst's report")
            await env.ticker.wait(POLL_CYCLES)
        self.logger.info(f"RUN at cycle {run_cycle}, {run_cycle - origin} cycles after the stimulus began, "
                         f"{len(losses)} losses before it")
        self.losses = losses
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
        final_set = ScrambleSet(enable=True, periodic=self.periodic, burst=BURST, window_start=WINDOW_START,
                                anchor=anchor, key=key, counter=counter)
        await regs.write_all(registers_of(final_set))
        await regs.commit()
        committed = env.ticker.cycle
        status = await regs.status()
        if status & reg.COMMIT_ERROR:
            raise TestFailure(f"the anchor's commit was refused (STATUS {status:#x})")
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

        # One more pattern, so that the periodic captures after the last burst are judged too
        await env.ticker.wait(int(pattern * period_cycles) + 4096)
        status = await regs.status()
        irq_status = await regs.read("IRQ_STATUS")
        last_reports = (await regs.read("MISS_RUN_LENGTH")) >> 16
        dropped = await regs.read("CAPTURES_DROPPED")
        track = await regs.read(TRACK_STATUS)
        acq = await regs.read(ACQ_STATUS)
        await regs.control(reg.STOP)
        await regs.wait_state(reg.STATE_IDLE, limit=int(pattern * period_cycles) + 20_000)
        await env.settle(limit=80_000)

        if reg.status_state(status) != reg.STATE_RUN:
            self.problems.append(f"state {reg.status_state(status)} at the end, not RUN")
        if irq_status & reg.IRQ_LOCK_LOST:
            self.problems.append(f"IRQ_STATUS {irq_status:#x}: lock lost")
        if dropped:
            self.problems.append(f"{dropped} captures dropped")
        if last_reports != first_scrambled_reports:
            self.problems.append(f"miss runs reported went from {first_scrambled_reports} to {last_reports} once "
                                 f"scrambled captures had begun")
        self.logger.info(f"end: TRACK_STATUS {track:#x}, ACQ_STATUS {acq:#x}, reports {last_reports}, "
                         f"CAPTURES_DROPPED {dropped}, {len(self.losses)} losses before RUN")
        self.check_records(collector, bursts, tx, origin, stretch, guard, counter, patterns)
        if self.problems:
            for problem in self.problems:
                self.logger.error(problem)
            raise TestFailure(f"{len(self.problems)} problems, first: {self.problems[0]}")

    def check_records(self, collector, bursts, tx, origin, stretch, guard, counter, patterns):
        low, high = self.env.scoreboard.time_zero_window
        time_zero = (low + high) / 2
        burst_cycles = np.array([origin + burst.first_chip * stretch / 2 for burst in bursts])
        scrambled_sequences = []
        periodic_checked = 0
        missed_before = 0
        errors = []
        order = collector.order
        for before, after in zip(order, order[1:]):
            if after != before + 1:
                self.problems.append(f"record {after} follows record {before}")
        for sequence in order:
            record = collector.received[sequence]
            header = record.header
            if header.flags & records.FLAG_LOCK_LOST:
                self.problems.append(f"record {sequence} carries the lock-lost flag")
            if header.dropped or header.flags & records.FLAG_DROPPED:
                self.problems.append(f"record {sequence}: {header.dropped} captures dropped before it")
            if not header.scrambled:
                if not scrambled_sequences:
                    missed_before += header.missed
                    self.logger.info(f"record {sequence} before the anchor: {header.missed} missed periods, flags "
                                     f"{header.flag_names()}")
                    continue
                periodic_checked += 1
                if header.missed or header.flags & records.FLAG_MISS_RUN:
                    self.problems.append(f"record {sequence}: {header.missed} missed periods, flags "
                                         f"{header.flag_names()} after the anchor")
                if header.periods != PERIODS:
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
        # The burst reported in RUN before the anchor lay in a periodic capture, whose record counts it
        if not missed_before:
            self.problems.append("no periodic record before the anchor counts the reported burst's missed period")
        gaps = {later - earlier for earlier, later in zip(scrambled_sequences, scrambled_sequences[1:])}
        if gaps - {self.periodic + 1}:
            self.problems.append(f"scrambled records {scrambled_sequences} are not every {self.periodic + 1} records")
        if len(scrambled_sequences) < patterns:
            self.problems.append(f"{len(scrambled_sequences)} scrambled records, {patterns} wanted")
        if periodic_checked < patterns * self.periodic:
            self.problems.append(f"{periodic_checked} periodic records after the first scrambled one, at least "
                                 f"{patterns * self.periodic} wanted")
        self.logger.info(f"{len(order)} records, {len(scrambled_sequences)} scrambled, {periodic_checked} periodic "
                         f"after the first scrambled one")
        if errors:
            self.logger.info(f"scrambled error {min(errors):.1f} to {max(errors):.1f} dB")


@pyuvm.test(**watchdog(1_000_000))
class PatternTracking1023Plus(PatternTracking1023):
    """+40 ppm and +250 kHz, A = 1, four patterns after the anchor."""


@pyuvm.test(**watchdog(1_500_000))
class PatternTracking1023PlusFull(PatternTracking1023):
    """+40 ppm and +250 kHz, A = 1, 100 patterns after the anchor."""

    patterns = 100
