#!/usr/bin/env python3
"""Bit threshold and loss count that hold code lock at -5 dB per chip, by code length."""

import argparse
import os
import pathlib
import sys
import time
from dataclasses import dataclass
from multiprocessing import Pool

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "top"))

from acquisition_trials import (LOOP_LATENCY_BEATS, PULL_IN_LIMIT, draw_trial, loop_settings,  # noqa: E402
                                trial_words)
from tbs_model import AcqSettings, mseq  # noqa: E402
from tbs_model.acquisition import ACQ_BIT_RESET, miss_factor, run_probability  # noqa: E402
from tbs_model.channel import SAMPLES_PER_BEAT, pack_words  # noqa: E402
from tbs_model.tracking import run_tracking  # noqa: E402

LENGTHS = (15, 31, 63, 127, 255)
FIRST_SEED = 7300
SNR_DB = -5.0
NOISE_RMS = 20.0
SEGMENTS = 4

# A run must keep lock for a whole capture of the longest average, and lose it within 4,096
# chips once the transmitter is gone
RUN_PERIODS = 65536
LOST_CHIPS = 4096
FALSE_LOSS_LIMIT = 1e-3
KEEP_LIMIT = 1e-3

BITS = tuple(range(0x10, 0x201, 0x10))
LOSS_COUNTS = tuple(range(1, 25))
RESET_LOSS_COUNT = 3
LOCKED_PERIODS = 1024
NOISE_PERIODS = 600

# Bands of the specification's table, each judged at every length the study ran inside it
BANDS = ((15, 30), (31, 126), (127, 1024))

def signal_periods(length):
    return (PULL_IN_LIMIT if length < 127 else 300) + LOCKED_PERIODS


@dataclass
class TrialPowers:
    length: int
    seed: int
    run_period: object
    signal: np.ndarray
    noise: np.ndarray
    error: str = ""


def noise_only_words(beats, seed):
    rng = np.random.default_rng([FIRST_SEED, seed, 99])
    count = SAMPLES_PER_BEAT * beats
    samples = NOISE_RMS * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    rails = np.clip(np.stack([np.round(samples.real), np.round(samples.imag)]), -128, 127)
    return pack_words(rails[0] + 1j * rails[1])


def one_trial(job):
    """Miss factors of every period: the transmitter on through pull-in and lock, then off."""
    length, seed = job
    code = mseq(length.bit_length())
    trial = draw_trial(FIRST_SEED + seed, True, snr_db=SNR_DB, noise_rms=NOISE_RMS, length=length)
    signal_beats = 6000 + signal_periods(length) * length // 2
    noise_beats = (NOISE_PERIODS + 8) * length // 2
    words = np.concatenate([trial_words(trial, code, signal_beats), noise_only_words(noise_beats, seed)])

    # A bit threshold of 0 never misses, so the run goes on to the end of the words
    settings = AcqSettings(segments=SEGMENTS, bit=0, loss_count=255)
    try:
        run = run_tracking(words, code, track=loop_settings(length), acq_settings=settings, periods=1 << 30,
                           captures=1, max_pull_in=1 << 30, latency=LOOP_LATENCY_BEATS)
    except RuntimeError as error:
        return TrialPowers(length, seed, None, np.zeros(0), np.zeros(0), str(error))
    noise = run.acquisition.noise
    factors = np.array([miss_factor(entry['prompt_power'], noise, length, SEGMENTS) for entry in run.periods])
    first_beats = np.array([entry['first_beat'] for entry in run.periods])
    last_beats = np.array([entry['last_beat'] for entry in run.periods])
    # The alignment counts beats from the acquisition's lock, so beats here are from the run start
    on = last_beats + 2 < signal_beats
    off = first_beats > signal_beats + 2
    return TrialPowers(length, seed, run.run_period, factors[on], factors[off])


def miss_rate(factors, bit):
    """Share of periods that miss at this ACQ_BIT, counting one miss where none was seen."""
    misses = int(np.count_nonzero(factors <= bit / 256.0))
    return max(misses, 1) / factors.size if misses < factors.size else 1.0


