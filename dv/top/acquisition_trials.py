"""Cold-acquisition trials: random single-path channels at a fixed SNR per chip, scored on the model."""

from dataclasses import dataclass, replace

import numpy as np
from tbs_model import AcqSettings, Channel, Path, acquire, allowed_dwells, converter_words, ingress_chips, mseq
from tbs_model.acquisition import dwell_first_slot
from tbs_model.channel import ADC_MAX, ADC_MIN, SAMPLES_PER_BEAT, unpack_rails
from tbs_model.loops import TrackSettings

CODE_DEGREE = 8
SNR_DB = -5.0
NOISE_RMS = 20.0
CLOCK_PPM_LIMIT = 40.0
CARRIER_LIMIT_HZ = 250e3
TRIAL_SEED = 5150

SETTINGS = AcqSettings(segments=4, detect=0x400, bit=0x200, lock_count=3, loss_count=3, noise_shift=4)

# Bit threshold and loss count that hold lock at -5 dB per chip, by code length (the lock study)
LOCK_BANDS = (
    (15, 30, 0x30, 4),
    (31, 126, 0x30, 2),
    (127, 1024, 0x200, 3),
)


# The loops of use case 1 do not pull in a 15-chip code at -5 dB, because their FLL integrates a
# discriminator that is mostly noise. Codes under 127 chips run with the FLL off and eight periods
# an update. At -5 dB the phase noise of an update is near the carrier-lock threshold of use case 1,
# so every length takes wider lock thresholds.
LOCK_THRESHOLDS = dict(carrier_threshold=0x1000, code_threshold=0x2000)
LONG_CODE_LOOPS = TrackSettings(log2_periods=1, fll_enable=1, fll_shift=1, pll_proportional=1, pll_integral=14,
                                dll_proportional=1, dll_integral=13, **LOCK_THRESHOLDS)
SHORT_CODE_UPDATE = 3
PULL_IN_LIMIT = 1600

# A correction lands 62 to 68 beats after the beat of its block's last chip, and the integral
# shift of short codes must allow for it (Tracking loops in the specification)
LOOP_LATENCY_BEATS = 65


def loop_settings(length):
    """Loop settings for a run at -5 dB per chip."""
    if length >= 127:
        return LONG_CODE_LOOPS
    integral = int(np.ceil(np.log2(2 * length))) + SHORT_CODE_UPDATE + 4
    return TrackSettings(log2_periods=SHORT_CODE_UPDATE, fll_enable=0, fll_shift=1, pll_proportional=2,
                         pll_integral=integral, dll_proportional=2, dll_integral=integral, **LOCK_THRESHOLDS)


def lock_settings(length, base=SETTINGS):
    """Acquisition settings with the study's bit threshold and loss count for a code length."""
    for low, high, bit, loss_count in LOCK_BANDS:
        if low <= length <= high:
            return replace(base, bit=bit, loss_count=loss_count)
    raise ValueError(f"no lock band holds N = {length}")


@dataclass
class Trial:
    seed: int
    signal: bool
    channel: Channel

    @property
    def delay(self):
        return self.channel.paths[0].delay if self.signal else None


@dataclass
class Outcome:
    trial: Trial
    locked: bool
    in_time: bool
    correct: bool
    phase: object
    true_phase: object
    lock_dwell: object

    @property
    def verdict(self):
        if not self.trial.signal:
            return "false lock" if self.locked else "quiet"
        if not self.locked:
            return "no lock"
        if not self.correct:
            return "wrong phase"
        return "lock" if self.in_time else "late"


def code_chips():
    return mseq(CODE_DEGREE)


def amplitude_for(snr_db, noise_rms):
    """Path magnitude in LSB for an SNR per chip of A^2 over the complex noise variance 2 * rms^2."""
    return float(np.sqrt(10.0 ** (snr_db / 10.0) * 2.0 * noise_rms ** 2))


def draw_trial(seed, signal, snr_db=SNR_DB, noise_rms=NOISE_RMS, length=255):
    rng = np.random.default_rng([TRIAL_SEED, seed, int(signal)])
    delay = rng.uniform(0.0, length)
    amplitude = amplitude_for(snr_db, noise_rms) if signal else 0.0
    channel = Channel(paths=[Path(delay, amplitude * np.exp(1j * rng.uniform(0.0, 2.0 * np.pi)))],
                      carrier_offset_hz=rng.uniform(-CARRIER_LIMIT_HZ, CARRIER_LIMIT_HZ),
                      carrier_phase=rng.uniform(0.0, 2.0 * np.pi),
                      clock_ppm=rng.uniform(-CLOCK_PPM_LIMIT, CLOCK_PPM_LIMIT),
                      noise_rms=noise_rms, seed=int(rng.integers(1 << 31)))
    return Trial(seed, signal, channel)


def trial_set(count, first_seed=0):
    """count noise-only trials and count signal trials from consecutive seeds."""
    seeds = range(first_seed, first_seed + count)
    return [draw_trial(seed, False) for seed in seeds] + [draw_trial(seed, True) for seed in seeds]


def trial_beats(length, settings):
    """Beats that end where the first dwell past the allowed count would begin."""
    return 2 * dwell_first_slot(allowed_dwells(length, settings), settings) // SAMPLES_PER_BEAT


def trial_words(trial, code, beats):
    return converter_words(code, trial.channel, beats)


def clip_count(words):
    i, q = unpack_rails(words)
    return int(np.count_nonzero((i == ADC_MIN) | (i == ADC_MAX)) + np.count_nonzero((q == ADC_MIN) | (q == ADC_MAX)))


def true_phase(trial, length, sample):
    """Sample position modulo 2N of the code start nearest to `sample`, with the clock offset applied."""
    chip_samples = 2.0 * (1.0 + trial.channel.clock_ppm * 1e-6)
    period = np.round((sample / chip_samples - trial.delay) / length)
    return ((period * length + trial.delay) * chip_samples) % (2 * length)


def judge(trial, locked, phase, lock_dwell, length, settings):
    """Outcome of a trial from its lock decision, acquired phase and lock dwell."""
    if not locked:
        return Outcome(trial, False, False, False, None, None, None)
    in_time = lock_dwell < allowed_dwells(length, settings)
    if not trial.signal:
        return Outcome(trial, True, in_time, False, phase, None, lock_dwell)
    truth = true_phase(trial, length, 2 * dwell_first_slot(lock_dwell, settings))
    error = (phase - truth + length) % (2 * length) - length
    return Outcome(trial, True, in_time, abs(error) <= 1.0, phase, truth, lock_dwell)


def score(trial, result, length, settings):
    return judge(trial, result.locked, result.phase, result.lock_dwell, length, settings)


def run_model(trial, code, settings, beats):
    """Model outcome of one trial on its converter words, the DC loop held at zero."""
    words = trial_words(trial, code, beats)
    result = acquire(ingress_chips(words), code, settings, max_dwells=allowed_dwells(code.size, settings))
    return words, result


def summary(outcomes):
    noise = [o for o in outcomes if not o.trial.signal]
    signal = [o for o in outcomes if o.trial.signal]
    false_locks = sum(o.locked for o in noise)
    good = sum(o.verdict == "lock" for o in signal)
    return false_locks, len(noise), good, len(signal)
