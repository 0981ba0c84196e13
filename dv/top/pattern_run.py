"""Pattern runs: a transmitter that sends scrambled bursts at the pattern's slots, and the receiver's expected captures."""

from dataclasses import dataclass, field

import numpy as np
from tbs_model import KIND_SCRAMBLED, Channel, Path, ScrambleSet, keystream_chips, next_capture, registers_of, schedule
from tbs_model.frontend import capture_timestamp
from tbs_model.record import record_bytes, scrambled_record_bytes

import programs
import records
import registers as reg
import stimulus
import top_coverage
from env import Run, TestFailure
from expected import RunModel
from stimulus import Stream

MARGIN_BEATS = 64
# Latest a drop is known after the end of its capture, in cycles at the chip numbering: its last
# chip leaves the elastic buffer within 4 steps and 39 entries and is on the accumulator port,
# where a missing clean buffer or a full result bank is found, and the answer reaches the
# sequencer within the 32 cycles that PENDING keeps between a capture start or end and a start.
# The sample chain ahead of the numbering delays the end and the replacement's bin 0 alike.
DROP_KNOWN_CYCLES = 4 + 39 + 32
HISTORY_LIMIT = 4096
MSEQ_DEGREE = {15: 4, 31: 5, 63: 6, 127: 7, 255: 8, 511: 9, 1023: 10}


