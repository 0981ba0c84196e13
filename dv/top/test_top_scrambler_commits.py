"""Scrambler commits just before consecutive scrambled slots: every record against the model under the
set that its capture takes, holds in a row and commits in a hold's last cycles included."""

import copy

import numpy as np
import pyuvm
from tbs_model import KIND_SCRAMBLED, ScrambleSet, registers_of

import records
import registers as reg
from env import TestFailure, watchdog
from pattern_run import PatternSpec, period_cycle, random_key, start_pattern_run
from test_top_scrambled import CHAIN_CYCLES, COMMIT_TO_B_CYCLES, HOLD_CYCLES, CommittedSetsTest, shifted_paths


class CommitsBeforeSlots(CommittedSetsTest):
    """Scrambler commits aimed at given scrambled slots, each landing a given number of cycles before
    the slot's first chip reaches the converter port.

    A commit takes effect in the block up to COMMIT_TO_B_CYCLES before its B response, a capture is
    decided up to CHAIN_CYCLES after its first chip is at the port, and a set comes into force 129
    cycles after its commit unless another scrambler commit comes within those 128 cycles. A record
    must match the model under a set that some such timing gives, the same for every capture.
    """

    length = 31
    periods = 8
    periodic = 1
    burst = 2

    def first_set(self, rng):
        return ScrambleSet(enable=True, periodic=self.periodic, burst=self.burst, window_start=0,
                           noise_start=20, noise_log2=3, anchor=3, key=random_key(rng),
                           counter=int(rng.integers(0, 1 << 62)))

    @staticmethod
    def changed(rng, scramble):
        """SCR_COUNTER3, the counter's low word, changes."""
        out = copy.deepcopy(scramble)
        out.counter ^= int(rng.integers(1, 1 << 32))
        return out

    def in_force(self, decision, accepts):
        """Set version in force at a decision cycle, given the cycles in which the commits took effect."""
        version = 0
        for number, accept in enumerate(accepts, start=1):
            superseded = any(accept < other <= accept + HOLD_CYCLES for other in accepts)
            if not superseded and accept + HOLD_CYCLES + 1 <= decision:
                version = number
        return version

    def allowed(self, start):
        """Set versions a capture that starts at the port in cycle `start` may take."""
        versions = set()
        for lead in range(COMMIT_TO_B_CYCLES + 1):
            accepts = [answered - lead for answered in self.versions]
            for chain in range(CHAIN_CYCLES + 1):
                versions.add(self.in_force(start + chain, accepts))
        return sorted(versions)

    async def commits_run(self, aims, seed, sets_per_aim=None):
        """One counted run with a commit for every (slot, cycles before it) of `aims`, in order.
        Returns the run and its scrambled slots."""
        env = self.env
        board = env.scoreboard
        board.max_errors = 1 << 20
        rng = np.random.default_rng(seed)
        first = self.first_set(rng)
        spec = PatternSpec(self.length, self.periods, first, fmt=records.TAP_FLOAT,
                           paths=shifted_paths(rng, 0), seed=seed)
        await self.setup_ring(spec.record_limit())
        pattern = first.pattern(self.length, self.periods)
        last_slot = max(slot for slot, _ in aims) + 2
        plan = spec.plan(first.anchor + (last_slot + 1) * pattern + 2)
        slots = [planned for planned in plan if planned.kind == KIND_SCRAMBLED]
        plan = plan[:plan.index(slots[last_slot]) + 2]
        total = plan[-1].start_period + plan[-1].periods + 2
        self.sets = [first]
        for _ in aims:
            self.sets.append(self.changed(rng, self.sets[-1]))
        self.versions = []

        # The transmitter sends each burst under the set that the capture takes with a middling timing
        def tx_set(planned):
            start = planned.start_period * self.length // 2
            accepts = [start_cycle - 4 for start_cycle in nominal]
            return self.sets[self.in_force(start + CHAIN_CYCLES // 2, accepts)]

        nominal = [slots[slot].start_period * self.length // 2 - before for slot, before in aims]
        await self.program(spec.registers())
        tx = copy.deepcopy(spec)
        tx.tx_sets = tx_set
        run = await start_pattern_run(env, tx.stream_factory(plan, total), plan, kind=reg.RUN_COUNTED,
                                      alternatives=self.alternatives)
        latencies = []
        for number, (slot, before) in enumerate(aims):
            start = period_cycle(run, self.length, slots[slot].start_period)
            values = {address: value for address, value in registers_of(self.sets[number + 1]).items()
                      if registers_of(self.sets[number])[address] != value}
            await env.regs.write_all(values)
            latency = max(latencies) if latencies else 4
            if env.ticker.cycle > start - before - latency:
                raise TestFailure(f"commit {number} could not be placed {before} cycles before slot {slot}")
            await env.ticker.until(start - before - latency)
            called = env.ticker.cycle
            await env.regs.commit()
            answered = env.ticker.cycle
            latencies.append(answered - called)
            self.versions.append(answered)
            status = await env.regs.status()
            if status & reg.COMMIT_ERROR:
                self.problems.append(f"commit {number} refused")
        starts = [period_cycle(run, self.length, slots[slot].start_period) for slot, _ in aims]
        self.logger.info(f"commits answered {[start - answered for start, answered in zip(starts, self.versions)]} "
                         f"cycles before their slots")

        await self.run_out(run, total * self.length // 2 + 10_000)
        return run, slots

    def versions_taken(self, run):
        board = self.env.scoreboard
        taken = []
        for index, planned in enumerate(run.plan):
            capture = board.expected.get(run.sequence_start + index)
            if capture is not None and planned.kind == KIND_SCRAMBLED:
                taken.append(getattr(capture, "version", 0))
        return taken


@pyuvm.test(**watchdog(200_000))
class ScramblerCommitsFault(CommitsBeforeSlots):
    """N = 31, K = 1, P = 8, per-tap float, A = 1, P_S = 2, D0 = 0, noise window 20 and 8 taps,
    anchor 3, in a counted run rather than a continuous one so that it ends by itself. Commit B
    changes SCR_COUNTER3 60 cycles before slot 2, so slot 2 starts in B's hold and takes set A.
    Commit C changes SCR_COUNTER3 again 66 cycles before slot 3, which starts in C's hold and takes
    set B. Every record is exact against the model, slot 3's under set B."""

    async def scenario(self):
        run, slots = await self.commits_run([(2, 60), (3, 66)], seed=171)
        for slot, want in ((2, 0), (3, 1)):
            start = period_cycle(run, self.length, slots[slot].start_period)
            if self.allowed(start) != [want]:
                raise TestFailure(f"slot {slot} may take sets {self.allowed(start)}, so the case is not the "
                                  f"one asked for")
        taken = self.versions_taken(run)
        self.logger.info(f"sets taken by the scrambled captures: {taken}")
        if taken[2:4] != [0, 1]:
            self.problems.append(f"slots 2 and 3 took sets {taken[2:4]}, expected A and B")
        self.finish()


@pyuvm.test(**watchdog(1_500_000))
class ScramblerCommitsSweep(CommitsBeforeSlots):
    """The same pattern with two commits before two consecutive slots, each 60 to 330 cycles before
    its slot in steps of 30, and every tenth pair with a third commit before the next slot. The
    pairs come three slots apart, so every hold has ended before the next pair."""

    async def scenario(self):
        offsets = list(range(60, 331, 30))
        pattern_cycles = ScrambleSet(enable=True, periodic=self.periodic, burst=self.burst).pattern(
            self.length, self.periods) * self.length // 2
        aims = []
        slot = 2
        pairs = 0
        for first in offsets:
            for second in offsets:
                # The second commit must come after the first one's B response and its writes
                if pattern_cycles + first - second < 40:
                    continue
                aims += [(slot, first), (slot + 1, second)]
                if pairs % 10 == 9 and pattern_cycles + second - first >= 40:
                    aims.append((slot + 2, first))
                slot += 4
                pairs += 1
        await self.commits_run(aims, seed=172)
        self.logger.info(f"{pairs} pairs of commits")
        self.finish()


@pyuvm.test(**watchdog(1_500_000))
class ScramblerCommitsAtHoldEnd(CommitsBeforeSlots):
    """A = 0, N = 15, P_S = 1: slots 45 cycles apart. A commit 100 to 160 cycles before a slot, then
    a second one 1 to 9 cycles after the first one's hold has ended, while slots decided in the
    first hold's last cycles still start. The slot after them starts in the second hold and takes
    the first commit's set, which no slot took before."""

    length = 15
    periods = 2
    periodic = 0
    burst = 1

    def first_set(self, rng):
        return ScrambleSet(enable=True, periodic=0, burst=1, window_start=0, noise_start=20, noise_log2=3,
                           anchor=3, key=random_key(rng), counter=int(rng.integers(0, 1 << 62)))

    async def scenario(self):
        slot_cycles = 45
        aims = []
        slot = 3
        for trial in range(48):
            before = 100 + (trial * 5) % 61
            after = 1 + trial % 9
            # The second commit lands `after` cycles past the first one's hold, three slots on
            aims += [(slot, before), (slot + 3, before + 3 * slot_cycles - HOLD_CYCLES - after)]
            slot += 12
        await self.commits_run(aims, seed=173)
        self.finish()
