"""Cold acquisition in tracking mode against the model (use case 5), and the tracking-mode sequencer."""

from dataclasses import dataclass, replace

import numpy as np
import pyuvm
from tbs_model import acquire, allowed_dwells, ingress_chips
from tbs_model.acquisition import (NOISE_FRACTION, NOISE_READ_MAX, STATE_IDLE, STATE_LOCKED, STATE_VERIFY,
                                   dwell_first_slot)

import acquisition_trials as trials
import programs
import records
import registers as reg
import top_coverage
from env import TestFailure, TopTest, stride_for, watchdog
from stimulus import Stream

LEAD = (2, 6)
DRAIN_CYCLES = 200
SETTLE_CYCLES = 16
RESTART_WATCH = 400
CODE_LENGTH = 255
COLD_TRIALS = 10
FULL_TRIALS = 200

# Registers added with acquisition and tracking
NEW_REGISTERS = ("ACQ_CONTROL", "ACQ_DETECT", "ACQ_BIT", "ACQ_COUNTS", "ACQ_STATUS", "ACQ_PHASE", "ACQ_NOISE",
                 "ACQ_DWELLS", "TRACK_CONTROL", "PLL_GAINS", "DLL_GAINS", "FLL_GAIN", "LOCK_THRESHOLD", "ACQ_EVENTS",
                 "TRACK_STATUS", "TRACK_FREQ", "TRACK_RATE", "TRACK_ERRORS")
ACQ_STATE_NAMES = {0: "idle", 1: "search", 2: "verify", 3: "locked"}


def tracking_registers(settings, length=CODE_LENGTH, slot=None):
    values = programs.capture_registers(length, [slot or programs.mseq(trials.CODE_DEGREE)])
    values[reg.offset("MODE")] = 1
    values.update({reg.offset(name): value for name, value in settings.registers().items()})
    return values


@dataclass
class Seen:
    """Acquisition registers read after a trial."""

    status: int
    acq_status: int
    phase: int
    noise: int
    dwells: int
    events: int

    @property
    def state(self):
        return reg.status_state(self.status)

    @property
    def locked(self):
        return self.state != reg.STATE_ACQUIRE

    def describe(self):
        return (f"STATUS {self.status:#06x} (state {self.state}), ACQ_STATUS {self.acq_status:#x} "
                f"({ACQ_STATE_NAMES[self.acq_status & 3]}), ACQ_PHASE {self.phase}, ACQ_NOISE {self.noise}, "
                f"ACQ_DWELLS {self.dwells}, ACQ_EVENTS {self.events:#x}")


@dataclass
class Expected:
    """The model's outcome of one trial, as the registers must show it."""

    result: object

    @property
    def locked(self):
        return self.result.locked

    def registers(self):
        result = self.result
        detections = sum(dwell.detected_lane is not None for dwell in result.dwells)
        run_count = result.run_count if result.state == STATE_VERIFY else 0
        noise = min(result.noise >> NOISE_FRACTION, NOISE_READ_MAX)
        values = {"ACQ_STATUS": result.state | run_count << 8, "ACQ_NOISE": noise,
                  "ACQ_DWELLS": len(result.dwells), "ACQ_EVENTS": detections}
        if result.locked:
            values["ACQ_PHASE"] = result.phase
        return values


def compare(seen, expected):
    """Differences between the registers and the model, as text."""
    problems = []
    if seen.locked != expected.locked:
        problems.append(f"lock {seen.locked}, model {expected.locked}")
    if expected.locked and seen.state != reg.STATE_PULL_IN:
        problems.append(f"state {seen.state} after lock, expected PULL_IN")
    if not expected.locked and seen.status & (reg.CODE_LOCK | reg.CARRIER_LOCK):
        problems.append("STATUS shows a loop lock during ACQUIRE")
    actual = {"ACQ_STATUS": seen.acq_status, "ACQ_NOISE": seen.noise, "ACQ_DWELLS": seen.dwells,
              "ACQ_EVENTS": seen.events, "ACQ_PHASE": seen.phase}
    for name, value in expected.registers().items():
        if actual[name] != value:
            problems.append(f"{name} {actual[name]:#x}, model {value:#x}")
    return problems