def burst_chips(code, plan, chip_count, sets=None):
    """Transmitter chips from run chip 0: the periodic code, and at every scrambled capture of the
    plan a burst of P_S periods from that capture's keystream position.

    sets(planned), if given, names the set whose key and counter the transmitter uses for that
    burst (None sends no burst). The array is a whole number of periods and ends in periodic
    chips, so read circularly it also gives the periodic code before chip 0.
    """
    code = np.asarray(code, dtype=np.int64)
    length = code.size
    count = (-(-chip_count // length) + 2) * length
    chips = np.resize(code, count)
    for planned in plan:
        if planned.kind != KIND_SCRAMBLED:
            continue
        scramble = planned.scramble if sets is None else sets(planned)
        if scramble is None:
            continue
        start = planned.start_period * length
        burst = planned.scramble.burst * length
        if start + burst > count - 2 * length:
            break
        chips[start:start + burst] = keystream_chips(scramble.key, scramble.counter, planned.position, burst)
    return chips


def random_key(rng):
    return bytes(int(b) for b in rng.integers(0, 256, 16))


@dataclass
class PatternSpec:
    """A shared-reference run with a committed pattern: one m-sequence slot, the format and spacing,
    the scrambler set and the transmitter's channel."""

    length: int
    periods: int
    scramble: ScrambleSet
    fmt: int = records.RAW
    spacing: int = records.CHIP
    floor: int = 0
    paths: list = field(default_factory=lambda: [(3.0, 40 + 10j), (7.5, -12 + 20j)])
    noise_rms: float = 2.0
    seed: int = 1
    slot: programs.SlotProgram = None
    # Key and counter of the transmitter's bursts, by planned capture, when they are not the receiver's
    tx_sets: object = None

    def __post_init__(self):
        if self.slot is None:
            self.slot = programs.mseq(MSEQ_DEGREE[self.length], seed=1 + self.seed % 7)

    def registers(self):
        values = programs.capture_registers(self.length, [self.slot], self.periods, self.fmt, self.floor,
                                            spacing=self.spacing)
        values.update(registers_of(self.scramble))
        return values

    def code(self):
        return programs.codes_of([self.slot], self.length)[0]

    def plan(self, total_periods, first_period=0, set_at=None):
        return schedule(self.length, self.periods, self.scramble, total_periods, first_period, set_at)

    def record_limit(self):
        size = record_bytes(self.fmt, self.length, 1, self.spacing)
        if self.scramble.enable:
            size = max(size, scrambled_record_bytes(self.fmt, self.spacing))
        return size

    def stream_factory(self, plan, total_periods):
        beats = total_periods * self.length // 2 + MARGIN_BEATS
        chips = burst_chips(self.code(), plan, 2 * beats + 32, self.tx_sets)
        channel = Channel(paths=[Path(delay, amplitude) for delay, amplitude in self.paths])
        words = stimulus.transmitters([(chips, channel)], beats, noise_rms=self.noise_rms, seed=self.seed)

        def factory(origin):
            return Stream(words, np.ones(words.size, dtype=bool), origin)
        return factory


@dataclass
class PatternRun(Run):
    """A run whose captures follow a pattern: plan holds one tbs_model Planned entry per capture."""

    plan: list = None
    # alternatives(run, capture), if given, lists the captures that a scrambled record may match
    alternatives: object = None

    def build(self, time_zero):
        if self.captures is None:
            model = RunModel(self.stream, self.start_cycle, time_zero, self.settings)
            self.model = model
            self.captures = model.pattern_captures(self.plan, self.configs, self.sequence_start)
            if self.alternatives is not None:
                for capture in self.captures:
                    if capture.planned.kind == KIND_SCRAMBLED:
                        capture.alternatives = lambda capture=capture: self.alternatives(self, capture)
        return self.captures


@dataclass
class CountedPatternRun(PatternRun):
    """A counted run with a pattern, in which a late-known drop can move the later starts.

    While the count is not spent every capture starts where the previous one ends. A capture that
    needs a drop to be known before it may start (capture i needs drop i - CAPTURE_COUNT + 1) starts
    at the first bin 0 after the drop is known, taken as any bin 0 from the end of the previous
    capture up to late_periods(N) after the end of the dropped capture, moved by the pattern's start
    rule. Each record's timestamp names its start, which must be one of those, and the capture
    expected there is planned afresh from it. Dropped captures show no start, so every start that
    the rule allows them is carried along as a history.
    """

    capture_count: int = 0
    length: int = 0
    periods: int = 0
    scramble: ScrambleSet = None

    def __post_init__(self):
        self.histories = [()]
        self.resolved = -1

    @staticmethod
    def late_periods(length):
        return 2 * DROP_KNOWN_CYCLES // length + 1

    def planned(self, period):
        return next_capture(period, self.length, self.periods, self.scramble)

    def end(self, period):
        return period + self.planned(period).periods

    def options(self, index, starts, dropped):
        """Run periods at which capture `index` may start after the starts of captures 0..index-1."""
        if index == 0:
            return [self.planned(0).start_period]
        earliest = self.end(starts[-1])
        latest = earliest
        needed = index - self.capture_count + 1
        if needed >= 1:
            drops = [position for position in dropped if position < index]
            if len(drops) < needed:
                return []
            latest = max(latest, self.end(starts[drops[needed - 1]]) + self.late_periods(self.length))
        return sorted({self.planned(period).start_period for period in range(earliest, latest + 1)})

    def start_of(self, header, time_zero):
        """Run period whose bin 0 has the record's timestamp, or None."""
        model = self.model
        cycle = time_zero + header.timestamp // 128
        guess = round(2 * (cycle - self.start_cycle) / self.length)
        for period in range(max(0, guess - 2), guess + 3):
            chip = period * self.length
            if chip < model.chip_count and capture_timestamp(model.chips, chip, model.time_origin) == header.timestamp:
                return period
        return None

    def resolve(self, header, board):
        index = header.sequence - self.sequence_start
        if index <= self.resolved:
            return None
        dropped = [position for position in range(index)
                   if self.sequence_start + position not in board.received]
        histories = self.histories
        for position in range(self.resolved + 1, index):
            histories = [starts + (period,) for starts in histories
                         for period in self.options(position, starts, dropped)]
            if len(histories) > HISTORY_LIMIT:
                raise TestFailure(f"more than {HISTORY_LIMIT} start histories before record {header.sequence}")
        start = self.start_of(header, board.time_zero)
        allowed = sorted({period for starts in histories for period in self.options(index, starts, dropped)})
        kept = [starts + (start,) for starts in histories if start in self.options(index, starts, dropped)]
        self.resolved = index
        if start is None:
            board.fail(f"record {header.sequence}: timestamp {header.timestamp} is on no bin 0 of the run")
            self.histories = [starts + (allowed[0],) for starts in histories] if allowed else histories
            return None
        if not kept:
            board.fail(f"record {header.sequence} starts at run period {start}, the specification allows "
                       f"periods {allowed} (capture {index} of a counted run of {self.capture_count}, "
                       f"captures {dropped} dropped)")
            kept = [starts + (start,) for starts in histories]
        self.histories = list(dict.fromkeys(kept))
        planned = self.planned(start)
        if planned.start_period != start:
            return None
        captures = self.model.pattern_captures([planned], self.configs, header.sequence)
        if not captures:
            board.fail(f"record {header.sequence}: the stream ends before its capture at period {start}")
            return None
        capture = captures[0]
        capture.index = index
        return capture

    def drop_kinds(self, board):
        """Kinds of the run's dropped captures, "unknown" where the histories disagree."""
        kinds = {"periodic": 0, "scrambled": 0, "unknown": 0}
        for position in range(self.resolved):
            if self.sequence_start + position in board.received:
                continue
            seen = {self.planned(starts[position]).kind for starts in self.histories}
            if len(seen) != 1:
                kinds["unknown"] += 1
            else:
                kinds["scrambled" if seen.pop() == KIND_SCRAMBLED else "periodic"] += 1
        return kinds


async def start_pattern_run(env, factory, plan, kind=reg.RUN_COUNTED, count=None, configs=None, lead=(2, 6),
                            alternatives=None):
    """START a run with a pattern committed and play the transmitter from a known beat.

    The run is handed to the scoreboard with the plan's captures, at most `count` of them.
    """
    regs = env.regs
    started = await regs.read("CAPTURES_STARTED")
    if started != env.sequence:
        raise TestFailure(f"CAPTURES_STARTED {started}, the testbench counted {env.sequence}")
    count = len(plan) if count is None else count
    await regs.write("RUN_CONTROL", kind)
    if kind == reg.RUN_COUNTED:
        await regs.write("CAPTURE_COUNT", count)
    env.converter.play(None)
    await regs.control(reg.START)
    await regs.wait_state(reg.STATE_RUN)
    origin = env.ticker.cycle + env.rng.randint(*lead)
    stream = factory(origin)
    env.converter.play(stream)
    config = env.committed_config()
    run = PatternRun(stream, origin, config.run, configs or config, env.sequence, count, env.slot_kinds(config),
                     plan=plan[:count], alternatives=alternatives)
    env.logger.info(f"pattern run from cycle {origin}, first sequence {env.sequence}, {count} captures, "
                    f"{sum(p.kind == KIND_SCRAMBLED for p in plan[:count])} scrambled")
    env.scoreboard.add_run(run)
    env.sequence += count
    top_coverage.sample_run({reg.RUN_SINGLE: "single", reg.RUN_COUNTED: "counted",
                             reg.RUN_CONTINUOUS: "continuous"}[kind])
    return run


def period_cycle(run, length, period):
    """TB cycle of the beat that holds run period `period`'s first chip (adc_valid always high)."""
    return run.start_cycle + (period * length) // 2


def header_problems(run, received):
    """Header fields of every received record of a run against its plan, worked out here from the
    committed fields, apart from the model: kind, K, periods done, keystream block and bit."""
    problems = []
    for index, planned in enumerate(run.plan):
        record = received.get(run.sequence_start + index)
        if record is None:
            continue
        header = record.header
        scramble = planned.scramble
        if planned.kind == KIND_SCRAMBLED:
            block = (scramble.counter + planned.position // 128) % (1 << 128)
            want = (1, 1, planned.periods, block, planned.position % 128)
        else:
            want = (0, 1, planned.periods, 0, 0)
        got = (header.kind, header.codes, header.periods, header.ks_block, header.ks_bit)
        if got != want:
            problems.append(f"record {header.sequence}: (kind, K, periods, ks_block, ks_bit) {got}, expected {want}")
        if planned.kind != KIND_SCRAMBLED and header.match:
            problems.append(f"record {header.sequence}: periodic record with the match flag set")
    return problems
