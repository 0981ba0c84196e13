"""Run control at the top level: early ends, counted runs with drops, slips, lock registers, commits."""

import numpy as np
import pyuvm
from tbs_model import AcqSettings, ScrambleSet, acquire, allowed_dwells, ingress_chips
from tbs_model.scrambled import HOLD_CYCLES
from tbs_model.channel import pack_words

import acquisition_trials as trials
import programs
import records
import registers as reg
from env import Run, TestFailure, counter_change, read_counters, watchdog
from pattern_run import CountedPatternRun, PatternSpec, period_cycle, random_key
from stimulus import Stream
from test_top_capture import CaptureSpec, CaptureTest
from track_env import LOOP_SETTINGS, TrackingTest, record_taps, single_path_words, tracking_registers

SINGLE_SPACING = 3000
# A single capture at N = 31, P = 4 is published well inside this (capture, correlation, the
# estimator's 1,200-cycle answer and the header)
SINGLE_RECORD_CYCLES = 2600
# About four dwells at N = 127 (156 slots each, two slots a cycle)
ACQUIRE_COMMIT_CYCLES = 300
STATE_NAMES = ("CLEAR", "IDLE", "PENDING", "ACQUIRE", "PULL_IN", "RUN", "STOPPING", "RESTART")


class ControlWatch:
    """Notes the cycle at which each CTRL write is taken (AW and W both accepted)."""

    def __init__(self, env):
        self.dut = env.dut
        self.addresses = []
        self.data = []
        self.taken = []
        env.ticker.handlers.append(self.tick)

    def tick(self, cycle, reset):
        if reset:
            return
        dut = self.dut
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            self.addresses.append((cycle, int(dut.s_axil_awaddr.value)))
        if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
            self.data.append((cycle, int(dut.s_axil_wdata.value)))
        while len(self.taken) < min(len(self.addresses), len(self.data)):
            index = len(self.taken)
            (aw_cycle, address), (w_cycle, value) = self.addresses[index], self.data[index]
            self.taken.append((max(aw_cycle, w_cycle), address, value))

    def last_control(self, bits):
        for cycle, address, value in reversed(self.taken):
            if address == reg.offset("CTRL") and value & bits:
                return cycle
        return None


def drop_count_problems(headers, previous, carried, last, change, slips):
    """Drop accounting of a continuous run that slips: each record counts as dropped, and flags,
    exactly the captures between it and the record before (`previous`, the last record of any
    earlier run, for the first) and discards nothing, CAPTURES_DROPPED grows by what the records
    count, less the `carried` drops of earlier runs that the first record counts, plus the
    captures after the last record up to `last`, and every record read was published. A run
    with no drop or no slip misses its case. Returns the problems, the drops the records count
    and the captures after the last record."""
    problems = []
    counted = 0
    for header in headers:
        missing = header.sequence - previous - 1
        flagged = bool(header.flags & records.FLAG_DROPPED)
        if header.dropped != missing or flagged != (missing > 0) or header.discarded:
            problems.append(f"record {header.sequence} follows record {previous} and counts {header.dropped} "
                            f"dropped, {header.discarded} discarded ({header.flag_names()}), expected {missing} "
                            f"dropped")
        counted += header.dropped
        previous = header.sequence
    trailing = last - previous
    if change["CAPTURES_DROPPED"] != counted - carried + trailing:
        problems.append(f"CAPTURES_DROPPED +{change['CAPTURES_DROPPED']}, the records count {counted} with "
                        f"{carried} from the run before, and {trailing} captures follow the last one")
    if change["RECORDS_PUBLISHED"] != len(headers) or change["RECORDS_DISCARDED"]:
        problems.append(f"counters {change} for {len(headers)} records read")
    if not counted or not slips:
        problems.append(f"{counted} drops and {slips} slips, so the run did not reach its case")
    return problems, counted, trailing