class AcquisitionTest(TopTest):
    """Tracking-mode runs from START to lock or to the end of the allowed dwells."""

    settings = trials.SETTINGS

    async def setup(self, settings=None):
        env = self.env
        self.code = programs.mseq(trials.CODE_DEGREE).chips(CODE_LENGTH)
        await env.ring.configure(self.ring_base, stride_for(records.RAW, CODE_LENGTH, 1), self.ring_slots)
        env.ring.run()
        await env.program(tracking_registers(settings or self.settings))

    async def start_acquire(self):
        """START with adc_valid low and wait for ACQUIRE, so the first valid beat is the run-start beat."""
        env = self.env
        env.converter.play(None)
        await env.regs.write("IRQ_STATUS", 0x3FF)
        await env.regs.control(reg.START)
        await env.regs.wait_state(reg.STATE_ACQUIRE, limit=2000)
        top_coverage.sample_mode("acquisition")

    async def play_until_lock(self, words):
        """Play words from a known beat, and stop the converter as soon as STATUS leaves ACQUIRE."""
        env = self.env
        origin = env.ticker.cycle + env.rng.randint(*LEAD)
        env.converter.play(Stream(words, np.ones(words.size, dtype=bool), origin))
        deadline = origin + words.size + DRAIN_CYCLES
        while True:
            status = await env.regs.status()
            if reg.status_state(status) != reg.STATE_ACQUIRE or env.ticker.cycle > deadline:
                break
        env.converter.play(None)
        await env.ticker.wait(SETTLE_CYCLES)

    async def read_seen(self):
        regs = self.env.regs
        return Seen(await regs.status(), await regs.read("ACQ_STATUS"), await regs.read("ACQ_PHASE"),
                    await regs.read("ACQ_NOISE"), await regs.read("ACQ_DWELLS"),
                    await regs.read("ACQ_EVENTS"))

    async def end_run(self, control=reg.ABORT):
        """STOP or ABORT, then IDLE with RUN_DONE and acquisition idle."""
        env = self.env
        await env.regs.control(control)
        await env.regs.wait_state(reg.STATE_IDLE, limit=2000)
        problems = []
        irq = await env.regs.read("IRQ_STATUS")
        if not irq & reg.IRQ_RUN_DONE:
            problems.append(f"IRQ_STATUS {irq:#x} without RUN_DONE")
        acq_status = await env.regs.read("ACQ_STATUS")
        if acq_status & 3 != STATE_IDLE:
            problems.append(f"ACQ_STATUS {acq_status:#x}, acquisition not idle")
        await env.regs.write("IRQ_STATUS", 0x3FF)
        return problems

    def expected_for(self, words, settings=None):
        settings = settings or self.settings
        dwells = allowed_dwells(CODE_LENGTH, settings)
        return Expected(acquire(ingress_chips(words), self.code, settings, max_dwells=dwells))

    def beats(self, settings=None):
        return trials.trial_beats(CODE_LENGTH, settings or self.settings)


