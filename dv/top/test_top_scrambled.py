"""Scrambled captures in shared-reference mode: bit-exact records against the model, the guard periods,
the anchor, drops, commits against the scrambler hold, the ring stride and the key registers."""

import copy

import numpy as np
import pyuvm
from tbs_model import KIND_SCRAMBLED, ScrambleSet, pack_record, registers_of
from tbs_model.record import record_bytes, scrambled_record_bytes

import records
import registers as reg
import stimulus
from env import TestFailure, TopTest, watchdog
from expected import config_from
from guarded_memory import SlotGuard, guarded_stride
from pattern_run import PatternSpec, header_problems, period_cycle, random_key, start_pattern_run
from registers import OKAY, SLVERR

# Cycles from a beat at the converter port to its chips being numbered, as a bound
CHAIN_CYCLES = 32
# Cycles from a COMMIT's effect in the block to its B response, as a bound
COMMIT_TO_B_CYCLES = 8
HOLD_CYCLES = 128
# A scrambler commit must be out of its hold before a START, or capture 0 would take the old set
AFTER_COMMIT_CYCLES = HOLD_CYCLES + 24


def shifted_paths(rng, window_start, count=2, spread=24.0, amplitude=40):
    return [(window_start + 2.0 + delay, value)
            for delay, value in stimulus.random_paths(rng, count, spread, amplitude)]


def plan_with(spec, scrambled, after=1):
    """The plan from run period 0 up to `scrambled` scrambled captures and `after` captures behind them."""
    horizon = spec.scramble.anchor + (scrambled + 2) * spec.scramble.pattern(spec.length, spec.periods) + 4
    plan = spec.plan(horizon)
    seen = 0
    for index, planned in enumerate(plan):
        seen += planned.kind == KIND_SCRAMBLED
        if seen == scrambled:
            return plan[:min(len(plan), index + 1 + after)]
    raise ValueError("horizon too short")


