"""Probes around run arming, drop accounting under slips and the lock registers."""

import cocotb
import numpy as np
import pyuvm
from tbs_model import AcqSettings, acquire, allowed_dwells, ingress_chips
from tbs_model.channel import pack_words

import acquisition_trials as trials
import programs
import registers as reg
from env import TestFailure, counter_change, read_counters, watchdog
from test_top_run_control import (SINGLE_RECORD_CYCLES, LockRegistersAgree, RunControlTest, drop_count_problems,
                                  early_stop_spec)
from track_env import TrackingTest, single_path_words, tracking_registers

RUN_NAMES = {reg.RUN_SINGLE: "single", reg.RUN_COUNTED: "counted", reg.RUN_CONTINUOUS: "continuous"}
# The run that follows an early end is of another kind
FOLLOWER = {reg.RUN_CONTINUOUS: reg.RUN_SINGLE, reg.RUN_SINGLE: reg.RUN_COUNTED,
            reg.RUN_COUNTED: reg.RUN_CONTINUOUS}
COUNTED_CAPTURES = 3
CONTINUOUS_CAPTURES = 2
SHORT_DELAYS = (0, 1, 2, 3, 5, 8, 12, 17, 23, 30, 38, 47, 58)


# Early ends in every run kind
class ArmingSweep(RunControlTest):
    """Shared reference, N = 31, K = 2, P = 4 (gap free), raw, converter running throughout. A run of each
    kind is STOPped or ABORTed `delay` cycles after its START was answered, then a run of another kind
    follows. The ended run must raise RUN_DONE, start at most the captures numbered before the command
    and give a record for each, except the capture an ABORT discards. The next run must start exactly its
    own captures and give their records, and the model judges every record."""

    delays = SHORT_DELAYS

    def build_phase(self):
        super().build_phase()
        self.maybe_aborted = set()

    def gap_rule(self, missing):
        """A gap made only of captures that an ABORT may have discarded counts nothing."""
        last = self.env.scoreboard.last_sequence
        gap = set(range(last - missing, last))
        if gap <= self.maybe_aborted:
            return "skip"
        return "none"

    async def scenario(self):
        env = self.env
        spec = early_stop_spec()
        env.scoreboard.gap_policy = self.gap_rule
        await self.calibrate(spec)
        rounds = [(command, kind, delay) for delay in self.delays
                  for command in (reg.STOP, reg.ABORT)
                  for kind in (reg.RUN_CONTINUOUS, reg.RUN_SINGLE, reg.RUN_COUNTED)]
        self.play_throughout(spec, 4000 * len(rounds) + 8000)
        aborted = 0
        offsets = []
        for command, kind, delay in rounds:
            label = f"{RUN_NAMES[kind]} run, {'STOP' if command == reg.STOP else 'ABORT'} +{delay}"
            taken, started = await self.end_early(label, command, kind, delay)
            offsets.append(taken)
            aborted += started if command == reg.ABORT else 0
            await self.follow(label, FOLLOWER[kind])
        self.logger.info(f"commands taken {min(offsets)} to {max(offsets)} cycles after START")
        await env.settle()
        lost = [sequence for sequence in range(env.sequence)
                if sequence not in env.scoreboard.received and sequence not in self.maybe_aborted]
        if lost:
            self.note(f"captures {lost[:10]} gave no record and no ABORT can have discarded them")
        await self.check_totals(aborted)
        self.finish()

    async def end_early(self, label, command, kind, delay):
        env = self.env
        regs = env.regs
        await regs.write("IRQ_STATUS", 0x7FF)
        before = await read_counters(regs)
        await regs.write("RUN_CONTROL", kind)
        if kind == reg.RUN_COUNTED:
            await regs.write("CAPTURE_COUNT", COUNTED_CAPTURES)
        first = env.sequence
        earliest = env.ticker.cycle
        await regs.control(reg.START)
        await env.ticker.wait(delay)
        await regs.control(command)
        latest = env.ticker.cycle
        await regs.wait_state(reg.STATE_IDLE, limit=2000)
        irq = await regs.read("IRQ_STATUS")
        started = await regs.read("CAPTURES_STARTED") - before["CAPTURES_STARTED"]
        taken = self.watch.last_control(command) - self.watch.last_control(reg.START)
        if not irq & reg.IRQ_RUN_DONE:
            self.note(f"{label}: IRQ_STATUS {irq:#x} without RUN_DONE")
        # A capture spans 62 cycles, so a command this early finds at most two numbered
        if not 0 <= started <= 2:
            self.note(f"{label}: {started} captures started, command taken {taken} cycles after START")
        if started:
            self.expect_run(earliest, latest, started, back_to_back=True)
        if command == reg.ABORT and started:
            self.maybe_aborted.add(first + started - 1)
        env.sequence = first + started
        self.logger.info(f"{label}: taken {taken} cycles after START, {started} captures started")
        return taken, started

    async def follow(self, label, kind):
        """A run of `kind` right after the early end: exactly its captures, each with a record."""
        env = self.env
        regs = env.regs
        await regs.write("IRQ_STATUS", 0x7FF)
        before = await read_counters(regs)
        first = env.sequence
        await regs.write("RUN_CONTROL", kind)
        if kind == reg.RUN_COUNTED:
            await regs.write("CAPTURE_COUNT", COUNTED_CAPTURES)
        earliest = env.ticker.cycle
        await regs.control(reg.START)
        wanted = {reg.RUN_SINGLE: 1, reg.RUN_COUNTED: COUNTED_CAPTURES,
                  reg.RUN_CONTINUOUS: CONTINUOUS_CAPTURES}[kind]
        latest = env.ticker.cycle + 200
        self.expect_run(earliest, latest, wanted + 2, back_to_back=True)
        if kind == reg.RUN_CONTINUOUS:
            deadline = env.ticker.cycle + 2000
            while await regs.read("CAPTURES_STARTED") - before["CAPTURES_STARTED"] < wanted:
                if env.ticker.cycle > deadline:
                    break
            await regs.control(reg.STOP)
        try:
            await regs.wait_state(reg.STATE_IDLE, limit=2000, poll=8)
        except TestFailure as error:
            self.note(f"{label}, then a {RUN_NAMES[kind]} run: {error}")
            await regs.control(reg.ABORT)
            await regs.wait_state(reg.STATE_IDLE, limit=2000)
        irq = await regs.read("IRQ_STATUS")
        after = await read_counters(regs)
        change = counter_change(before, after)
        started = change["CAPTURES_STARTED"]
        board = env.scoreboard
        for sequence in range(first + started, first + wanted + 2):
            board.expected.pop(sequence, None)
        board.runs[-1].count = started
        env.sequence = first + started
        need = wanted if kind != reg.RUN_CONTINUOUS else started
        if started != need or change["CAPTURES_DROPPED"] or (kind == reg.RUN_CONTINUOUS and started < wanted):
            self.note(f"{label}, then a {RUN_NAMES[kind]} run: counters changed by {change}, expected "
                      f"{need} captures started and none dropped")
        if not irq & reg.IRQ_RUN_DONE:
            self.note(f"{label}, then a {RUN_NAMES[kind]} run: IRQ_STATUS {irq:#x} without RUN_DONE")
        # Its records, judged by the scoreboard as they arrive
        deadline = env.ticker.cycle + SINGLE_RECORD_CYCLES
        sequences = list(range(first, first + started))
        while not set(sequences) <= set(board.received) and env.ticker.cycle < deadline:
            await env.ticker.wait(32)
        missing = [sequence for sequence in sequences if sequence not in board.received]
        if missing:
            self.note(f"{label}, then a {RUN_NAMES[kind]} run: records {missing} not published within "
                      f"{SINGLE_RECORD_CYCLES} cycles")