class ColdAcquisition(AcquisitionTest):
    """Trials of random single-path channels from fixed seeds, each checked against the model."""

    trials_per_kind = COLD_TRIALS
    acceptance = False

    async def scenario(self):
        env = self.env
        await self.setup()
        beats = self.beats()
        disagreements = []
        outcomes = []
        model_outcomes = []
        for trial in trials.trial_set(self.trials_per_kind):
            words = trials.trial_words(trial, self.code, beats)
            expected = self.expected_for(words)
            await self.start_acquire()
            await self.play_until_lock(words)
            seen = await self.read_seen()
            top_coverage.sample_search(seen.locked)
            problems = compare(seen, expected) + await self.end_run()
            kind = "signal" if trial.signal else "noise"
            outcome = trials.judge(trial, seen.locked, seen.phase, seen.dwells - 1, CODE_LENGTH, self.settings)
            outcomes.append(outcome)
            model_outcomes.append(trials.score(trial, expected.result, CODE_LENGTH, self.settings))
            self.logger.info(f"trial {trial.seed} {kind}: {outcome.verdict}, {seen.describe()}")
            if problems:
                disagreements.append(f"trial {trial.seed} {kind}: " + "; ".join(problems))
                self.logger.error(disagreements[-1])

        # Misses, false locks and the figures
        for outcome in outcomes:
            if outcome.verdict not in ("lock", "quiet"):
                kind = "signal" if outcome.trial.signal else "noise"
                self.logger.info(f"miss: trial {outcome.trial.seed} {kind} {outcome.verdict}, phase {outcome.phase}, "
                                 f"true {outcome.true_phase}, lock dwell {outcome.lock_dwell}")
        false_locks, noise_trials, good, signal_trials = trials.summary(outcomes)
        model_false, _, model_good, _ = trials.summary(model_outcomes)
        self.logger.info(f"cold acquisition: {false_locks} false locks in {noise_trials} noise-only trials, "
                         f"{good} of {signal_trials} correct locks in time ({100.0 * good / signal_trials:.1f}%), "
                         f"model {model_false} and {model_good}, {len(disagreements)} trials differ from the model")
        if disagreements:
            raise TestFailure(f"{len(disagreements)} trials differ from the model, first: {disagreements[0]}")
        if self.acceptance and (false_locks or good < 0.98 * signal_trials):
            raise TestFailure(f"acceptance missed: {false_locks} false locks, {good} of {signal_trials} locks")


@pyuvm.test(**watchdog(400_000))
class ColdAcquisitionSubset(ColdAcquisition):
    pass


@pyuvm.test(**watchdog(3_000_000))
class ColdAcquisitionFull(ColdAcquisition):
    trials_per_kind = FULL_TRIALS
    acceptance = True


