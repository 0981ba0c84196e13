"""Tracking-mode acquisition on a code with high periodic sidelobes and on a clean m-sequence, against the model."""

from dataclasses import dataclass

import numpy as np
import pyuvm
from tbs_model import AcqSettings, Channel, Path, acquire, allowed_dwells, ingress_chips

import acquisition_trials as trials
import programs
import records
import registers as reg
import top_coverage
from env import TestFailure, stride_for, watchdog
from test_top_acquisition import AcquisitionTest, Expected, compare, tracking_registers
from test_top_run_control import ControlWatch
from track_env import TrackingTest, single_path_words
from track_env import tracking_registers as track_registers

TRIAL_SEED = 7411
AMPLITUDE = 40.0
NOISE_RMS = 20.0
DIRECTED_PHASE = 0.7
SNRS = (-5.0, 0.0, 5.0, 10.0, 20.0, None)

# A degree-6 m-sequence cut to 41 chips has periodic sidelobes of 11 against a peak of 41, while
# every sidelobe of the full 63-chip and 255-chip m-sequences is -1
CODES = {
    41: programs.mseq(6, seed=5),
    63: programs.mseq(6, seed=5),
    255: programs.mseq(8),
}

RESET_SETTINGS = AcqSettings()
SINGLE_DWELL_LOCK = AcqSettings(lock_count=1)


@dataclass(frozen=True)
class CodeTrial:
    """One trial: a random channel at an SNR per chip (None for no noise), or a directed delay with
    no noise and no offsets."""

    length: int
    snr_db: object = None
    seed: int = 0
    delay: float = None

    @property
    def label(self):
        if self.delay is not None:
            return f"delay {self.delay} chips, no noise"
        snr = "no noise" if self.snr_db is None else f"{self.snr_db:+.0f} dB"
        return f"{snr}, seed {self.seed}"

    @property
    def snr_label(self):
        if self.delay is not None:
            return "directed"
        return "no noise" if self.snr_db is None else f"{self.snr_db:+.0f} dB"

    def trial(self):
        """The channel as a cold-acquisition trial, so that it is judged by the same rule."""
        if self.delay is not None:
            channel = Channel(paths=[Path(self.delay, AMPLITUDE * np.exp(1j * DIRECTED_PHASE))])
            return trials.Trial(self.seed, True, channel)
        snr_key = 0 if self.snr_db is None else 1000 + int(round(10 * self.snr_db))
        rng = np.random.default_rng([TRIAL_SEED, self.length, snr_key, self.seed])

        # Amplitude at most 40 LSB, so that the converter does not clip at high SNR
        if self.snr_db is None:
            amplitude, noise = AMPLITUDE, 0.0
        else:
            amplitude = min(AMPLITUDE, trials.amplitude_for(self.snr_db, NOISE_RMS))
            noise = amplitude / np.sqrt(2.0 * 10.0 ** (self.snr_db / 10.0))
        channel = Channel(paths=[Path(rng.uniform(0.0, self.length),
                                      amplitude * np.exp(1j * rng.uniform(0.0, 2.0 * np.pi)))],
                          carrier_offset_hz=rng.uniform(-trials.CARRIER_LIMIT_HZ, trials.CARRIER_LIMIT_HZ),
                          carrier_phase=rng.uniform(0.0, 2.0 * np.pi),
                          clock_ppm=rng.uniform(-trials.CLOCK_PPM_LIMIT, trials.CLOCK_PPM_LIMIT),
                          noise_rms=noise, seed=int(rng.integers(1 << 31)))
        return trials.Trial(self.seed, True, channel)


def directed(length, step=1):
    """Every half-chip delay of the period, or every step-th one."""
    return [CodeTrial(length, delay=half / 2) for half in range(0, 2 * length, step)]


def random_trials(length, seeds, snrs=SNRS):
    return [CodeTrial(length, snr, seed) for snr in snrs for seed in seeds]


