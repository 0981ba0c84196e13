"""Scrambler commits just before consecutive slots, each capture bit-exact under the set in force when it started."""

import copy

import numpy as np
import pyuvm
from tbs_model import KIND_SCRAMBLED, ScrambleSet, registers_of

import records
import registers as reg
from env import TestFailure, watchdog
from pattern_run import PatternSpec, period_cycle, random_key, start_pattern_run
from test_top_scrambled import HOLD_CYCLES, CommittedSetsTest, shifted_paths

# A capture's start decision lies this many cycles after its first beat at the port, or up to one
# before it, and a commit acts up to 8 cycles before its B response (the chain and COMMIT bounds
# of the scrambled tests)
DECISION_AFTER_PORT = range(-1, 41)

LENGTH = 31
PERIODS = 8
PERIODIC = 1
BURST = 2
ANCHOR = 3
NOISE_START = 20
NOISE_LOG2 = 3


def in_force(commits, decision):
    """Index of the set in force at a start decision, from (cycle, index) commits in time order.

    The previous set stays in force in the cycle of a commit and the 128 cycles after it. A second
    commit in that time restarts the hold, and the set it completes takes effect after the new one.
    """
    current = 0
    pending = None
    hold_end = None
    for cycle, index in commits:
        if cycle > decision:
            break
        if pending is not None and cycle > hold_end:
            current = pending
        pending = index
        hold_end = cycle + HOLD_CYCLES
    if pending is not None and decision > hold_end:
        current = pending
    return current


class HoldTest(CommittedSetsTest):
    """A continuous run with a pattern of N = 31, P = 8, per-tap float, A = 1, P_S = 2, D0 = 0
    (G = 3, T = 13), anchor 3, and commits of a new SCR_COUNTER3 aimed at cycles before slots."""

    ring_slots = 64

    def base_set(self, rng):
        return ScrambleSet(enable=True, periodic=PERIODIC, burst=BURST, window_start=0, noise_start=NOISE_START,
                           noise_log2=NOISE_LOG2, anchor=ANCHOR, key=random_key(rng),
                           counter=int(rng.integers(0, 1 << 62)) << 64 | int(rng.integers(0, 1 << 62)))

    def allowed(self, start, answered=None):
        """Sets that a capture whose first beat reaches the port in cycle `start` may take, given the
        cycles of the commits' B responses."""
        commits = [(cycle, index) for index, cycle in enumerate(self.answered if answered is None else answered,
                                                                  start=1)]
        return sorted({in_force(commits, start + shift) for shift in DECISION_AFTER_PORT})

    async def commit_at(self, run, period, before, values):
        """Write `values`, then COMMIT so that its B response comes `before` cycles ahead of the first
        beat of run period `period` at the port. Returns the cycle of the B response."""
        env = self.env
        await env.regs.write_all(values)
        target = period_cycle(run, LENGTH, period) - before
        latency = max(self.latencies) if self.latencies else 4
        if env.ticker.cycle > target - latency:
            raise TestFailure(f"cycle {env.ticker.cycle} is past the commit aimed {before} cycles before period "
                              f"{period}")
        # Software's ring reads share the register port, so they wait while we aim the commit
        async with env.ring.lock:
            await env.ticker.until(target - latency)
            called = env.ticker.cycle
            await env.regs.commit()
            answered = env.ticker.cycle
        self.latencies.append(answered - called)
        status = await env.regs.status()
        if status & reg.COMMIT_ERROR:
            raise TestFailure(f"the commit before period {period} was refused (STATUS {status:#x})")
        self.answered.append(answered)
        return answered

    async def hold_run(self, pairs, seed, slot_step=4, first_slot=2):
        """One run. Each pair (x, y) commits a new counter x cycles before slot m and another y cycles
        before slot m + 1, for m = first_slot, first_slot + slot_step, ... Returns the run."""
        env = self.env
        board = env.scoreboard
        board.max_errors = 1 << 20
        rng = np.random.default_rng([seed, 53])
        first = self.base_set(rng)
        spec = PatternSpec(LENGTH, PERIODS, first, fmt=records.TAP_FLOAT, paths=shifted_paths(rng, 0), seed=seed)
        pattern = first.pattern(LENGTH, PERIODS)
        await self.setup_ring(spec.record_limit())

        # One new counter per commit; the schedule does not depend on it, so one plan serves every set
        self.sets = [first]
        for _ in range(2 * len(pairs)):
            changed = copy.deepcopy(self.sets[-1])
            word = int(rng.integers(0, 1 << 32))
            while word == changed.counter & 0xFFFFFFFF:
                word = int(rng.integers(0, 1 << 32))
            changed.counter = (changed.counter & ~0xFFFFFFFF) | word
            self.sets.append(changed)
        slots = [(first_slot + slot_step * number, first_slot + slot_step * number + 1)
                 for number in range(len(pairs))]
        last_slot = slots[-1][1] + 2
        total = ANCHOR + (last_slot + 6) * pattern
        plan = spec.plan(total)
        self.latencies = []
        self.answered = []

        # The transmitter sends each burst under the newest set the receiver may take there
        self.aims = [(ANCHOR + target * pattern, before)
                     for (before_first, before_second), (slot, following) in zip(pairs, slots)
                     for before, target in ((before_first, slot), (before_second, following))]
        self.planned = []

        def tx_set(planned):
            if not self.planned:
                return first
            start = period_cycle(run, LENGTH, planned.start_period)
            return self.sets[self.allowed(start, self.planned)[-1]]

        await self.program(spec.registers())
        async with env.ring.lock:
            called = env.ticker.cycle
            await env.regs.commit()
            self.latencies.append(env.ticker.cycle - called)
        transmitter = copy.deepcopy(spec)
        transmitter.tx_sets = tx_set
        run = await start_pattern_run(env, transmitter.stream_factory(plan, total), plan, kind=reg.RUN_CONTINUOUS,
                                      count=len(plan), alternatives=self.alternatives)

        # The stream is built before the start beat is known, so it is built again for the commits'
        # aims well before the first of them
        self.planned = [period_cycle(run, LENGTH, period) - before for period, before in self.aims]
        run.stream = transmitter.stream_factory(plan, total)(run.start_cycle)
        env.converter.play(run.stream)
        for index, (period, before) in enumerate(self.aims):
            values = {address: value for address, value in registers_of(self.sets[index + 1]).items()
                      if registers_of(self.sets[index])[address] != value}
            await self.commit_at(run, period, before, values)
        moved = [(aim, got - want) for aim, got, want in zip(self.aims, self.answered, self.planned) if got != want]
        if moved:
            raise TestFailure(f"commits landed off their aims ((run period, cycles before), error): {moved[:6]}")

        # Continuous until the last slot's capture, then STOP
        # STOP once the last slot's capture has passed the port, well inside the stream
        last_period = ANCHOR + last_slot * pattern + first.span(LENGTH)
        await env.ticker.until(period_cycle(run, LENGTH, last_period) + 16)
        await env.regs.control(reg.STOP)
        await env.regs.wait_state(reg.STATE_IDLE, limit=4 * PERIODS * LENGTH + 4000)
        started = await env.regs.read("CAPTURES_STARTED")
        for sequence in [sequence for sequence in board.expected if sequence >= started]:
            del board.expected[sequence]
        env.sequence = started
        await env.settle()
        board.check_received(range(run.sequence_start, started))
        return run

    def judge(self, run):
        """Which set each scrambled record took, against the one the specification puts in force."""
        board = self.env.scoreboard
        taken = []
        for index, planned in enumerate(run.plan):
            capture = board.expected.get(run.sequence_start + index)
            if capture is None or planned.kind != KIND_SCRAMBLED:
                continue
            allowed = self.allowed(capture.start_cycle)
            taken.append((planned.slot, getattr(capture, "version", 0), allowed))
        for (slot, version, _), (later, next_version, _) in zip(taken, taken[1:]):
            if next_version < version:
                self.problems.append(f"slot {later} took set {next_version} after slot {slot} took set {version}")
        exact = sum(1 for _, _, allowed in taken if len(allowed) == 1)
        wrong = [error.split(" differs")[0] for error in board.errors if " differs from the model" in error]
        self.logger.info(f"slots (slot, set taken, sets allowed): {taken}")
        self.logger.info(f"{len(taken)} scrambled records, {exact} with one set allowed, {len(wrong)} records "
                         f"unlike the model ({', '.join(wrong[:10])}); commits landed "
                         f"{[(period, before) for period, before in self.aims]} (run period, cycles before)")
        return taken