class PatternTest(TopTest):
    ring_slots = 64

    def build_phase(self):
        super().build_phase()
        self.problems = []

    async def setup_ring(self, limit, slots=None):
        stride = -(-limit // 16) * 16
        await self.env.ring.configure(self.ring_base, stride, slots or self.ring_slots)
        self.env.ring.run()

    async def program(self, values):
        """Commit, and wait out the scrambler hold so that the next START takes the new set."""
        env = self.env
        await env.program(values)
        status = await env.regs.status()
        if status & reg.COMMIT_ERROR:
            raise TestFailure(f"commit refused (STATUS {status:#x})")
        await env.ticker.wait(AFTER_COMMIT_CYCLES)

    async def counted(self, spec, scrambled=3, after=1):
        env = self.env
        plan = plan_with(spec, scrambled, after)
        total = plan[-1].start_period + plan[-1].periods + 2
        await self.program(spec.registers())
        run = await start_pattern_run(env, spec.stream_factory(plan, total), plan)
        limit = total * spec.length // 2 + 8000
        try:
            await env.wait_records(range(run.sequence_start, run.sequence_start + run.count), limit)
        except TestFailure:
            if run.captures is not None:
                self.diagnose(run)
            raise
        await env.regs.wait_state(reg.STATE_IDLE, limit=limit)
        self.problems += header_problems(run, env.scoreboard.received)
        return run

    async def run_specs(self, specs, scrambled=3):
        await self.setup_ring(max(spec.record_limit() for spec in specs))
        runs = []
        for spec in specs:
            scramble = spec.scramble
            self.logger.info(f"N = {spec.length}, P = {spec.periods}, A = {scramble.periodic}, P_S = {scramble.burst}, "
                             f"D0 = {scramble.window_start}, G = {scramble.guard(spec.length)}, format {spec.fmt}, "
                             f"spacing {spec.spacing}")
            runs.append(await self.counted(spec, scrambled))
        await self.env.settle()
        for run in runs:
            self.env.scoreboard.check_received(range(run.sequence_start, run.sequence_start + run.count))
        self.finish()
        return runs

    async def run_out(self, run, limit, poll=256):
        """Wait for every record of `run` whatever the scoreboard finds, so that each one is judged,
        then for IDLE, and check that they all arrived."""
        env = self.env
        deadline = env.ticker.cycle + limit
        wanted = set(range(run.sequence_start, run.sequence_start + run.count))
        while not wanted.issubset(env.scoreboard.received) and env.ticker.cycle < deadline:
            await env.ticker.wait(poll)
        await env.regs.wait_state(reg.STATE_IDLE, limit=limit)
        await env.settle()
        env.scoreboard.check_received(sorted(wanted))

    def diagnose(self, run, sets=None, limit=6, versions=None):
        """For scrambled records that differ from the model, look for the set and keystream position
        whose payload they hold (whole slots away, or a few chips off), and name the header fields
        that differ, to say what the block used. versions(capture), if given, lists the set numbers
        to try for a capture. Returns one (capture index, header fields, found) entry per record."""
        board = self.env.scoreboard
        if sets is None:
            sets = []
            for planned in run.plan:
                if planned.kind == KIND_SCRAMBLED and planned.scramble not in sets:
                    sets.append(planned.scramble)
        lines = []
        entries = []
        header_beats = 4 * records.BEAT
        for index, planned in enumerate(run.plan):
            sequence = run.sequence_start + index
            record = board.received.get(sequence)
            capture = board.expected.get(sequence)
            if planned.kind != KIND_SCRAMBLED or record is None or capture is None:
                continue
            # A TOA that the block may leave not computed, and drop counts, are the scoreboard's business
            model_header, codes = board.with_skips(capture, record.header)
            model_header.dropped_before = record.header.dropped
            if record.header.dropped:
                model_header.flags |= records.FLAG_DROPPED
            if record.data[:len(capture.record)] == pack_record(model_header, codes):
                continue
            step = planned.scramble.burst * capture.config.code_length
            positions = {planned.position + k * step for k in range(-4, 5)} | {planned.position + d for d in
                                                                                 range(-8, 9)} | {0}
            found = []
            tried = range(len(sets)) if versions is None else versions(capture)
            for version in tried:
                scramble = sets[version]
                for position in sorted(p for p in positions if p >= 0):
                    trial = run.model.scrambled(capture.config, scramble, capture.first_chip, sequence, position)
                    if record.data[header_beats:len(trial.record)] == trial.record[header_beats:]:
                        found.append((version, position))
            got = records.parse_header(record.data)
            want = records.parse_header(capture.record)
            fields = [f"{name} {getattr(got, name)} (model {getattr(want, name)})" for name in
                      ("kind", "match", "periods", "ks_block", "ks_bit", "dropped", "flags")
                      if getattr(got, name) != getattr(want, name)]
            lines.append(f"capture {index} (port start cycle {capture.start_cycle}, slot position {planned.position}): "
                         f"header {', '.join(fields) or 'as the model'}; payload matches (set, position) "
                         f"{found or 'none of them'}")
            entries.append((index, capture, got, found))
            if len(lines) >= limit:
                break
        for line in lines[:8]:
            self.logger.info(line)
        return entries

    def finish(self):
        board = self.env.scoreboard
        problems = list(self.problems) + board.errors
        kinds = [record.header.kind for record in board.received.values()]
        self.logger.info(f"{len(kinds)} records, {sum(kinds)} scrambled, {len(problems)} problems")
        if problems:
            raise TestFailure(f"{len(problems)} problems, first: {problems[0]}")


def case(rng, length, periods, periodic, burst, window_start, fmt=records.RAW, spacing=records.CHIP, anchor=4,
         seed=1, **fields):
    scramble = ScrambleSet(enable=True, periodic=periodic, burst=burst, window_start=window_start, anchor=anchor,
                           key=random_key(rng), counter=int(rng.integers(0, 1 << 62)) << 66 | int(rng.integers(0, 1 << 62)),
                           **fields)
    return PatternSpec(length, periods, scramble, fmt=fmt, spacing=spacing, seed=seed,
                       paths=shifted_paths(rng, window_start))


@pyuvm.test(**watchdog(200_000))
class ScrambledRaw(PatternTest):
    """Raw scrambled CIRs in chip spacing, N = 15 to 255, P_S = 1, 2 and 8, D0 = 0, 5 and 40, A = 0, 1 and 3."""

    async def scenario(self):
        rng = np.random.default_rng(160)
        await self.run_specs([
            case(rng, 15, 8, 1, 1, 0, seed=1),
            case(rng, 15, 4, 3, 2, 5, seed=2),
            case(rng, 15, 4, 1, 8, 40, seed=3),
            case(rng, 31, 4, 1, 2, 40, seed=4),
            case(rng, 127, 2, 1, 1, 5, seed=5),
            case(rng, 255, 4, 1, 2, 0, seed=6),
            case(rng, 255, 4, 3, 1, 40, seed=7, anchor=9),
        ])


@pyuvm.test(**watchdog(400_000))
class ScrambledLongBursts(PatternTest):
    """Raw scrambled CIRs of long bursts, P_S = 64, 128 and 256, so that the keystream runs over
    tens of counter blocks within one capture."""

    async def scenario(self):
        rng = np.random.default_rng(162)
        await self.run_specs([
            case(rng, 15, 8, 1, 256, 0, seed=21),
            case(rng, 31, 4, 1, 128, 5, seed=22),
            case(rng, 63, 4, 1, 64, 40, seed=23),
        ])


@pyuvm.test(**watchdog(100_000))
class ScrambledAtRunStart(PatternTest):
    """Slots at the run start: the anchor at run period 0 or 1, so the first blocks of the keystream
    must be ready when the run starts."""

    async def scenario(self):
        rng = np.random.default_rng(170)
        await self.run_specs([
            case(rng, 15, 8, 1, 1, 0, anchor=0, seed=81),
            case(rng, 15, 8, 1, 2, 5, anchor=1, seed=82),
            case(rng, 31, 4, 0, 2, 0, anchor=0, seed=83),
            case(rng, 255, 4, 1, 1, 40, anchor=0, seed=84),
        ])


@pyuvm.test(**watchdog(200_000))
class ScrambledHalfChip(PatternTest):
    """Raw scrambled CIRs in half-chip spacing: 128 taps, R[0], M[0], R[1], ..."""

    async def scenario(self):
        rng = np.random.default_rng(161)
        await self.run_specs([
            case(rng, 15, 8, 1, 2, 0, spacing=records.HALF_CHIP, seed=11),
            case(rng, 31, 4, 1, 1, 5, spacing=records.HALF_CHIP, seed=12),
            case(rng, 127, 2, 1, 8, 40, spacing=records.HALF_CHIP, seed=13),
            case(rng, 255, 4, 1, 1, 0, spacing=records.HALF_CHIP, seed=14),
        ])


@pyuvm.test(**watchdog(200_000))
class ScrambledFloats(PatternTest):
    """Per-tap and block float scrambled records in both spacings, bit-exact and within half an ulp."""

    async def scenario(self):
        rng = np.random.default_rng(162)
        await self.run_specs([
            case(rng, 31, 4, 1, 8, 0, fmt=records.TAP_FLOAT, seed=21),
            case(rng, 15, 8, 1, 1, 5, fmt=records.BLOCK_FLOAT, seed=22),
            case(rng, 127, 2, 1, 2, 5, fmt=records.BLOCK_FLOAT, spacing=records.HALF_CHIP, seed=23),
            case(rng, 255, 4, 1, 1, 40, fmt=records.TAP_FLOAT, spacing=records.HALF_CHIP, seed=24),
            case(rng, 15, 8, 1, 2, 40, fmt=records.TAP_FLOAT, spacing=records.HALF_CHIP, seed=25),
            case(rng, 31, 4, 1, 1, 0, fmt=records.BLOCK_FLOAT, seed=26),
        ])
        if self.env.scoreboard.float_checks == 0:
            raise TestFailure("no float tap was checked to half an ulp")


@pyuvm.test(**watchdog(200_000))
class EveryCaptureScrambled(PatternTest):
    """A = 0 in shared-reference mode: every capture scrambled, the positions m x P_S x N in a row,
    and a transmitter with another key, whose bursts the records must not match."""

    async def scenario(self):
        rng = np.random.default_rng(163)
        specs = [case(rng, 15, 8, 0, 4, 0, anchor=3, seed=31),
                 case(rng, 31, 8, 0, 2, 5, anchor=3, seed=32, fmt=records.TAP_FLOAT),
                 case(rng, 255, 4, 0, 1, 0, anchor=2, seed=33)]
        wrong = case(rng, 127, 2, 0, 8, 0, anchor=2, seed=34)
        other = copy.deepcopy(wrong.scramble)
        other.key = random_key(rng)
        wrong.tx_sets = lambda planned: other
        wrong.noise_rms = 6.0
        specs.append(wrong)
        runs = await self.run_specs(specs, scrambled=4)
        received = self.env.scoreboard.received
        matched = [received[sequence].header.match for sequence in range(runs[-1].sequence_start,
                                                                        runs[-1].sequence_start + runs[-1].count)]
        self.logger.info(f"match flags with the wrong key: {matched}")


@pyuvm.test(**watchdog(100_000))
class PathAtDelay32(PatternTest):
    """N = 255, P = 4, A = 1, P_S = 1, D0 = 0 and one path at delay 32: tap 32 of every scrambled capture
    sums all 255 chips, and the floor-removed off-peak taps of the periodic captures after it are exactly zero."""

    async def scenario(self):
        env = self.env
        amplitude = 40
        scramble = ScrambleSet(enable=True, periodic=1, burst=1, window_start=0, anchor=2,
                               key=random_key(np.random.default_rng(164)), counter=(1 << 128) - 3)
        spec = PatternSpec(255, 4, scramble, floor=1, paths=[(32.0, amplitude + 0j)], noise_rms=0.0)
        runs = await self.run_specs([spec], scrambled=4)
        run = runs[0]
        full = 4 * amplitude * scramble.burst * 255
        problems = []
        checked = [0, 0]
        for index, planned in enumerate(run.plan):
            record = env.scoreboard.received.get(run.sequence_start + index)
            expected = run.captures[index]
            if record is None:
                continue
            _, codes = records.parse(record.data)
            taps_i, taps_q = codes[0].mantissa_i, codes[0].mantissa_q
            if planned.kind == KIND_SCRAMBLED:
                model_tap = expected.taps[0][0][32]
                if model_tap != full:
                    problems.append(f"the model's tap 32 is {model_tap}, not {full}: the stimulus is not a clean path")
                if (taps_i[32], taps_q[32]) != (full, 0):
                    problems.append(f"record {record.header.sequence}: tap 32 is ({taps_i[32]}, {taps_q[32]}), "
                                    f"expected ({full}, 0), all {scramble.burst * 255} chips")
                checked[0] += 1
            else:
                off_peak = [(t, taps_i[t], taps_q[t]) for t in range(255) if t != 32 and (taps_i[t] or taps_q[t])]
                if off_peak:
                    problems.append(f"record {record.header.sequence} (periodic, after run period "
                                    f"{planned.start_period}): off-peak taps not zero, first {off_peak[:3]}")
                if not taps_i[32]:
                    problems.append(f"record {record.header.sequence}: the path's tap is zero")
                checked[1] += 1
        self.logger.info(f"{checked[0]} scrambled and {checked[1]} periodic records checked at tap 32")
        if checked[0] < 4 or checked[1] < 4:
            problems.append(f"only {checked} scrambled and periodic records to check")
        if problems:
            raise TestFailure("; ".join(problems[:4]))


@pyuvm.test(**watchdog(100_000))
class AnchorDuringRun(PatternTest):
    """Periodic captures, then a pattern committed during the run with its anchor ahead and off the
    capture grid: the capture that would run past it ends there, and the slots follow from it."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(165)
        length, periods = 31, 4
        plain = ScrambleSet(enable=False)
        pattern = ScrambleSet(enable=True, periodic=2, burst=2, window_start=5, key=random_key(rng),
                              counter=int(rng.integers(0, 1 << 62)))
        commit_period = 12
        switch_period = 28
        pattern.anchor = 33
        spec = PatternSpec(length, periods, plain, paths=shifted_paths(rng, 5), seed=41)
        await self.setup_ring(max(record_bytes(records.RAW, length, 1), scrambled_record_bytes(records.RAW)))

        # Captures from period 16 to 28 are the same under both sets, so the plan does not depend on
        # the cycle in which the pattern takes over, as long as it does so before period 32
        def set_at(period):
            return periods, pattern if period >= switch_period else plain

        plan = spec.plan(pattern.anchor + 4 * pattern.pattern(length, periods), set_at=set_at)
        total = plan[-1].start_period + plan[-1].periods + 2
        tx = copy.deepcopy(spec)
        tx.scramble = pattern
        await self.program(spec.registers())
        run = await start_pattern_run(env, tx.stream_factory(plan, total), plan)
        await env.regs.write_all(registers_of(pattern))
        await env.ticker.until(period_cycle(run, length, commit_period))
        before = env.ticker.cycle
        seen = await env.regs.read("RUN_PERIOD_LO")
        high = await env.regs.read("RUN_PERIOD_HI")
        lowest = (2 * (before - CHAIN_CYCLES - run.start_cycle)) // length
        highest = (2 * (env.ticker.cycle - run.start_cycle)) // length
        if high or not lowest <= seen <= highest:
            self.problems.append(f"RUN_PERIOD {high << 32 | seen} between cycles {before} and {env.ticker.cycle}, "
                                 f"expected {lowest}..{highest}")
        await env.regs.commit()
        committed = env.ticker.cycle
        if committed + HOLD_CYCLES + CHAIN_CYCLES >= period_cycle(run, length, switch_period):
            raise TestFailure(f"the commit at cycle {committed} was too late for the plan")
        limit = total * length // 2 + 8000
        await env.wait_records(range(run.sequence_start, run.sequence_start + run.count), limit)
        await env.regs.wait_state(reg.STATE_IDLE, limit=limit)
        self.problems += header_problems(run, env.scoreboard.received)
        cut = [p for p in plan if p.kind != KIND_SCRAMBLED and p.periods < periods]
        self.logger.info(f"plan: {[(p.start_period, p.periods, p.kind) for p in plan]}")
        if not cut:
            raise TestFailure("the plan holds no periodic capture cut at the anchor")
        await env.settle()
        self.finish()


@pyuvm.test(**watchdog(150_000))
class ContextStarvation(PatternTest):
    """N = 15, A = 1, P_S = 8: W held low until captures are dropped, scrambled ones among them. The
    records after the drops keep the positions of their slots and match the model."""

    async def scenario(self):
        env = self.env
        board = env.scoreboard
        board.gap_policy = "drop"
        rng = np.random.default_rng(166)
        spec = case(rng, 15, 2, 1, 8, 0, fmt=records.TAP_FLOAT, seed=51)
        await self.setup_ring(spec.record_limit())
        plan = plan_with(spec, 50)
        total = plan[-1].start_period + plan[-1].periods + 2
        await self.program(spec.registers())
        # The stream outlasts the plan, so that the capture open at STOP can end
        run = await start_pattern_run(env, spec.stream_factory(plan, total + 120), plan, kind=reg.RUN_CONTINUOUS)
        stall_from = period_cycle(run, 15, plan[8].start_period)
        stall_until = stall_from + 2500
        await env.ticker.until(stall_from)
        env.memory.model.w_ready.stall(stall_until)

        # A dropped capture still takes its sequence number, so STOP once records come from late in the
        # plan. The run goes on whatever the scoreboard finds, so that the drop counts are all checked.
        board.max_errors = 1 << 20
        deadline = env.ticker.cycle + total * 15 // 2 + 20_000
        while max(board.received, default=-1) < run.sequence_start + len(plan) - 30 and env.ticker.cycle < deadline:
            await env.ticker.wait(128)
        await env.regs.control(reg.STOP)
        await env.regs.wait_state(reg.STATE_IDLE, limit=20_000)
        started = await env.regs.read("CAPTURES_STARTED")
        for sequence in [sequence for sequence in board.expected if sequence >= started]:
            del board.expected[sequence]
        run.count = started - run.sequence_start
        env.sequence = started
        await env.settle()

        received = sorted(board.received)
        missing = [index for index in range(run.count) if run.sequence_start + index not in board.received]
        scrambled_missing = [index for index in missing if plan[index].kind == KIND_SCRAMBLED]
        later = [index for index in range(run.count) if plan[index].kind == KIND_SCRAMBLED
                 and scrambled_missing and index > scrambled_missing[-1] and run.sequence_start + index in board.received]
        dropped = await env.regs.read("CAPTURES_DROPPED")
        self.logger.info(f"captures missing {missing}, scrambled among them {scrambled_missing}, "
                         f"scrambled records after the last drop {later}, CAPTURES_DROPPED {dropped}")
        if not scrambled_missing:
            self.problems.append("no scrambled capture was dropped, so the test did not reach its case")
        if not later:
            self.problems.append("no scrambled record after a dropped scrambled capture")
        if dropped != len(missing):
            self.problems.append(f"CAPTURES_DROPPED {dropped}, but {len(missing)} captures have no record")
        counted = sum(board.received[sequence].header.dropped for sequence in received)
        if counted != len(missing):
            self.problems.append(f"headers count {counted} drops, {len(missing)} captures have no record")
        self.problems += header_problems(run, board.received)
        self.finish()


@pyuvm.test(**watchdog(100_000))
class ScrambledStub(PatternTest):
    """SLVERR on the last payload burst of scrambled records: each becomes a stub that keeps beats 0 to 2
    (kind, match and keystream position) with beat 3 zero, and the records around it are untouched."""

    ring_slots = 8

    async def scenario(self):
        env = self.env
        memory = env.memory.model
        rng = np.random.default_rng(171)
        spec = case(rng, 127, 2, 1, 1, 5, seed=91)
        size = scrambled_record_bytes(records.RAW)
        await self.setup_ring(spec.record_limit())
        stride = env.ring.stride
        failed = []

        def respond(burst):
            slot, offset = divmod(burst.address - env.ring.base, stride)
            if offset and offset + records.BEAT * burst.beats == size and slot in (2, 5):
                env.scoreboard.stub_slots[slot] = True
                failed.append(slot)
                return SLVERR
            return OKAY

        memory.respond = respond
        await self.run_specs([spec], scrambled=5)
        stubs = [record.header.sequence for record in env.scoreboard.received.values() if record.header.stub]
        self.logger.info(f"SLVERR in slots {failed}, stubs {stubs}")
        irq = await env.regs.read("IRQ_STATUS")
        if not failed or len(stubs) != len(failed):
            raise TestFailure(f"SLVERR given in slots {failed}, stubs published {stubs}")
        if not irq & reg.IRQ_BUS_ERROR:
            raise TestFailure(f"IRQ_STATUS {irq:#x} has no BUS_ERROR after stubs")


class CommittedSetsTest(PatternTest):
    """Scrambled captures that may take any of the sets committed during the run. self.sets[0] is the
    set in force at START, and allowed(start) lists the sets a capture that starts at the port in
    cycle `start` may take."""

    def alternatives(self, run, capture):
        """The captures of the sets a scrambled capture may take, asked when its record arrives, by which
        time every commit that can reach it has had its B response."""
        return [self.version_capture(run, capture, version) for version in self.allowed(capture.start_cycle)]

    def version_capture(self, run, capture, version):
        if version == 0:
            return capture
        scramble = self.sets[version]
        out = run.model.scrambled(capture.config, scramble, capture.first_chip, capture.header.sequence,
                                  capture.planned.position)
        out.planned = copy.copy(capture.planned)
        out.planned.scramble = scramble
        out.version = version
        return out


class CommitSweep(CommittedSetsTest):
    """Commits of key, counter and pattern fields swept over offsets before a scrambled start.

    Every record must match the model under exactly one set. A start less than 88 cycles after the
    commit's B response takes the old set whatever the chain's depth, one 128 cycles or more after
    it the new set, and one in between either, while the sets never go back.
    """

    length = 15
    periods = 2
    periodic = 0
    burst = 4
    offsets = range(0, 41)
    kinds = ("key", "counter", "pattern")
    spacing_cycles = 320

    def changed(self, rng, scramble, kind):
        out = copy.deepcopy(scramble)
        if kind == "key":
            out.key = random_key(rng)
        elif kind == "counter":
            out.counter = (1 << 128) - int(rng.integers(1, 4)) if rng.random() < 0.3 else int(rng.integers(0, 1 << 62))
        else:
            out.match = int(rng.integers(0x100, 0x4000))
            out.noise_log2 = int(rng.integers(0, 6))
            out.noise_start = int(rng.integers(0, 64 - (1 << out.noise_log2) + 1))
        return out

    async def scenario(self):
        env = self.env
        board = env.scoreboard
        board.max_errors = 1 << 20
        rng = np.random.default_rng(167 + self.periodic)
        first = ScrambleSet(enable=True, periodic=self.periodic, burst=self.burst, window_start=0, anchor=3,
                            key=random_key(rng), counter=int(rng.integers(0, 1 << 62)))
        spec = PatternSpec(self.length, self.periods, first, fmt=records.TAP_FLOAT, paths=shifted_paths(rng, 0),
                           seed=61 + self.periodic)
        await self.setup_ring(spec.record_limit())
        commits = [(offset, kind) for offset in self.offsets for kind in self.kinds]
        rng.shuffle(commits)

        # The schedule does not change with these fields, so one plan serves every set
        pattern = first.pattern(self.length, self.periods)
        cycles_per_commit = self.spacing_cycles + pattern * self.length // 2
        total = (len(commits) * cycles_per_commit * 2) // self.length + 4 * pattern
        plan = spec.plan(total)
        total = plan[-1].start_period + plan[-1].periods + 2
        sets = [first]
        for _, kind in commits:
            sets.append(self.changed(rng, sets[-1], kind))

        # Each commit aims at a scrambled start, whose capture keeps the old set. The transmitter
        # changes its key and counter from the burst after it.
        targets = []
        starts = [p for p in plan if p.kind == KIND_SCRAMBLED]
        next_start = 3
        for _ in commits:
            while starts[next_start].start_period * self.length // 2 < (len(targets) + 1) * cycles_per_commit:
                next_start += 1
            targets.append(starts[next_start].start_period)
            next_start += 1

        def tx_set(planned):
            return sets[sum(1 for target in targets if planned.start_period > target)]

        await self.program(spec.registers())
        tx = copy.deepcopy(spec)
        tx.tx_sets = tx_set
        self.versions = []
        self.sets = sets
        run = await start_pattern_run(env, tx.stream_factory(plan, total), plan, kind=reg.RUN_COUNTED,
                                      alternatives=self.alternatives)

        latencies = []
        reached = []
        for number, ((offset, kind), target) in enumerate(zip(commits, targets)):
            start = period_cycle(run, self.length, target)
            values = {address: value for address, value in registers_of(sets[number + 1]).items()
                      if registers_of(sets[number])[address] != value}
            await env.regs.write_all(values)
            latency = max(latencies) if latencies else 4
            await env.ticker.until(start - offset - latency)
            called = env.ticker.cycle
            await env.regs.commit()
            answered = env.ticker.cycle
            latencies.append(answered - called)
            status = await env.regs.status()
            if not status & reg.COMMIT_PENDING:
                self.problems.append(f"commit {number} ({kind}): COMMIT_PENDING clear {env.ticker.cycle - answered} "
                                     f"cycles after it, inside the hold")
            if status & reg.COMMIT_ERROR:
                self.problems.append(f"commit {number} ({kind}) refused")
            self.versions.append(answered)
            reached.append(start - answered)
        self.logger.info(f"commit B responses came {sorted(set(reached))} cycles before their scrambled start")

        await self.run_out(run, total * self.length // 2 + 10_000)
        self.problems += self.version_problems(run)
        self.summarize(run, sets)
        self.logger.info(f"commits: {[(number, kind, answered) for number, ((_, kind), answered) in enumerate(zip(commits, self.versions))]}")
        self.finish()

    def summarize(self, run, sets):
        """Sort the mismatching scrambled records by what they hold, against the commits around them."""
        def nearby(capture):
            allowed = self.allowed(capture.start_cycle)
            return range(max(0, min(allowed) - 1), min(len(sets), max(allowed) + 2))

        entries = self.diagnose(run, sets, limit=60, versions=nearby)
        kinds = {"payload of no set near its slot": [], "payload of another position or a set outside the rule": [],
                 "payload of an allowed set, header of another": [], "header fields only": []}
        for index, capture, got, found in entries:
            allowed = self.allowed(capture.start_cycle)
            here = [version for version, position in found if position == capture.planned.position]
            block_sets = [version for version in nearby(capture)
                          if (sets[version].counter + capture.planned.position // 128) % (1 << 128) == got.ks_block]
            answered = [cycle for cycle in self.versions if cycle <= capture.start_cycle]
            since = capture.start_cycle - answered[-1] if answered else None
            note = f"capture {index} at slot position {capture.planned.position}, {since} cycles after the last " \
                   f"commit's B, allowed sets {allowed}, payload (set, position) {found}, header block of sets " \
                   f"{block_sets}"
            note = (since, note)
            if not found:
                kinds["payload of no set near its slot"].append(note)
            elif not set(here) & set(allowed):
                kinds["payload of another position or a set outside the rule"].append(note)
            elif not set(block_sets) & set(here):
                kinds["payload of an allowed set, header of another"].append(note)
            else:
                kinds["header fields only"].append(note)
        for kind, notes in kinds.items():
            if notes:
                spread = sorted(since for since, _ in notes if since is not None)
                text = (f"{len(notes)} of the first {len(entries)} mismatching scrambled records hold {kind}, "
                        f"starting {spread[0]} to {spread[-1]} cycles after the last commit's B, first: {notes[0][1]}")
                self.logger.info(text)
                self.problems.append(text)

    def allowed(self, start):
        """Set versions a capture that starts at the port in cycle `start` may take."""
        certain = 0
        maybe = []
        for version, answered in enumerate(self.versions, start=1):
            if start >= answered + HOLD_CYCLES:
                certain = version
            elif start >= answered + HOLD_CYCLES - CHAIN_CYCLES - COMMIT_TO_B_CYCLES:
                maybe.append(version)
        return [certain] + [version for version in maybe if version > certain]

    def version_problems(self, run):
        """Every scrambled record names the set it took through its model match; the sets never go back."""
        board = self.env.scoreboard
        problems = []
        taken = []
        for index, planned in enumerate(run.plan):
            capture = board.expected.get(run.sequence_start + index)
            if capture is None or planned.kind != KIND_SCRAMBLED:
                continue
            taken.append((index, getattr(capture, "version", 0)))
        for (index, version), (later, next_version) in zip(taken, taken[1:]):
            if next_version < version:
                problems.append(f"capture {later} took set {next_version} after capture {index} took set {version}")
        self.logger.info(f"sets taken by the scrambled captures: {[version for _, version in taken]}")
        return problems


@pyuvm.test(**watchdog(1_000_000))
class CommitSweepEveryCapture(CommitSweep):
    """A = 0, N = 15, P_S = 4: key, counter and pattern commits at every offset from 0 to 40 cycles
    before a scrambled start."""


@pyuvm.test(**watchdog(1_000_000))
class CommitSweepPattern(CommitSweep):
    """A = 1, N = 15, P = 2, P_S = 5: key, counter and pattern commits at every offset from 0 to 40
    cycles before a scrambled start."""

    periodic = 1
    burst = 5


class GuardedPatternTest(PatternTest):
    ring_slots = 12

    def build_phase(self):
        super().build_phase()
        self.guard = SlotGuard("guard", self)

    def connect_phase(self):
        super().connect_phase()
        self.env.ring.ap.connect(self.guard.analysis_export)

    def expected_size(self, sequence):
        capture = self.env.scoreboard.expected.get(sequence)
        return None if capture is None else len(capture.record)


@pyuvm.test(**watchdog(150_000))
class StrideRefusal(GuardedPatternTest):
    """N = 31, K = 1, per-tap float, A = 1: a 176-byte stride holds the periodic record but not the
    320-byte scrambled one, so the commit is refused. With a guarded stride the pattern runs with no
    write outside a slot, a half-chip commit that outgrows it is refused, and so is a RING_INIT to a
    stride below the scrambled record."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        rng = np.random.default_rng(168)
        length = 31
        self.guard.attach(env.memory.model, self.expected_size)
        periodic_size = record_bytes(records.TAP_FLOAT, length, 1)
        scrambled_size = scrambled_record_bytes(records.TAP_FLOAT)
        if (periodic_size, scrambled_size) != (176, 320):
            raise TestFailure(f"record sizes {periodic_size} and {scrambled_size}, expected 176 and 320")

        # A ring of 176-byte slots takes the periodic set
        plain = ScrambleSet(enable=False)
        spec = PatternSpec(length, 8, plain, fmt=records.TAP_FLOAT, paths=shifted_paths(rng, 0), seed=71)
        await self.setup_ring(periodic_size)
        await self.program(spec.registers())
        committed = dict(regs.committed)

        # The pattern's commit is refused whole
        pattern = ScrambleSet(enable=True, periodic=1, burst=2, window_start=0, anchor=3, key=random_key(rng),
                              counter=int(rng.integers(0, 1 << 62)))
        await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
        await regs.write_all(registers_of(pattern))
        await regs.commit(accepted=False)
        status = await regs.status()
        irq = await regs.read("IRQ_STATUS")
        if not status & reg.COMMIT_ERROR or not irq & reg.IRQ_COMMIT_ERROR:
            self.problems.append(f"a pattern whose scrambled record outgrows the 176-byte stride was accepted "
                                 f"(STATUS {status:#x}, IRQ_STATUS {irq:#x})")
        regs.committed = committed

        # A run on the committed set is still periodic only
        await env.ticker.wait(AFTER_COMMIT_CYCLES)
        plan = spec.plan(6 * 8)
        run = await start_pattern_run(env, spec.stream_factory(plan, 6 * 8 + 2), plan)
        await env.wait_records(range(run.sequence_start, run.sequence_start + run.count), 20_000)
        await regs.wait_state(reg.STATE_IDLE)
        await env.settle()

        # A guarded stride that holds the scrambled record
        stride = guarded_stride(scrambled_size)
        await env.ring.configure(self.ring_base, stride, self.ring_slots)
        self.guard.set_layout(self.ring_base, stride, self.ring_slots, scrambled_size)
        spec.scramble = pattern
        await self.program(spec.registers())
        plan = plan_with(spec, 4)
        total = plan[-1].start_period + plan[-1].periods + 2
        run = await start_pattern_run(env, spec.stream_factory(plan, total), plan)

        # During the run: a half-chip commit (576-byte scrambled record) and a RING_INIT below 320 are refused
        await env.ticker.until(period_cycle(run, length, 4))
        await regs.write("TAP_SPACING", records.HALF_CHIP)
        await regs.commit(accepted=False)
        status = await regs.status()
        if not status & reg.COMMIT_ERROR:
            self.problems.append(f"a half-chip commit with a 576-byte scrambled record over a {stride}-byte stride "
                                 f"was accepted (STATUS {status:#x})")
        await regs.write("TAP_SPACING", records.CHIP)
        limit = total * length // 2 + 8000
        await env.wait_records(range(run.sequence_start, run.sequence_start + run.count), limit)
        await regs.wait_state(reg.STATE_IDLE, limit=limit)
        await env.settle()
        await regs.write("RING_STRIDE", 304)
        code = await regs.control(reg.RING_INIT, expect=None)
        if code != SLVERR:
            self.problems.append(f"RING_INIT to 304 bytes with a pattern committed answered {code}, expected SLVERR")
        await regs.write("RING_STRIDE", stride)
        self.problems += header_problems(run, env.scoreboard.received)
        self.guard.check()
        self.logger.info(f"{self.guard.records_checked} records checked whole inside their own slots")
        self.finish()


@pyuvm.test(**watchdog(40_000))
class ScramblerRegisters(PatternTest):
    """The key registers read 0 before and after a commit, the counter reads back, and the scrambler's
    commit checks refuse P_S = 0 and above 65,536, a noise window past tap 63 and A = 0 in tracking mode."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        rng = np.random.default_rng(169)
        await self.setup_ring(2352)
        scramble = ScrambleSet(enable=True, periodic=1, burst=3, key=random_key(rng), counter=(1 << 128) - 1)
        spec = PatternSpec(31, 4, scramble)
        await self.program(spec.registers())
        for word in range(4):
            for name in (f"SCR_KEY{word}",):
                value = await regs.read(name)
                if value:
                    self.problems.append(f"{name} reads {value:#x} after a commit, expected 0")
            counter = await regs.read(f"SCR_COUNTER{word}")
            if counter != 0xFFFFFFFF:
                self.problems.append(f"SCR_COUNTER{word} reads {counter:#x}, expected 0xffffffff")
        await regs.write("SCR_KEY2", 0x12345678)
        value = await regs.read("SCR_KEY2")
        if value:
            self.problems.append(f"SCR_KEY2 reads {value:#x} after a write, expected 0")

        baseline = dict(regs.committed)
        refusals = [
            ("P_S = 0", {"SCR_BURST": 0}),
            ("P_S = 65,537", {"SCR_BURST": 65537}),
            ("noise window 57 + 8", {"SCR_WINDOW": 57 << 16 | 3 << 24}),
            ("A = 0 in tracking mode", {"MODE": 1, "SCR_CONTROL": 1}),
        ]
        for label, values in refusals:
            await regs.write("IRQ_STATUS", reg.IRQ_COMMIT_ERROR)
            await regs.write_all(values)
            await regs.commit(accepted=False)
            status = await regs.status()
            irq = await regs.read("IRQ_STATUS")
            if not status & reg.COMMIT_ERROR or not irq & reg.IRQ_COMMIT_ERROR:
                self.problems.append(f"{label}: commit accepted (STATUS {status:#x}, IRQ_STATUS {irq:#x})")
            for name in values:
                offset = reg.offset(name)
                await regs.write(offset, baseline.get(offset, reg.REGISTERS[name].reset))
        for label, values in [("P_S = 65,536", {"SCR_BURST": 65536}), ("noise window 56 + 8",
                                                                       {"SCR_WINDOW": 56 << 16 | 3 << 24})]:
            await regs.write_all(values)
            await regs.commit()
            status = await regs.status()
            if status & reg.COMMIT_ERROR:
                self.problems.append(f"{label}: commit refused (STATUS {status:#x})")
        config = config_from(regs.committed)
        self.logger.info(f"committed N = {config.code_length}, checks done")
        if await regs.read("SCR_BURST") != 65536:
            self.problems.append("SCR_BURST does not read back 65,536")
        self.finish()