def phase_error(outcome, length):
    """Signed distance in samples from the true phase to the locked one."""
    return (outcome.phase - outcome.true_phase + length) % (2 * length) - length


def verdict(outcome, length):
    """lock, no lock, beside (more than half a chip but at most one chip off) or sidelobe."""
    if not outcome.locked:
        return "no lock"
    error = abs(phase_error(outcome, length))
    if error <= 1.0:
        return "lock"
    return "beside" if error <= 2.0 else "sidelobe"


def model_outcome(spec, code, settings):
    """Converter words of a trial, the model's acquisition of them and its judged outcome."""
    trial = spec.trial()
    words = trials.trial_words(trial, code, trials.trial_beats(spec.length, settings))
    result = acquire(ingress_chips(words), code, settings, max_dwells=allowed_dwells(spec.length, settings))
    return trial, words, result, trials.score(trial, result, spec.length, settings)


class Tally:
    """Outcome counts by group and SNR, for the block and the model."""

    KINDS = ("lock", "beside", "sidelobe", "no lock")

    def __init__(self):
        self.rows = {}

    def add(self, group, snr, block, model):
        row = self.rows.setdefault((group, snr), {"trials": 0, "block": dict.fromkeys(self.KINDS, 0),
                                                  "model": dict.fromkeys(self.KINDS, 0)})
        row["trials"] += 1
        row["block"][block] += 1
        row["model"][model] += 1

    def lines(self):
        out = []
        for (group, snr), row in self.rows.items():
            block = ", ".join(f"{kind} {row['block'][kind]}" for kind in self.KINDS)
            model = ", ".join(f"{kind} {row['model'][kind]}" for kind in self.KINDS)
            out.append(f"{group}, {snr}: {row['trials']} trials; block {block}; model {model}")
        return out

    def count(self, who, kind, group_prefix=""):
        return sum(row[who][kind] for (group, _), row in self.rows.items() if group.startswith(group_prefix))


class CodeAcquisition(AcquisitionTest):
    """Trials on each code and setting, one START to lock or to the end of the allowed dwells each,
    with every register the model predicts compared trial by trial."""

    # (group label, code length, settings, trials)
    groups = ()
    # The subset must hold a sidelobe lock of the model at N = 41, or it does not reach its case
    needs_sidelobe = False

    async def scenario(self):
        env = self.env
        longest = max(length for _, length, _, _ in self.groups)
        await env.ring.configure(self.ring_base, stride_for(records.RAW, longest, 1), self.ring_slots)
        env.ring.run()
        tally = Tally()
        disagreements = []
        for group, length, settings, specs in self.groups:
            slot = CODES[length]
            code = np.asarray(slot.chips(length))
            await env.program(tracking_registers(settings, length, slot))
            for spec in specs:
                trial, words, result, model = model_outcome(spec, code, settings)
                expected = Expected(result)
                await self.start_acquire()
                await self.play_until_lock(words)
                seen = await self.read_seen()
                top_coverage.sample_search(seen.locked)
                problems = compare(seen, expected) + await self.end_run()
                block = trials.judge(trial, seen.locked, seen.phase, seen.dwells - 1, length, settings)
                block_verdict, model_verdict = verdict(block, length), verdict(model, length)
                tally.add(group, spec.snr_label, block_verdict, model_verdict)

                text = f"{group}, {spec.label}: block {block_verdict}, {seen.describe()}; model {model_verdict}"
                if model.locked:
                    text += (f" at phase {result.phase} after dwell {result.lock_dwell}, true phase "
                             f"{model.true_phase:.2f}, off by {phase_error(model, length) / 2:+.2f} chips")
                self.logger.info(text)
                if problems:
                    disagreements.append(f"{group}, {spec.label}: " + "; ".join(problems))
                    self.logger.error(disagreements[-1])

        for line in tally.lines():
            self.logger.info(line)
        if disagreements:
            raise TestFailure(f"{len(disagreements)} trials differ from the model, first: {disagreements[0]}")
        if self.needs_sidelobe and not tally.count("model", "sidelobe", "N = 41"):
            raise TestFailure("no trial at N = 41 gave a sidelobe lock on the model, so the case was not reached")


