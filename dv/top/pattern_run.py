"""Pattern runs: a transmitter that sends scrambled bursts at the pattern's slots, and the receiver's expected captures."""

from dataclasses import dataclass, field

import numpy as np
from tbs_model import KIND_SCRAMBLED, Channel, Path, ScrambleSet, keystream_chips, registers_of, schedule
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