@pyuvm.test(**watchdog(400_000))
class ArmingSweepShort(ArmingSweep):
    delays = SHORT_DELAYS


# Every delay from 0 to 60, a quarter of them an entry, because one run of all 366 rounds takes
# more memory in the simulator than the machine has
@pyuvm.test(**watchdog(500_000))
class ArmingSweepFull(ArmingSweep):

    @property
    def delays(self):
        quarter = int(cocotb.plusargs.get("quarter", 0))
        return tuple(range(61))[quarter * 16:(quarter + 1) * 16]


# Drop accounting while the elastic buffer slips
class SlipDropShapes(TrackingTest):
    """Shared reference, constant converter data, TIMING_STEP below 2.0 so that the numberer makes more
    than two chips a cycle and the elastic buffer fills and slips, raw records too large for the bus at
    the chosen P, continuous runs. Every record must count as dropped exactly the sequence numbers
    between it and the record before, and CAPTURES_DROPPED must match."""

    ring_slots = 512
    # (TIMING_STEP as a fraction of 2**32, N, K, P)
    shapes = ()
    captures = 250

    async def scenario(self):
        env = self.env
        regs = env.regs
        length_max = max(shape[1] for shape in self.shapes)
        codes_max = max(shape[2] for shape in self.shapes)
        await self.setup_ring(length_max, codes_max)
        problems = []
        previous = -1
        carried = 0
        for step, length, codes, periods in self.shapes:
            label = f"step {step / 2 ** 32:.4f}, N = {length}, K = {codes}, P = {periods}"
            degree = length.bit_length()
            slots = [programs.mseq(degree, seed=3 + 4 * k) for k in range(codes)]
            values = programs.capture_registers(length, slots, periods=periods)
            values[reg.offset("TIMING_STEP_HI")] = step >> 32
            values[reg.offset("TIMING_STEP_LO")] = step & 0xFFFFFFFF
            await env.program(values)
            if await regs.status() & reg.COMMIT_ERROR:
                raise TestFailure(f"{label}: commit refused")
            before = await read_counters(regs)
            slips_before = await regs.read("SLIP_TOTAL")
            # A capture takes P N S samples, four a beat, and the stream outlasts the STOP
            span = periods * length * step / 2 ** 34
            self.play(pack_words(np.full(4 * (int(self.captures * span) + 6000), 31 - 19j)))
            await self.start(reg.RUN_CONTINUOUS)
            await regs.wait_state(reg.STATE_RUN, limit=2000)
            await env.ticker.wait(int(self.captures * span) + 50)
            await regs.control(reg.STOP)
            await regs.wait_state(reg.STATE_IDLE, limit=4000)
            await env.settle(limit=20_000)
            change = counter_change(before, await read_counters(regs))
            slips = await regs.read("SLIP_TOTAL") - slips_before

            headers = [env.collector.received[sequence].header for sequence in env.collector.order
                       if sequence >= before["CAPTURES_STARTED"]]
            last = before["CAPTURES_STARTED"] + change["CAPTURES_STARTED"] - 1
            found, counted, trailing = drop_count_problems(headers, previous, carried, last, change, slips)
            problems += [f"{label}: {problem}" for problem in found]
            self.logger.info(f"{label}: {len(headers)} records, {counted} drops in them ({carried} from the run "
                             f"before), {trailing} after the last, {slips} slips, counters {change}")
            # Drops after a run's last record are counted in the next run's first record
            previous = last - trailing
            carried = trailing
        if problems:
            for problem in problems[:8]:
                self.logger.error(problem)
            raise TestFailure(f"{len(problems)} problems, first: {problems[0]}")