@pyuvm.test(**watchdog(200_000))
class TwoCommitsBeforeSlots(HoldTest):
    """Commit B lands 60 cycles before slot 2 reaches the port and commit C 66 cycles before slot 3.
    Slot 2 starts in B's hold and takes set A, and slot 3 starts in C's hold and must take set B."""

    async def scenario(self):
        run = await self.hold_run([(60, 66)], seed=1)
        taken = {slot: (version, allowed) for slot, version, allowed in self.judge(run)}
        for slot, want in ((2, 0), (3, 1), (4, 2)):
            if slot not in taken:
                self.problems.append(f"no record of slot {slot}")
            elif taken[slot][1] != [want]:
                raise TestFailure(f"the timing rule allows sets {taken[slot][1]} at slot {slot}, the test aims at "
                                  f"set {want} alone")
        self.finish()


class HoldSweep(HoldTest):
    """Pairs of commits x and y cycles before consecutive slots, x and y from 60 to 330 cycles, on a
    grid whose phase moves with the seed, so that seeds meet the slots at other cycles. Pairs whose
    second commit would not come at least 30 cycles after the first, or would come within 3 cycles
    of the end of the first one's hold, are left out."""

    step = 30
    seeds = (1,)

    def pairs(self, seed):
        pattern_cycles = ScrambleSet(enable=True, periodic=PERIODIC, burst=BURST).pattern(LENGTH, PERIODS) * LENGTH / 2
        phase = (7 * (seed - 1)) % self.step
        offsets = range(60 + phase, 331, self.step)
        out = []
        for first in offsets:
            for second in offsets:
                gap = pattern_cycles + first - second
                if gap >= 30 and abs(gap - HOLD_CYCLES) > 3:
                    out.append((first, second))
        return out

    async def scenario(self):
        for seed in self.seeds:
            pairs = self.pairs(seed)
            self.logger.info(f"seed {seed}: {len(pairs)} commit pairs {pairs}")
            run = await self.hold_run(pairs, seed=seed)
            self.judge(run)
        self.finish()


@pyuvm.test(**watchdog(2_000_000))
class HoldSweepShort(HoldSweep):
    """Every pair on a 30-cycle grid, at one seed."""


def _sweep_seed(seed):
    name = f"HoldSweepSeed{seed}"
    case = type(name, (HoldSweep,), {"seeds": (seed,), "step": 15, "__module__": __name__,
                                     "__doc__": f"Every pair on a 15-cycle grid at seed {seed}."})
    globals()[name] = pyuvm.test(**watchdog(20_000_000))(case)


for _seed in range(1, 7):
    _sweep_seed(_seed)