def figures(trials, bit, loss_count):
    """(false-loss probability over RUN_PERIODS, probability of keeping lock LOST_CHIPS after the end)."""
    length = trials[0].length
    signal = np.concatenate([trial.signal for trial in trials])
    noise = np.concatenate([trial.noise for trial in trials])
    lost_periods = -(-LOST_CHIPS // length)
    false_loss = run_probability(miss_rate(signal, bit), loss_count, RUN_PERIODS)
    keep = max(0.0, 1.0 - run_probability(noise_miss(noise, bit), loss_count, lost_periods))
    return false_loss, keep


def noise_miss(factors, bit):
    """Share of noise periods that miss, counting one hit where none was seen."""
    hits = int(np.count_nonzero(factors > bit / 256.0))
    return 1.0 - max(hits, 1) / factors.size


def observed_losses(trials, bit, loss_count):
    """Trials whose own signal periods, pull-in included, hold a run of loss_count misses."""
    count = 0
    for trial in trials:
        run = 0
        for factor in trial.signal:
            run = run + 1 if factor <= bit / 256.0 else 0
            if run >= loss_count:
                count += 1
                break
    return count


def choose(trials_by_length, lengths):
    """The setting for a band: the reset values if they meet both limits at every length, else the
    smallest loss count at which some bit threshold meets both, with the bit threshold of the
    least false-loss probability at that count."""
    def worst(bit, loss_count):
        results = [figures(trials_by_length[length], bit, loss_count) for length in lengths]
        return max(r[0] for r in results), max(r[1] for r in results)

    false_loss, keep = worst(ACQ_BIT_RESET, RESET_LOSS_COUNT)
    if false_loss <= FALSE_LOSS_LIMIT and keep <= KEEP_LIMIT:
        return ACQ_BIT_RESET, RESET_LOSS_COUNT
    for loss_count in LOSS_COUNTS:
        meeting = []
        for bit in BITS:
            false_loss, keep = worst(bit, loss_count)
            if false_loss <= FALSE_LOSS_LIMIT and keep <= KEEP_LIMIT:
                meeting.append((false_loss, bit))
        if meeting:
            return min(meeting)[1], loss_count
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=8, help="trials per code length")
    parser.add_argument("--lengths", type=int, nargs="*", default=list(LENGTHS))
    args = parser.parse_args()

    started = time.time()
    jobs = [(length, seed) for length in args.lengths for seed in range(args.trials)]
    with Pool(int(os.environ.get("STUDY_JOBS", "2"))) as pool:
        results = pool.map(one_trial, jobs)

    trials_by_length = {}
    failed = False
    print(f"SNR {SNR_DB} dB per chip, noise {NOISE_RMS} LSB rms per rail, M = {SEGMENTS}, "
          f"{args.trials} trials a length")
    print(f"{'N':>5} {'locked':>7} {'pull-in periods':>22} {'signal periods':>15} {'noise periods':>14}")
    for length in args.lengths:
        trials = [trial for trial in results if trial.length == length]
        good = [trial for trial in trials if trial.run_period is not None and trial.signal.size and trial.noise.size]
        for trial in trials:
            if trial not in good:
                print(f"  N = {length} trial {trial.seed}: {trial.error or 'no lock before the transmitter stopped'}")
        pull_in = [trial.run_period for trial in good]
        span = f"{min(pull_in)}..{max(pull_in)}" if pull_in else "-"
        print(f"{length:5d} {len(good):3d}/{len(trials):<3d} {span:>22} "
              f"{sum(t.signal.size for t in good):15d} {sum(t.noise.size for t in good):14d}")
        if not good:
            failed = True
            continue
        trials_by_length[length] = good

    print(f"\nfalse loss over {RUN_PERIODS} periods and lock kept {LOST_CHIPS} chips after the transmitter stops, "
          f"with every period independent")
    print(f"{'N':>5} {'ACQ_BIT':>8} {'LOSS':>5} {'miss in signal':>15} {'miss in noise':>14} {'false loss':>11} "
          f"{'lock kept':>10} {'trials lost':>12}")
    for length, trials in trials_by_length.items():
        signal = np.concatenate([trial.signal for trial in trials])
        noise = np.concatenate([trial.noise for trial in trials])
        for bit, loss_count in ((ACQ_BIT_RESET, RESET_LOSS_COUNT), (0x100, 4), (0xC0, 6), (0x80, 8), (0x80, 12)):
            false_loss, keep = figures(trials, bit, loss_count)
            print(f"{length:5d} {bit / 256:8.3f} {loss_count:5d} {miss_rate(signal, bit):15.2e} "
                  f"{noise_miss(noise, bit):14.3f} {false_loss:11.2e} {keep:10.2e} "
                  f"{observed_losses(trials, bit, loss_count):5d} of {len(trials)}")

    print(f"\nchosen by band (false loss and lock kept each at most {FALSE_LOSS_LIMIT:g}, smallest loss count)")
    print(f"{'band':>10} {'ACQ_BIT':>8} {'LOSS':>5} {'worst false loss':>17} {'worst lock kept':>16}")
    for low, high in BANDS:
        lengths = [length for length in trials_by_length if low <= length <= high]
        if not lengths:
            continue
        chosen = choose(trials_by_length, lengths)
        if chosen is None:
            print(f"{low:4d}..{high:<5d} no setting meets the false-loss limit")
            failed = True
            continue
        bit, loss_count = chosen
        results = [figures(trials_by_length[length], bit, loss_count) for length in lengths]
        worst_false, worst_keep = max(r[0] for r in results), max(r[1] for r in results)
        print(f"{low:4d}..{high:<5d} {bit:#06x} {loss_count:5d} {worst_false:17.2e} {worst_keep:16.2e}")
    print(f"{time.time() - started:.0f} s")
    print("lock study", "FAIL" if failed else "done")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