@pyuvm.test(**watchdog(200_000))
class TrackingSequencer(AcquisitionTest):
    """Tracking-mode transitions that need no loop: ACQUIRE, STOP, ABORT, a run-level commit and lock."""

    def expect(self, condition, message):
        if not condition:
            self.problems.append(message)
            self.logger.error(message)

    async def reset_values_and_fields(self):
        regs = self.env.regs
        for name in NEW_REGISTERS:
            offset, access, reset, mask = (getattr(reg.REGISTERS[name], field)
                                           for field in ("offset", "access", "reset", "mask"))
            value = await regs.read(offset)
            self.expect(value == reset, f"{name} resets to {value:#x}, expected {reset:#x}")
            if access == "RW":
                for pattern in (0xFFFFFFFF, 0, 0xA5C3_5A3C):
                    await regs.write(offset, pattern)
                    value = await regs.read(offset)
                    self.expect(value == pattern & mask, f"{name} wrote {pattern:#x}, reads {value:#x}, "
                                f"expected {pattern & mask:#x}")
                await regs.write(offset, reset)
            else:
                await regs.write(offset, 0xFFFFFFFF, expect=None)
                value = await regs.read(offset)
                self.expect(value == reset, f"{name} changed to {value:#x} by a write")

    async def partial_search(self, words, dwells, settings):
        """Play exactly the beats of `dwells` dwells and check the registers against the model."""
        env = self.env
        beats = 2 * dwell_first_slot(dwells, settings) // 4
        origin = env.ticker.cycle + env.rng.randint(*LEAD)
        env.converter.play(Stream(words[:beats], np.ones(beats, dtype=bool), origin))
        await env.ticker.until(origin + beats + DRAIN_CYCLES)
        seen = await self.read_seen()
        expected = Expected(acquire(ingress_chips(words[:beats]), self.code, settings, max_dwells=dwells))
        self.expect(not expected.locked, "the model locked on a noise stream")
        self.expect(seen.state == reg.STATE_ACQUIRE, f"state {seen.state} in the search, expected ACQUIRE")
        for problem in compare(seen, expected):
            self.expect(False, f"after {dwells} dwells: {problem}")
        return seen

    async def scenario(self):
        env = self.env
        self.problems = []
        await self.reset_values_and_fields()
        await self.setup()
        noise = trials.draw_trial(9001, False)
        words = trials.trial_words(noise, self.code, self.beats())

        # START in tracking mode reaches ACQUIRE, and the search follows the model
        await self.start_acquire()
        await self.partial_search(words, 5, self.settings)
        for problem in await self.end_run(reg.STOP):
            self.expect(False, f"STOP from ACQUIRE: {problem}")
        top_coverage.sample_acquisition_end("STOP in ACQUIRE")

        await self.start_acquire()
        await self.partial_search(words, 3, self.settings)
        for problem in await self.end_run(reg.ABORT):
            self.expect(False, f"ABORT from ACQUIRE: {problem}")
        top_coverage.sample_acquisition_end("ABORT in ACQUIRE")

        # A run-level commit in ACQUIRE restarts the search with the new settings
        await self.start_acquire()
        await self.partial_search(words, 4, self.settings)
        changed = replace(self.settings, segments=2, noise_shift=2)
        await env.regs.write_all(changed.registers())
        await env.regs.commit()
        # RESTART and PENDING can pass between two reads, and the new search only shows once beats
        # arrive, so the restart is judged by the search that follows
        committed = env.ticker.cycle
        seen = []
        while env.ticker.cycle < committed + RESTART_WATCH:
            state = reg.status_state(await env.regs.status())
            acq_status = await env.regs.read("ACQ_STATUS")
            dwells = await env.regs.read("ACQ_DWELLS")
            if not seen or seen[-1][1:] != (state, acq_status, dwells):
                seen.append((env.ticker.cycle - committed, state, acq_status, dwells))
        self.logger.info(f"after the commit, with adc_valid low (cycles, state, ACQ_STATUS, ACQ_DWELLS): {seen}")
        self.expect(seen[-1][1] == reg.STATE_ACQUIRE, f"state {seen[-1][1]} after a run-level commit in ACQUIRE")
        self.expect(all(state in (reg.STATE_ACQUIRE, reg.STATE_RESTART, reg.STATE_PENDING) for _, state, _, _ in seen),
                    f"states after a run-level commit in ACQUIRE: {seen}, expected RESTART, PENDING, ACQUIRE")
        self.expect(seen[-1][2] & 3 == STATE_IDLE or seen[-1][3] == 0,
                    f"the old search still shows after a run-level commit: {seen}")
        irq = await env.regs.read("IRQ_STATUS")
        self.expect(not irq & reg.IRQ_RUN_DONE, f"IRQ_STATUS {irq:#x}: RUN_DONE after a restart")
        await self.partial_search(words, 6, changed)
        top_coverage.sample_acquisition_end("restart in ACQUIRE")
        for problem in await self.end_run(reg.ABORT):
            self.expect(False, f"ABORT after the restart: {problem}")
        await env.program(self.settings.registers())

        # Lock moves the run to PULL_IN
        strong = trials.draw_trial(9002, True, snr_db=10.0)
        words = trials.trial_words(strong, self.code, self.beats())
        expected = self.expected_for(words)
        self.expect(expected.locked, "the model did not lock on a 10 dB signal")
        await self.start_acquire()
        await self.play_until_lock(words)
        seen = await self.read_seen()
        self.logger.info(f"strong signal: {seen.describe()}")
        self.expect(seen.state == reg.STATE_PULL_IN, f"state {seen.state} after lock, expected PULL_IN")
        self.expect(seen.acq_status & 3 == STATE_LOCKED, f"ACQ_STATUS {seen.acq_status:#x} after lock")
        for problem in compare(seen, expected):
            self.expect(False, f"lock: {problem}")
        for problem in await self.end_run(reg.ABORT):
            self.expect(False, f"ABORT from PULL_IN: {problem}")
        top_coverage.sample_acquisition_end("ABORT in PULL_IN")

        if self.problems:
            raise TestFailure(f"{len(self.problems)} sequencer errors, first: {self.problems[0]}")