def short_groups():
    # On the model, delays 26.5 and 28.5 chips at N = 41 lock 9 chips early, and 1.5 and 17.5 chips
    # at N = 63 lock 1.5 and 5.5 chips early
    directed_41 = [CodeTrial(41, delay=delay) for delay in (26.5, 28.5, 5.0, 17.0)]
    directed_63 = [CodeTrial(63, delay=delay) for delay in (1.5, 17.5, 40.0)]
    return (
        ("N = 41, reset settings", 41, RESET_SETTINGS, directed_41 + random_trials(41, range(2))),
        ("N = 63, reset settings", 63, RESET_SETTINGS, directed_63),
        ("N = 255, reset settings", 255, RESET_SETTINGS, [CodeTrial(255, delay=5.0)] + random_trials(255, range(1))),
    )


def long_groups_41():
    return (
        ("N = 41, reset settings", 41, RESET_SETTINGS, directed(41) + random_trials(41, range(30))),
        ("N = 41, LOCK_COUNT 1", 41, SINGLE_DWELL_LOCK, directed(41) + random_trials(41, range(10))),
    )


def long_groups_clean():
    return (
        ("N = 63, reset settings", 63, RESET_SETTINGS, directed(63) + random_trials(63, range(10))),
        ("N = 255, reset settings", 255, RESET_SETTINGS, directed(255, 5) + random_trials(255, range(15))),
        ("N = 255, LOCK_COUNT 1", 255, SINGLE_DWELL_LOCK, directed(255, 10) + random_trials(255, range(5))),
    )


@pyuvm.test(**watchdog(200_000))
class SidelobeAcquisitionSubset(CodeAcquisition):
    groups = short_groups()
    needs_sidelobe = True


@pyuvm.test(**watchdog(2_000_000))
class SidelobeAcquisition41(CodeAcquisition):
    groups = long_groups_41()
    needs_sidelobe = True


@pyuvm.test(**watchdog(2_000_000))
class SidelobeAcquisitionClean(CodeAcquisition):
    groups = long_groups_clean()


def search_registers(values):
    """The search's registers, from the model's result or from the registers read. Periods that miss
    in lock may add to ACQ_STATUS and ACQ_EVENTS once the search has ended, so only the state and
    the detections are kept of those."""
    if not isinstance(values, dict):
        values = Expected(values).registers()
    return (values["ACQ_STATUS"] & 3, values["ACQ_PHASE"], values["ACQ_NOISE"], values["ACQ_DWELLS"],
            values["ACQ_EVENTS"] & 0xFFFF)