class RunControlTest(CaptureTest):
    """Shared-reference runs on a converter stream that plays throughout, so the block picks each
    run's start beat and the scoreboard places it from the first record's timestamp."""

    def build_phase(self):
        super().build_phase()
        self.problems = []

    def note(self, message):
        self.problems.append(message)
        self.logger.error(message)

    def finish(self):
        problems = self.problems + self.env.scoreboard.errors
        if problems:
            raise TestFailure(f"{len(problems)} problems, first: {problems[0]}")

    async def calibrate(self, spec):
        """One single capture from a known beat, which fixes where the block's time is zero."""
        env = self.env
        await self.setup_ring(spec.fmt, spec.length, len(spec.slots), slots=256)
        self.watch = ControlWatch(env)
        await self.single(spec)
        await env.ring.drain()
        if env.scoreboard.time_zero is None:
            raise TestFailure("the calibration capture did not fix the time origin")

    def play_throughout(self, spec, cycles):
        env = self.env
        factory = spec.stream_factory(captures=2 * cycles // (spec.periods * spec.length) + 2)
        self.stream = factory(env.ticker.cycle + 2)
        env.converter.play(self.stream)

    async def start_on_stream(self, kind):
        """START with the converter running; returns the window that holds the run's start beat."""
        env = self.env
        await env.regs.write("RUN_CONTROL", kind)
        earliest = env.ticker.cycle
        await env.regs.control(reg.START)
        await env.regs.wait_state((reg.STATE_RUN, reg.STATE_STOPPING), limit=2000, poll=1)
        return earliest, env.ticker.cycle

    def expect_run(self, earliest, latest, count, back_to_back=False):
        env = self.env
        config = env.committed_config()
        run = Run(self.stream, None, config.run, config, env.sequence, count, env.slot_kinds(config),
                  back_to_back=back_to_back, earliest=earliest, latest=latest)
        env.scoreboard.add_run(run)
        return run

    async def single_on_stream(self, label):
        """A single run: exactly one capture started, one record published, nothing dropped."""
        env = self.env
        before = await read_counters(env.regs)
        earliest, latest = await self.start_on_stream(reg.RUN_SINGLE)
        sequence = env.sequence
        self.expect_run(earliest, latest, 1)
        deadline = earliest + SINGLE_RECORD_CYCLES
        while sequence not in env.scoreboard.received and env.ticker.cycle < deadline:
            await env.ticker.wait(32)
        await env.regs.wait_state(reg.STATE_IDLE, limit=SINGLE_RECORD_CYCLES)
        await env.ring.drain()
        after = await read_counters(env.regs)
        change = counter_change(before, after)
        got = sorted(number for number in env.scoreboard.received if number >= sequence)
        self.logger.info(f"{label}: START at cycle {earliest}, counters {change}, records {got}")
        wanted = {"CAPTURES_STARTED": 1, "CAPTURES_DROPPED": 0, "RECORDS_PUBLISHED": 1, "RECORDS_DISCARDED": 0}
        if change != wanted or got != [sequence]:
            self.note(f"{label}: counters changed by {change} and records {got} arrived within "
                      f"{SINGLE_RECORD_CYCLES} cycles, expected {wanted} and record {sequence}")
        env.sequence = after["CAPTURES_STARTED"]

    async def singles(self, label, count):
        env = self.env
        start = env.ticker.cycle
        for index in range(count):
            await env.ticker.until(start + index * SINGLE_SPACING)
            await self.single_on_stream(f"{label}, single run {index}")

    async def check_totals(self, aborted=0):
        """Every capture started gave a record or was counted as dropped or discarded, apart from
        the captures that an ABORT ended."""
        env = self.env
        await env.settle()
        counts = await read_counters(env.regs)
        accounted = counts["RECORDS_PUBLISHED"] + counts["CAPTURES_DROPPED"] + counts["RECORDS_DISCARDED"]
        lost = counts["CAPTURES_STARTED"] - accounted
        self.logger.info(f"totals {counts}, {lost} captures neither published nor counted, {aborted} may be aborted")
        if not 0 <= lost <= aborted:
            self.note(f"totals {counts}: {lost} captures neither published nor counted as dropped or discarded, "
                      f"at most {aborted} may have been aborted")
        if len(env.scoreboard.received) != counts["RECORDS_PUBLISHED"]:
            self.note(f"{len(env.scoreboard.received)} records read from the ring, RECORDS_PUBLISHED "
                      f"{counts['RECORDS_PUBLISHED']}")


# Early STOP and ABORT
def early_stop_spec():
    return CaptureSpec(31, [programs.mseq(5, seed=3), programs.mseq(5, seed=21)], periods=4,
                       paths=[[(2.0, 40 + 10j), (6.5, -12 + 20j)], [(4.0, -25 + 30j)]], seed=71)


class EarlyEnd(RunControlTest):
    """Continuous run in shared-reference mode, N = 31, K = 2, P = 4, raw, ended a few cycles after
    START, then single runs 3,000 cycles apart on the same converter stream. A STOP this early may
    find capture 0 not yet numbered, so the stopped run owns no capture or capture 0, which must then
    give its record. Every single run after it gives exactly its own record."""

    control = reg.STOP
    control_name = "STOP"
    # Cycles between the START's B response and the STOP write, and the single runs after each.
    # The last round ends the run once capture 0 has been numbered.
    rounds = ((3, 4), (0, 2), (10, 2), (40, 2))

    async def scenario(self):
        env = self.env
        spec = early_stop_spec()
        if self.control == reg.ABORT:
            # An aborted capture leaves its sequence number unused, with no drop counted
            env.scoreboard.gap_policy = "skip"
        await self.calibrate(spec)
        total = sum(SINGLE_SPACING * (singles + 1) for _, singles in self.rounds) + SINGLE_SPACING
        self.play_throughout(spec, total + 4000)
        await self.single_on_stream("single run before the first early end")
        await env.ticker.wait(SINGLE_SPACING)
        aborted = 0
        for delay, singles in self.rounds:
            aborted += await self.early_end(delay)
            await env.ticker.wait(SINGLE_SPACING // 2)
            await self.singles(f"after {self.control_name} +{delay}", singles)
            await env.ticker.wait(SINGLE_SPACING // 2)
        await self.check_totals(aborted)
        self.finish()

    async def early_end(self, delay):
        env = self.env
        regs = env.regs
        await regs.write("IRQ_STATUS", 0x7FF)
        before = await read_counters(regs)
        await regs.write("RUN_CONTROL", reg.RUN_CONTINUOUS)
        earliest = env.ticker.cycle
        await regs.control(reg.START)
        await env.ticker.wait(delay)
        await regs.control(self.control)
        latest = env.ticker.cycle
        await regs.wait_state(reg.STATE_IDLE, limit=2000)
        irq = await regs.read("IRQ_STATUS")
        started = await regs.read("CAPTURES_STARTED") - before["CAPTURES_STARTED"]
        start_cycle = self.watch.last_control(reg.START)
        end_cycle = self.watch.last_control(self.control)
        self.logger.info(f"START taken at cycle {start_cycle}, {self.control_name} at {end_cycle} "
                         f"({end_cycle - start_cycle} cycles later), {started} captures started")
        if not irq & reg.IRQ_RUN_DONE:
            self.note(f"IRQ_STATUS {irq:#x} without RUN_DONE after the early end")
        if started not in (0, 1):
            self.note(f"{started} captures started by a run ended {end_cycle - start_cycle} cycles after START")
        if self.control == reg.STOP and started == 1:
            # Capture 0 was numbered before the STOP, so it completes and is published
            self.expect_run(earliest, latest, 1, back_to_back=True)
            sequence = env.sequence
            deadline = env.ticker.cycle + SINGLE_RECORD_CYCLES
            while sequence not in env.scoreboard.received and env.ticker.cycle < deadline:
                await env.ticker.wait(32)
            await env.ring.drain()
            if sequence not in env.scoreboard.received:
                self.note(f"the stopped run's capture {sequence} gave no record")
        env.sequence += started
        return started if self.control == reg.ABORT else 0


@pyuvm.test(**watchdog(60_000))
class EarlyStopThenSingles(EarlyEnd):
    control = reg.STOP


@pyuvm.test(**watchdog(60_000))
class EarlyAbortThenSingles(EarlyEnd):
    control = reg.ABORT
    control_name = "ABORT"


@pyuvm.test(**watchdog(60_000))
class TrackingStopInAcquireThenSingles(RunControlTest):
    """A tracking run on a silent converter never locks and is stopped (then aborted) in ACQUIRE, as
    software does when acquisition fails. Shared-reference single runs follow, and each gives exactly
    its own record."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        spec = early_stop_spec()
        await self.calibrate(spec)
        silent = pack_words(np.zeros(4 * 2000, dtype=complex))
        tracking = dict(spec.registers())
        tracking[reg.offset("MODE")] = 1
        tracking.update(LOOP_SETTINGS.registers())
        for control, singles in ((reg.STOP, 3), (reg.ABORT, 2)):
            await env.program(tracking)
            env.converter.play(Stream(silent, np.ones(silent.size, dtype=bool), env.ticker.cycle + 2))
            await regs.write("IRQ_STATUS", 0x7FF)
            before = await read_counters(regs)
            await regs.write("RUN_CONTROL", reg.RUN_CONTINUOUS)
            await regs.control(reg.START)
            await regs.wait_state(reg.STATE_ACQUIRE, limit=2000)
            # Several dwells, so the run-start beat has long passed the chip numbering
            await env.ticker.wait(600)
            status = await regs.status()
            if reg.status_state(status) != reg.STATE_ACQUIRE:
                raise TestFailure(f"STATUS {status:#x} on a silent converter, expected ACQUIRE")
            await regs.control(control)
            await regs.wait_state(reg.STATE_IDLE, limit=2000)
            irq = await regs.read("IRQ_STATUS")
            change = counter_change(before, await read_counters(regs))
            name = "STOP" if control == reg.STOP else "ABORT"
            if not irq & reg.IRQ_RUN_DONE:
                self.note(f"{name} in ACQUIRE: IRQ_STATUS {irq:#x} without RUN_DONE")
            if any(change.values()):
                self.note(f"{name} in ACQUIRE: counters changed by {change}")

            await env.program(spec.registers())
            self.play_throughout(spec, SINGLE_SPACING * (singles + 1))
            await env.ticker.wait(SINGLE_SPACING // 2)
            await self.singles(f"after {name} in ACQUIRE", singles)
        await self.check_totals()
        self.finish()


# ABORT of a capture that holds a buffer, then a run at once
class AbortThenRun(RunControlTest):
    """Shared reference, raw, a gap-free shape. A single run is ABORTed once its capture has reached
    the accumulator, so the capture's buffer gets a clear-only pass, and a counted run of four, then
    a continuous run of four or more, starts as soon as the sequencer is back in IDLE. Each run must
    start exactly its captures, drop none and give their records, which the model judges."""

    spec = None
    followers = ((reg.RUN_COUNTED, 4), (reg.RUN_CONTINUOUS, 4))

    def build_phase(self):
        super().build_phase()
        self.maybe_aborted = set()
        self.clear_only_jobs = 0

    def gap_rule(self, missing):
        """A gap made only of the aborted captures counts nothing."""
        last = self.env.scoreboard.last_sequence
        return "skip" if set(range(last - missing, last)) <= self.maybe_aborted else "none"

    def watch_jobs(self, cycle, reset):
        dut = self.env.dut
        if (not reset and int(dut.accumulator_postcorr_job_valid.value)
                and int(dut.postcorr_accumulator_job_ready.value)
                and int(dut.accumulator_postcorr_job_clear_only.value)):
            self.clear_only_jobs += 1

    async def scenario(self):
        env = self.env
        env.scoreboard.gap_policy = self.gap_rule
        await self.calibrate(self.spec)
        env.ticker.handlers.append(self.watch_jobs)
        self.play_throughout(self.spec, 4000 * len(self.followers) + 4000)
        aborted = 0
        for kind, wanted in self.followers:
            aborted += await self.abort_single()
            await self.follow(kind, wanted)
        await env.settle()
        await self.check_totals(aborted)
        self.finish()

    async def abort_single(self):
        env = self.env
        regs = env.regs
        before = await read_counters(regs)
        jobs = self.clear_only_jobs
        await regs.write("RUN_CONTROL", reg.RUN_SINGLE)
        await regs.control(reg.START)
        deadline = env.ticker.cycle + 400
        while await regs.read("CAPTURES_STARTED") == before["CAPTURES_STARTED"]:
            if env.ticker.cycle > deadline:
                raise TestFailure("the single run started no capture")
        await regs.control(reg.ABORT)
        await regs.wait_state(reg.STATE_IDLE, limit=2000, poll=1)
        started = await regs.read("CAPTURES_STARTED") - before["CAPTURES_STARTED"]
        if started != 1 or self.clear_only_jobs != jobs + 1:
            raise TestFailure(f"{started} captures started and {self.clear_only_jobs - jobs} clear-only "
                              "jobs offered, so the ABORT did not meet a capture holding a buffer")
        self.maybe_aborted.add(env.sequence)
        env.sequence += 1
        return 1

    async def follow(self, kind, wanted):
        env = self.env
        regs = env.regs
        label = f"{'counted' if kind == reg.RUN_COUNTED else 'continuous'} run after the ABORT"
        await regs.write("IRQ_STATUS", 0x7FF)
        before = await read_counters(regs)
        first = env.sequence
        await regs.write("RUN_CONTROL", kind)
        if kind == reg.RUN_COUNTED:
            await regs.write("CAPTURE_COUNT", wanted)
        earliest = env.ticker.cycle
        await regs.control(reg.START)
        run = self.expect_run(earliest, env.ticker.cycle + 200, wanted + 2, back_to_back=True)
        if kind == reg.RUN_CONTINUOUS:
            deadline = env.ticker.cycle + 4000
            while await regs.read("CAPTURES_STARTED") - before["CAPTURES_STARTED"] < wanted:
                if env.ticker.cycle > deadline:
                    break
            await regs.control(reg.STOP)
        await regs.wait_state(reg.STATE_IDLE, limit=4000, poll=8)
        irq = await regs.read("IRQ_STATUS")
        change = counter_change(before, await read_counters(regs))
        started = change["CAPTURES_STARTED"]
        for sequence in range(first + started, first + wanted + 2):
            env.scoreboard.expected.pop(sequence, None)
        run.count = started
        env.sequence = first + started
        if change["CAPTURES_DROPPED"] or started < wanted or (kind == reg.RUN_COUNTED and started != wanted):
            self.note(f"{label}: counters changed by {change}, expected {wanted} captures started "
                      f"{'or more ' if kind == reg.RUN_CONTINUOUS else ''}and none dropped")
        if not irq & reg.IRQ_RUN_DONE:
            self.note(f"{label}: IRQ_STATUS {irq:#x} without RUN_DONE")
        sequences = set(range(first, first + started))
        deadline = env.ticker.cycle + SINGLE_RECORD_CYCLES
        while not sequences <= set(env.scoreboard.received) and env.ticker.cycle < deadline:
            await env.ticker.wait(32)
        missing = sorted(sequences - set(env.scoreboard.received))
        if missing:
            self.note(f"{label}: records {missing} not published within {SINGLE_RECORD_CYCLES} cycles")
        self.logger.info(f"{label}: counters changed by {change}")


@pyuvm.test(**watchdog(40_000))
class AbortThenRun31(AbortThenRun):
    spec = early_stop_spec()


# Capture 0 lasts 60 cycles, which leaves the ABORT time to land in it
@pyuvm.test(**watchdog(40_000))
class AbortThenRun15(AbortThenRun):
    spec = CaptureSpec(15, [programs.mseq(4, seed=5)], periods=8, paths=[[(3.0, 45 - 15j)]], seed=73)


@pyuvm.test(**watchdog(40_000))
class AbortThenRun127(AbortThenRun):
    spec = CaptureSpec(127, [programs.mseq(7, seed=9)], periods=2, paths=[[(9.0, -30 + 35j), (40.5, 12 + 8j)]],
                       seed=79)


# Counted runs with drops
class CountedWithDrops(RunControlTest):
    """Counted runs below the gap-free limit: dropped captures do not count, so each run ends with
    RUN_DONE and exactly CAPTURE_COUNT records, each counting the drops before it."""

    async def counted_run(self, label, count, start, bound):
        """start() begins the run and returns it, bound(run) is the cycle by which it must be IDLE."""
        env = self.env
        regs = env.regs
        board = env.scoreboard
        await regs.write("IRQ_STATUS", 0x7FF)
        before = await read_counters(regs)
        first = env.sequence
        run = await start()
        run_cycle = env.ticker.cycle
        deadline = bound(run)
        status = None
        while env.ticker.cycle < deadline:
            status = await regs.status()
            if reg.status_state(status) == reg.STATE_IDLE:
                break
        ended = env.ticker.cycle
        irq = await regs.read("IRQ_STATUS")
        hung = reg.status_state(status) != reg.STATE_IDLE
        if hung:
            # STOP so that the run's records can still be read and judged
            seen = counter_change(before, await read_counters(regs))
            self.logger.info(f"{label}: at the bound, STATUS {status:#06x} and counters {seen}")
            await regs.control(reg.STOP)
            await regs.wait_state(reg.STATE_IDLE, limit=4000)
        await env.settle(limit=6000)
        after = await read_counters(regs)
        change = counter_change(before, after)
        got = sorted(number for number in board.received if number >= first)
        self.logger.info(f"{label}: RUN at cycle {run_cycle}, STATUS {status:#06x} at {ended}, bound at cycle "
                         f"{deadline}, start beat {run.start_cycle}; counters {change}, records {got}")
        problems = []
        if hung:
            problems.append(f"STATUS {status:#06x} {ended - run.start_cycle} cycles after the start beat, "
                            f"no RUN_DONE by the bound at cycle {deadline}, and the run ended only at a STOP")
        elif not irq & reg.IRQ_RUN_DONE:
            problems.append(f"IRQ_STATUS {irq:#x} without RUN_DONE at IDLE")
        if len(got) != count or change["RECORDS_PUBLISHED"] != count:
            problems.append(f"{len(got)} records {got}, RECORDS_PUBLISHED +{change['RECORDS_PUBLISHED']}, "
                            f"expected {count}")
        if change["CAPTURES_STARTED"] != count + change["CAPTURES_DROPPED"] + change["RECORDS_DISCARDED"]:
            problems.append(f"counters changed by {change}: started is not {count} plus the dropped and discarded")
        if got and got[-1] != after["CAPTURES_STARTED"] - 1:
            problems.append(f"last record {got[-1]}, but CAPTURES_STARTED is {after['CAPTURES_STARTED']}")
        for problem in problems:
            self.note(f"{label}: {problem}")

        # The captures after the run are not expected
        for sequence in range(after["CAPTURES_STARTED"], first + run.count):
            board.expected.pop(sequence, None)
        run.count = after["CAPTURES_STARTED"] - first
        env.sequence = after["CAPTURES_STARTED"]
        return [index for index in range(run.count) if first + index not in board.received]


@pyuvm.test(**watchdog(80_000))
class CountedRunDrops(CountedWithDrops):
    """Shared reference, N = 31, K = 4, P = 2 (the gap-free limit is 8), raw, three counted runs of
    CAPTURE_COUNT 3.

    The bound: the correlator serves one capture at a time, C = K * ceil(N/2) * ceil(N/128) cycles
    each, and a capture spans S = P * N / 2 cycles. A kept capture finds a clean buffer at the
    latest one span after the correlation before it ends, so each of the three ends at most
    S + C + S cycles after the last, and we allow 400 cycles for the pipeline and buffer moves.
    """

    async def scenario(self):
        env = self.env
        env.scoreboard.gap_policy = "drop"
        rng = np.random.default_rng(73)
        spec = CaptureSpec(31, [programs.mseq(5, seed=seed) for seed in (1, 6, 11, 26)], periods=2,
                           paths=[[(3.0 + 2 * k, 30 * np.exp(1j * rng.uniform(0, 2 * np.pi)))] for k in range(4)])
        span = spec.periods * spec.length // 2
        correlation = len(spec.slots) * -(-spec.length // 2) * -(-spec.length // 128)
        limit = 3 * (2 * span + correlation) + 400
        await self.setup_ring(spec.fmt, spec.length, len(spec.slots), slots=256)
        await env.program(spec.registers())

        def start():
            return env.start_run(spec.stream_factory(captures=40), kind=reg.RUN_COUNTED, count=3, captures=40)
        dropped = 0
        for index in range(3):
            dropped += len(await self.counted_run(f"counted run {index}", 3, start,
                                                  lambda run: run.start_cycle + limit))
        if not dropped:
            self.note("no capture was dropped, so the test did not reach its case")
        await self.check_totals()
        self.finish()


@pyuvm.test(**watchdog(160_000))
class CountedRunDropsPattern(CountedWithDrops):
    """Shared reference with a committed pattern: N = 15, P = 1 (the gap-free limit is 2), P_S = 1,
    D0 = 0, so G = 5 and a scrambled span of 6 periods is below the result bank's
    (P_S + G) * N / 2 >= C + 64. With A = 4 a pattern's raw records take 88 beats in 75 cycles,
    more than the bus carries, and periodic captures are dropped. With A = 1 scrambled ones are.
    Counted runs of CAPTURE_COUNT 3 and 24 must each end with RUN_DONE and exactly that many
    records, each matching the model and counting the drops before it.

    Every capture that starts while the count is not spent follows the plan from the run start.
    One that has to wait for a drop to be known may start later, within the bound that
    CountedPatternRun derives, and its record is checked against the pattern and the model at the
    start that its timestamp names. The run bound: at full W rate fewer than one capture in two is
    dropped, and we allow two in three, so the run is over by the end of planned capture
    3 * CAPTURE_COUNT - 1, plus 1,500 cycles for the pipeline and the last record, plus for every
    capture after the count the latest a late drop can move it (the late bound and a slot span)."""

    # (A, counts of the runs) for each committed pattern
    rounds = ((4, (3, 3, 24)), (1, (3, 24)))

    async def scenario(self):
        env = self.env
        regs = env.regs
        env.scoreboard.gap_policy = "drop"
        rng = np.random.default_rng(79)
        dropped = {"periodic": 0, "scrambled": 0, "unknown": 0}
        self.late_starts = 0
        for periodic, counts in self.rounds:
            scramble = ScrambleSet(enable=True, periodic=periodic, burst=1, window_start=0, anchor=2,
                                   key=random_key(rng), counter=int(rng.integers(0, 1 << 62)))
            spec = PatternSpec(15, 1, scramble, seed=79 + periodic)
            if env.ring.count == 0:
                await env.ring.configure(self.ring_base, -(-spec.record_limit() // 16) * 16, 256)
                env.ring.run()
            await env.program(spec.registers())
            status = await regs.status()
            if status & reg.COMMIT_ERROR:
                raise TestFailure(f"pattern commit refused (STATUS {status:#x})")
            await env.ticker.wait(HOLD_CYCLES + 24)

            for index, count in enumerate(counts):
                entries = 3 * count + 8
                pattern = scramble.pattern(spec.length, spec.periods)
                plan = spec.plan(scramble.anchor + (entries // 2 + 2) * pattern)[:entries]
                late = 2 * count * (CountedPatternRun.late_periods(spec.length) + scramble.span(spec.length))
                last = plan[3 * count - 1]
                end = last.start_period + last.periods + late
                total = end + 1500 * 2 // spec.length + 8

                def start(spec=spec, plan=plan, total=total, count=count):
                    return self.start_pattern(spec, plan, total, count)

                def bound(run, spec=spec, end=end):
                    return period_cycle(run, spec.length, end) + 1500
                label = f"A = {periodic}, run {index} of {count}"
                await self.counted_run(label, count, start, bound)
                run = env.scoreboard.runs[-1]
                kinds = run.drop_kinds(env.scoreboard)
                self.logger.info(f"{label}: dropped captures by kind {kinds}, {self.late_count(run)} started off "
                                 f"the plan from the run start")
                for kind, number in kinds.items():
                    dropped[kind] += number
        self.logger.info(f"captures dropped over the runs: {dropped}, {self.late_starts} started off that plan")
        if not dropped["periodic"] or not dropped["scrambled"]:
            self.note(f"drops {dropped}: a periodic and a scrambled drop are needed to reach the case")
        await self.check_totals()
        self.finish()

    def late_count(self, run):
        """Received captures that started elsewhere than the plan from the run start puts them."""
        board = self.env.scoreboard
        starts = run.histories[0]
        late = sum(1 for position in range(run.resolved + 1)
                   if run.sequence_start + position in board.received
                   and starts[position] != run.plan[position].start_period)
        self.late_starts += late
        return late

    async def start_pattern(self, spec, plan, total, count):
        """START a counted run of `count` captures, with the plan from the run start expected."""
        env = self.env
        regs = env.regs
        await regs.write("RUN_CONTROL", reg.RUN_COUNTED)
        await regs.write("CAPTURE_COUNT", count)
        env.converter.play(None)
        await regs.control(reg.START)
        await regs.wait_state(reg.STATE_RUN)
        origin = env.ticker.cycle + env.rng.randint(2, 6)
        stream = spec.stream_factory(plan, total)(origin)
        env.converter.play(stream)
        config = env.committed_config()
        run = CountedPatternRun(stream, origin, config.run, config, env.sequence, len(plan), env.slot_kinds(config),
                                plan=plan, capture_count=count, length=spec.length, periods=spec.periods,
                                scramble=spec.scramble)
        env.scoreboard.add_run(run)
        return run


# Drops while the elastic buffer slips
@pyuvm.test(**watchdog(60_000))
class SlipDropsCountedInNextRecord(TrackingTest):
    """Shared reference, TIMING_STEP 1.5, so 2.67 chips a cycle fill the elastic buffer and it slips,
    constant converter data, N = 19, K = 1, raw, P = 2, continuous. No bus carries a raw record of
    N = 19 at P = 2, so captures are dropped, and each drop must be counted in the next record."""

    captures = 400

    async def scenario(self):
        env = self.env
        regs = env.regs
        length = 19
        await self.setup_ring(length, 1, slots=512)
        values = programs.capture_registers(length, [programs.mseq(5, seed=9)], periods=2)
        values[reg.offset("TIMING_STEP_HI")] = 1
        values[reg.offset("TIMING_STEP_LO")] = 1 << 31
        await env.program(values)
        if await regs.status() & reg.COMMIT_ERROR:
            raise TestFailure("the set with TIMING_STEP 1.5 was refused")
        constant = pack_words(np.full(4 * 8000, 23 - 17j))
        self.play(constant)
        await self.start(reg.RUN_CONTINUOUS)
        await regs.wait_state(reg.STATE_RUN, limit=2000)
        # A capture of 38 chips takes about 14 cycles at this step
        await env.ticker.wait(self.captures * 14)
        await regs.control(reg.STOP)
        await regs.wait_state(reg.STATE_IDLE, limit=4000)
        await env.settle(limit=20_000)
        counts = await read_counters(regs)
        slip_total = await regs.read("SLIP_TOTAL")

        headers = [env.collector.received[sequence].header for sequence in env.collector.order]
        slips = sum(header.slips for header in headers)
        # The only run since reset, so its first record has no earlier drops to count
        problems, counted, trailing = drop_count_problems(headers, -1, 0, counts["CAPTURES_STARTED"] - 1, counts,
                                                          slips)
        problems += [f"record {header.sequence}: {header.periods} periods, N = {header.length}" for header in headers
                     if header.periods != 2 or header.length != length]
        self.logger.info(f"{len(headers)} records, {counted} drops counted in them, {trailing} captures after the "
                         f"last record, {slips} slips in the records, totals {counts}, SLIP_TOTAL {slip_total}")
        if problems:
            for problem in problems[:8]:
                self.logger.error(problem)
            raise TestFailure(f"{len(problems)} problems, first: {problems[0]}")


# Lock registers
@pyuvm.test(**watchdog(60_000))
class LockRegistersAgree(TrackingTest):
    """Tracking mode, N = 41, SEGMENTS 4, LOCK_COUNT 1, LOSS_COUNT 3, a strong clean path of slot 0's
    code. ACQ_STATUS, ACQ_PHASE and STATUS are read in turn from START on. Code lock is one event, so
    the three registers show it from one cycle on, and since the reads go one at a time in order, once
    any read shows the lock every later read must show it too: ACQ_STATUS locked, ACQ_PHASE the
    model's phase p and STATUS.CODE_LOCK set. Only reads issued before the lock cycle may differ."""

    length = 41
    delays = (7.25, 23.5, 36.0)

    async def scenario(self):
        env = self.env
        regs = env.regs
        slot = programs.mseq(6, seed=5)
        code = np.asarray(slot.chips(self.length))
        settings = AcqSettings(segments=4, detect=0x400, bit=0x30, lock_count=1, loss_count=3, noise_shift=4)
        await self.setup_ring(self.length, 1)
        values = tracking_registers(self.length, [slot], 4, loops=trials.loop_settings(self.length),
                                    acquisition=settings)
        await env.program(values)
        beats = trials.trial_beats(self.length, settings)
        problems = []
        phases = []
        for delay in self.delays:
            words = single_path_words(code, 50 * np.exp(1j * delay), beats, delay=delay)
            result = acquire(ingress_chips(words), code, settings, max_dwells=allowed_dwells(self.length, settings))
            if not result.locked or result.phase in [0] + phases:
                raise TestFailure(f"delay {delay}: the model gives lock {result.locked} with phase {result.phase}, "
                                  f"so the case does not tell the registers apart")
            phases.append(result.phase)
            problems += await self.watch_lock(words, result.phase, f"delay {delay}")
        if problems:
            raise TestFailure(f"{len(problems)} problems, first: {problems[0]}")

    async def watch_lock(self, words, phase, label):
        env = self.env
        regs = env.regs
        env.converter.play(None)
        await regs.write("IRQ_STATUS", 0x7FF)
        await regs.control(reg.START)
        reads = []
        shown = {
            "ACQ_STATUS": lambda value: value & 3 == 3,
            "ACQ_PHASE": lambda value: value == phase,
            "STATUS": lambda value: bool(value & reg.CODE_LOCK),
        }
        origin = None
        first_lock = None
        deadline = env.ticker.cycle + 4 * words.size + 2000
        while env.ticker.cycle < deadline:
            for name in shown:
                issued = env.ticker.cycle
                value = await regs.read(name)
                reads.append((issued, name, value, shown[name](value)))
                if first_lock is None and reads[-1][3]:
                    first_lock = len(reads) - 1
                if name == "STATUS" and origin is None and reg.status_state(value) == reg.STATE_ACQUIRE:
                    # The first valid beat is the run-start beat, as the model assumes
                    origin = env.ticker.cycle + 2
                    env.converter.play(Stream(words, np.ones(words.size, dtype=bool), origin))
            if first_lock is not None and len(reads) >= first_lock + 9:
                break
        env.converter.play(None)
        await regs.control(reg.ABORT)
        await regs.wait_state(reg.STATE_IDLE, limit=2000)

        def show(entry):
            issued, name, value, locked = entry
            return f"{name} {value:#x} (issued {issued}, {'lock' if locked else 'no lock'})"
        if first_lock is None:
            return [f"{label}: no register shows lock by cycle {deadline}"]
        self.logger.info(f"{label}: reads from the first lock on: " + ", ".join(map(show, reads[first_lock - 3:])))
        problems = [f"{label}: {show(entry)} after {show(reads[first_lock])}"
                    for entry in reads[first_lock + 1:] if not entry[3]]
        last_status = [entry for entry in reads if entry[1] == "STATUS"][-1]
        if reg.status_state(last_status[2]) not in (reg.STATE_PULL_IN, reg.STATE_RUN):
            problems.append(f"{label}: {show(last_status)}, expected PULL_IN after lock")
        for problem in problems[:4]:
            self.logger.error(problem)
        return problems


# Run-level commits in tracking mode
@pyuvm.test(**watchdog(200_000))
class TrackingCommitKeepsLock(TrackingTest):
    """Tracking mode, N = 127, one clean path, BIN_OFFSET 20, continuous run. A run-level commit of
    BIN_OFFSET in ACQUIRE, then in PULL_IN, then in RUN, restarts the run through PENDING and ACQUIRE.
    None of them is a loss of lock, so IRQ_STATUS.LOCK_LOST stays clear, every record comes without
    the lock-lost flag, and the run locks again and puts the tracked path at the new offset."""

    length = 127
    periods = 4
    slot = programs.mseq(7, seed=11)

    async def begin(self, beats):
        """Program the run, play the channel and START a continuous run."""
        env = self.env
        slot = self.slot
        code = np.asarray(slot.chips(self.length))
        await self.setup_ring(self.length, 1, slots=128)
        values = tracking_registers(self.length, [slot], self.periods, extra={reg.offset("BIN_OFFSET"): 20})
        await env.program(values)
        self.play(single_path_words(code, 40 * np.exp(0.7j), beats, delay=5.0))
        await env.regs.write("IRQ_STATUS", 0x7FF)
        await self.start(reg.RUN_CONTINUOUS)
        self.commits = [(0, 20)]
        self.problems = []

    async def scenario(self):
        env = self.env
        regs = env.regs
        await self.begin(60_000)

        # Commit in ACQUIRE, some dwells into the search
        await regs.wait_state(reg.STATE_ACQUIRE, limit=2000, poll=1)
        await env.ticker.wait(ACQUIRE_COMMIT_CYCLES)
        await self.commit_in(reg.STATE_ACQUIRE, 30)
        await self.wait_for(reg.STATE_PULL_IN, "lock after the commit in ACQUIRE")

        # Commit in PULL_IN
        await self.commit_in(reg.STATE_PULL_IN, 40)
        await self.wait_for(reg.STATE_RUN, "lock after the commit in PULL_IN")

        # Commit in RUN, while a capture of the new run is open
        first = len(env.collector.order)
        await self.wait_records(first + 1, 20_000, poll=64)
        await env.ticker.wait(self.periods * self.length // 4)
        await self.commit_in(reg.STATE_RUN, 60)
        await self.wait_for(reg.STATE_RUN, "lock after the commit in RUN", after=(reg.STATE_ACQUIRE,))
        second = len(env.collector.order)
        await self.wait_records(second + 2, 20_000, poll=64)
        await self.end()

    async def end(self):
        """STOP, then judge the records: no lock-lost flag, and the peak at the offset in force
        when the capture started."""
        env = self.env
        regs = env.regs
        await regs.control(reg.STOP)
        await regs.wait_state(reg.STATE_IDLE, limit=4000)
        await env.settle(limit=20_000)
        irq = await regs.read("IRQ_STATUS")
        if irq & reg.IRQ_LOCK_LOST:
            self.problems.append(f"IRQ_STATUS {irq:#x} with LOCK_LOST at the end")
        low, high = env.scoreboard.time_zero_window
        for sequence in env.collector.order:
            header, taps = record_taps(env.collector.received[sequence])
            peak = int(np.argmax(np.abs(taps[0])))
            start = (low + high) // 2 + header.timestamp // 128
            offset = [value for cycle, value in self.commits if cycle < start][-1]
            self.logger.info(f"record {header.sequence}: {header.periods} periods, flags {header.flag_names()}, "
                             f"start near cycle {start}, peak tap {peak}, BIN_OFFSET {offset}")
            if header.flags & records.FLAG_LOCK_LOST or header.periods != self.periods:
                self.problems.append(f"record {header.sequence}: {header.periods} periods, {header.flag_names()}")
            if abs(peak - offset) > 1:
                self.problems.append(f"record {header.sequence}: peak at tap {peak}, BIN_OFFSET {offset}")
        if self.problems:
            raise TestFailure(f"{len(self.problems)} problems, first: {self.problems[0]}")

    async def commit_in(self, state, offset):
        """Write BIN_OFFSET, then COMMIT as soon as STATUS shows the state."""
        env = self.env
        regs = env.regs
        await regs.write("BIN_OFFSET", offset)
        deadline = env.ticker.cycle + 60_000
        while reg.status_state(await regs.status()) != state:
            if env.ticker.cycle > deadline:
                raise TestFailure(f"not in {STATE_NAMES[state]} within 60,000 cycles")
        await regs.commit()
        self.commits.append((env.ticker.cycle, offset))
        after = reg.status_state(await regs.status())
        self.logger.info(f"cycle {env.ticker.cycle}: BIN_OFFSET {offset} committed in {STATE_NAMES[state]}, "
                         f"then {STATE_NAMES[after]}")
        # A commit in PULL_IN or ACQUIRE restarts at once, one in RUN waits in RESTART for the capture
        expected = (reg.STATE_RESTART,) if state == reg.STATE_RUN else (reg.STATE_RESTART, reg.STATE_PENDING,
                                                                        reg.STATE_ACQUIRE)
        if after not in expected:
            raise TestFailure(f"state {STATE_NAMES[after]} after the commit, so it did not land in "
                              f"{STATE_NAMES[state]}")

    async def wait_for(self, state, label, limit=60_000, after=()):
        """Poll STATUS and IRQ_STATUS until the state is reached; LOCK_LOST must stay clear."""
        env = self.env
        regs = env.regs
        deadline = env.ticker.cycle + limit
        seen = []
        pending = list(after)
        while True:
            status = await regs.status()
            irq = await regs.read("IRQ_STATUS")
            current = reg.status_state(status)
            if not seen or seen[-1][1] != current:
                seen.append((env.ticker.cycle, current))
            if pending and current == pending[0]:
                pending.pop(0)
            if irq & reg.IRQ_LOCK_LOST:
                # Noted and cleared, so that the later commits are judged too
                names = [(cycle, STATE_NAMES[value]) for cycle, value in seen]
                self.problems.append(f"{label}: IRQ_STATUS {irq:#x} sets LOCK_LOST on a clean channel, "
                                     f"states {names}")
                self.logger.error(self.problems[-1])
                await regs.write("IRQ_STATUS", reg.IRQ_LOCK_LOST)
            if current == state and not pending:
                break
            if env.ticker.cycle > deadline:
                names = [(cycle, STATE_NAMES[value]) for cycle, value in seen]
                raise TestFailure(f"{label}: not in {STATE_NAMES[state]} within {limit} cycles, states {names}")
        self.logger.info(f"{label}: states {[(cycle, STATE_NAMES[value]) for cycle, value in seen]}")


@pyuvm.test(**watchdog(120_000))
class TrackingCommitEarlyInAcquire(TrackingCommitKeepsLock):
    """The same channel, with commits in PULL_IN and twice in RUN, and a commit in ACQUIRE as soon as
    the second restart from RUN has reached ACQUIRE, while the back end may still hold the old run's
    last capture. The run must lock again with LOCK_LOST clear and no checker firing."""

    async def scenario(self):
        env = self.env
        regs = env.regs
        await self.begin(40_000)
        await self.commit_in(reg.STATE_PULL_IN, 40)
        await self.wait_for(reg.STATE_RUN, "lock after the commit in PULL_IN")
        await self.wait_records(1, 20_000, poll=64)
        await self.commit_in(reg.STATE_RUN, 60)
        await self.wait_for(reg.STATE_RUN, "lock after the first commit in RUN", after=(reg.STATE_ACQUIRE,))
        await self.wait_records(len(env.collector.order) + 1, 20_000, poll=64)
        await self.commit_in(reg.STATE_RUN, 30)
        await self.commit_in(reg.STATE_ACQUIRE, 50)

        # The restart from RUN has ended before ACQUIRE, so a LOCK_LOST seen now is that restart's
        irq = await regs.read("IRQ_STATUS")
        if irq & reg.IRQ_LOCK_LOST:
            self.problems.append(f"restart after the second commit in RUN: IRQ_STATUS {irq:#x} sets LOCK_LOST")
            self.logger.error(self.problems[-1])
            await regs.write("IRQ_STATUS", reg.IRQ_LOCK_LOST)
        await self.wait_for(reg.STATE_RUN, "lock after the commit in ACQUIRE")
        await self.wait_records(len(env.collector.order) + 1, 20_000, poll=64)
        await self.end()


@pyuvm.test(**watchdog(400_000))
class TrackingCommitSweep(TrackingCommitKeepsLock):
    """The same channel. A commit in PULL_IN restarts the run, and a second commit follows 0 to 40
    cycles after STATUS first shows the new ACQUIRE, while chips of the locked run are still on their
    way to the numberer; every third one is followed at once by a third commit inside the RESTART.
    Then a commit in RUN, and a second one 0 to 40 cycles after STATUS first shows RESTART. Every
    restart must go through PENDING and ACQUIRE and lock again with LOCK_LOST clear, no checker may
    fire, and the records put the path at the offset in force. An m-sequence of N = 63 puts a chip
    of code phase 0 among most windows of old chips that follow an early commit."""

    length = 63
    slot = programs.mseq(6, seed=5)

    async def scenario(self):
        env = self.env
        self.watch = ControlWatch(env)
        await self.begin(260_000)
        self.offsets = {}
        offsets = iter(5 + (7 * index) % 30 for index in range(1, 1000))

        # Commits early in ACQUIRE
        for delay in range(41):
            await self.wait_for(reg.STATE_PULL_IN, f"lock before ACQUIRE delay {delay}")
            await self.commit_in(reg.STATE_PULL_IN, next(offsets))
            await self.commit_after(reg.STATE_ACQUIRE, delay, next(offsets), second=delay % 3 == 0)

        # Second commits inside a RESTART from RUN
        for delay in range(41):
            await self.wait_for(reg.STATE_RUN, f"lock before RESTART delay {delay}", after=(reg.STATE_ACQUIRE,))
            await self.wait_records(len(env.collector.order) + 1, 20_000, poll=64)
            await self.commit_in(reg.STATE_RUN, next(offsets))
            await self.commit_after(reg.STATE_RESTART, delay, next(offsets))
        await self.wait_for(reg.STATE_RUN, "lock after the sweep", after=(reg.STATE_ACQUIRE,))
        await self.wait_records(len(env.collector.order) + 2, 20_000, poll=64)
        self.logger.info(f"commit offsets after the state was entered, as (earliest, latest): {self.offsets}")
        await self.end()

    async def commit_after(self, state, delay, offset, second=False):
        """Commit BIN_OFFSET `delay` cycles after STATUS first shows `state`. The commit's offset from
        the state's entry lies between the read before and the read that showed it."""
        env = self.env
        regs = env.regs
        await regs.write("BIN_OFFSET", offset)
        before = env.ticker.cycle
        deadline = before + 4000
        while True:
            status = await regs.status()
            if reg.status_state(status) == state:
                break
            if env.ticker.cycle > deadline:
                raise TestFailure(f"not in {STATE_NAMES[state]} within 4,000 cycles")
            before = env.ticker.cycle
        seen = env.ticker.cycle
        await env.ticker.wait(delay)
        await regs.commit()
        taken = self.watch.last_control(reg.COMMIT)
        self.commits.append((taken, offset))
        self.offsets[(STATE_NAMES[state], delay)] = (taken - seen, taken - before)
        if second:
            await regs.write("BIN_OFFSET", offset + 1)
            await regs.commit()
            self.commits.append((self.watch.last_control(reg.COMMIT), offset + 1))
