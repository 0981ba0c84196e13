#!/usr/bin/env python3
"""Cold-acquisition figures on the model: false locks in noise, correct locks in time at -5 dB per chip."""

import argparse
import pathlib
import sys
import time

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "top"))

from acquisition_trials import (SETTINGS, SNR_DB, clip_count, code_chips, draw_trial, run_model,  # noqa: E402
                                score, summary, trial_beats)
from tbs_model import AcqSettings, allowed_dwells  # noqa: E402

FIRST_SEED = 100000
FALSE_LOCK_TARGET = 0
LOCK_TARGET = 0.98


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=2000, help="trials of each kind")
    parser.add_argument("--snr", type=float, default=SNR_DB)
    parser.add_argument("--segments", type=int, default=SETTINGS.segments)
    parser.add_argument("--detect", type=lambda text: int(text, 0), default=SETTINGS.detect)
    parser.add_argument("--lock-count", type=int, default=SETTINGS.lock_count)
    parser.add_argument("--noise-shift", type=int, default=SETTINGS.noise_shift)
    args = parser.parse_args()

    settings = AcqSettings(segments=args.segments, detect=args.detect, bit=SETTINGS.bit,
                           lock_count=args.lock_count, loss_count=SETTINGS.loss_count,
                           noise_shift=args.noise_shift)
    code = code_chips()
    beats = trial_beats(code.size, settings)
    started = time.time()
    outcomes = []
    clips = 0
    for seed in range(FIRST_SEED, FIRST_SEED + args.trials):
        for signal in (False, True):
            trial = draw_trial(seed, signal, snr_db=args.snr)
            words, result = run_model(trial, code, settings, beats)
            clips += clip_count(words)
            outcomes.append(score(trial, result, code.size, settings))

    false_locks, noise_trials, good, signal_trials = summary(outcomes)
    verdicts = {}
    for outcome in outcomes:
        if outcome.trial.signal:
            verdicts[outcome.verdict] = verdicts.get(outcome.verdict, 0) + 1
    dwells = [o.lock_dwell for o in outcomes if o.trial.signal and o.locked]
    rail_values = 2 * 4 * beats * len(outcomes)
    print(f"settings {settings.registers()}")
    print(f"false locks {false_locks} of {noise_trials} noise-only trials")
    print(f"correct locks in time {good} of {signal_trials} at {args.snr:.1f} dB per chip "
          f"({100.0 * good / signal_trials:.2f}%), outcomes {verdicts}")
    print(f"lock dwell mean {np.mean(dwells or [0]):.1f}, max {max(dwells, default=0)}, "
          f"allowed below {allowed_dwells(code.size, settings)}")
    print(f"clip rate {clips / rail_values:.2e} of rail values, {time.time() - started:.0f} s")
    passed = false_locks <= FALSE_LOCK_TARGET and good >= LOCK_TARGET * signal_trials
    print("acquisition study", "PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