STEP_1_50 = 3 << 31
STEP_1_625 = 13 << 29
STEP_1_75 = 7 << 30
STEP_1_875 = 15 << 29


@pyuvm.test(**watchdog(200_000))
class SlipDropShapesShort(SlipDropShapes):
    shapes = ((STEP_1_625, 19, 1, 2), (STEP_1_75, 15, 2, 2), (STEP_1_875, 23, 1, 1), (STEP_1_50, 17, 2, 2))


# The smallest step and the shortest capture, so captures start or drop 5 or 6 cycles apart
@pyuvm.test(**watchdog(200_000))
class SlipDropShapesShortest(SlipDropShapes):
    shapes = ((STEP_1_50, 15, 1, 1),)


# Lock registers over lock counts and code lengths
class LockCountSweep(LockRegistersAgree):
    """Tracking mode, SEGMENTS 4, LOSS_COUNT 3, a strong clean path, for each (N, LOCK_COUNT) of the list.
    ACQ_STATUS, ACQ_PHASE and STATUS are read in turn, back to back, from START on. Once a read shows
    the lock every later read must show it, with the model's phase."""

    cases = ()
    delays = (9.5, 17.0)

    async def scenario(self):
        env = self.env
        problems = []
        await self.setup_ring(max(length for length, _ in self.cases), 1)
        for length, lock_count in self.cases:
            slot = programs.mseq(length.bit_length(), seed=5)
            code = np.asarray(slot.chips(length))
            settings = AcqSettings(segments=4, detect=0x400, bit=0x30, lock_count=lock_count, loss_count=3,
                                   noise_shift=4)
            values = tracking_registers(length, [slot], 4, loops=trials.loop_settings(length), acquisition=settings)
            await env.program(values)
            beats = trials.trial_beats(length, settings)
            for delay in self.delays:
                words = single_path_words(code, 50 * np.exp(1j * delay), beats, delay=delay)
                result = acquire(ingress_chips(words), code, settings, max_dwells=allowed_dwells(length, settings))
                if not result.locked or result.phase == 0:
                    raise TestFailure(f"N = {length}, delay {delay}: the model gives lock {result.locked} with "
                                      f"phase {result.phase}, so the case does not tell the registers apart")
                problems += await self.watch_lock(words, result.phase,
                                                  f"N = {length}, LOCK_COUNT {lock_count}, delay {delay}")
        if problems:
            raise TestFailure(f"{len(problems)} problems, first: {problems[0]}")


@pyuvm.test(**watchdog(300_000))
class LockCountSweepShort(LockCountSweep):
    cases = tuple((length, count) for length in (31, 41, 127) for count in (1, 2, 3, 4))