class RestartAcquisition(TrackingTest):
    """A continuous tracking run at N = 41 on a clean strong path, restarted by a run-level commit in
    PULL_IN and again 0 to 40 cycles into the new ACQUIRE, with adc_valid high throughout. Each
    search after a restart must be the model's search on the words from some run-start beat near
    the one the registers show: the same phase, dwell count, noise estimate and detections. The
    words repeat every 41 beats, so the beat is known only modulo 41, which is all the model needs."""

    length = 41
    settings = RESET_SETTINGS
    delays = range(41)
    # Beats before and after the STATUS read that first shows the new ACQUIRE in which the
    # run-start beat is looked for
    search_before = 48
    search_after = 16
    search_dwells = 64

    def model_searches(self, words, low, high, settings, code):
        """Run-start beats in low..high and the model's search from each, with lock."""
        beats = trials.trial_beats(self.length, settings) * self.search_dwells // allowed_dwells(self.length, settings)
        out = []
        for beat in range(max(low, 0), high + 1):
            result = acquire(ingress_chips(words[beat:beat + beats]), code, settings)
            if result.locked:
                out.append((beat, result))
        return out

    async def acquisition_registers(self):
        regs = self.env.regs
        return {name: await regs.read(name) for name in ("ACQ_STATUS", "ACQ_PHASE", "ACQ_NOISE", "ACQ_DWELLS",
                                                         "ACQ_EVENTS")}

    async def scenario(self):
        env = self.env
        regs = env.regs
        settings = self.settings
        slot = CODES[self.length]
        code = np.asarray(slot.chips(self.length))
        watch = ControlWatch(env)
        await self.setup_ring(self.length, 1, slots=128)
        await env.program(track_registers(self.length, [slot], 4, loops=trials.loop_settings(self.length),
                                          acquisition=settings, extra={reg.offset("BIN_OFFSET"): 20}))
        words = single_path_words(code, AMPLITUDE * np.exp(1j * DIRECTED_PHASE), 120_000, delay=5.0)
        origin = self.play(words)
        await regs.write("RUN_CONTROL", reg.RUN_CONTINUOUS)
        await regs.control(reg.START)

        problems = []
        sidelobes = 0
        offset = 21
        for delay in self.delays:
            await regs.wait_state((reg.STATE_PULL_IN, reg.STATE_RUN), limit=20_000, poll=1)

            # Restart from PULL_IN, then commit again early in the new ACQUIRE
            await regs.write("BIN_OFFSET", offset)
            await regs.commit()
            await regs.wait_state(reg.STATE_ACQUIRE, limit=2000, poll=1)
            await regs.write("BIN_OFFSET", offset + 1)
            await env.ticker.wait(delay)
            await regs.commit()
            committed = watch.last_control(reg.COMMIT)
            offset = 21 + (offset + 1) % 17
            shown = None
            while shown is None:
                status = await regs.status()
                if reg.status_state(status) == reg.STATE_ACQUIRE and env.ticker.cycle > committed + 2:
                    shown = env.ticker.cycle
            await regs.wait_state((reg.STATE_PULL_IN, reg.STATE_RUN), limit=20_000, poll=1)
            seen = await self.acquisition_registers()

            # The run-start beat from the registers and the model
            estimate = shown - origin
            candidates = self.model_searches(words, estimate - self.search_before, estimate + self.search_after,
                                             settings, code)
            matches = [(beat, result) for beat, result in candidates
                       if search_registers(result) == search_registers(seen)]
            text = (f"commit {delay} cycles into ACQUIRE: ACQ_PHASE {seen['ACQ_PHASE']}, ACQ_DWELLS "
                    f"{seen['ACQ_DWELLS']}, ACQ_NOISE {seen['ACQ_NOISE']}, ACQ_EVENTS {seen['ACQ_EVENTS']:#x}")
            if not matches:
                problems.append(f"{text}: no run-start beat from {estimate - self.search_before} to "
                                f"{estimate + self.search_after} gives this search on the model")
                self.logger.error(problems[-1])
                continue
            beat, result = matches[0]
            truth = (2 * (5.0 - 2 * beat)) % (2 * self.length)
            error = (result.phase - truth + self.length) % (2 * self.length) - self.length
            kind = "lock" if abs(error) <= 1 else ("beside" if abs(error) <= 2 else "sidelobe")
            sidelobes += kind == "sidelobe"
            self.logger.info(f"{text}: the model's search from run-start beats {beat % self.length} modulo "
                             f"{self.length}, true phase {truth:.0f}, {kind} ({error / 2:+.1f} chips)")
        await regs.control(reg.ABORT)
        await regs.wait_state(reg.STATE_IDLE, limit=4000)
        self.logger.info(f"ACQ_COUNTS {settings.registers()['ACQ_COUNTS']:#x}: {len(self.delays)} restarts, "
                         f"{sidelobes} sidelobe locks, {len(problems)} not matched")
        if problems:
            raise TestFailure(f"{len(problems)} searches differ from the model, first: {problems[0]}")


@pyuvm.test(**watchdog(300_000))
class RestartAcquisitionSweep(RestartAcquisition):
    pass


@pyuvm.test(**watchdog(300_000))
class RestartAcquisitionSweepLockOne(RestartAcquisition):
    settings = SINGLE_DWELL_LOCK
