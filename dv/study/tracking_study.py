#!/usr/bin/env python3
"""Loop gains against the drift acceptance test, on the closed-loop tracking model."""

import os
import pathlib
import sys
from multiprocessing import Pool

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from tbs_model.codes import mseq  # noqa: E402
from tbs_model.loops import TrackSettings  # noqa: E402
from tbs_model.tracking import (SIX_PATHS, beats_needed, chip_amplitude, converter_stream,  # noqa: E402
                                farrow_noise_gain, fit_cir, floor_removed_taps, peak_tap_share, plain_taps,
                                processing_gain, run_tracking, six_path_channel)

PERIODS = 256
NOISE_RMS = 6.0
SEED = 31
ERROR_LIMIT_DB = -45.0
PEAK_LOSS_LIMIT_DB = 0.3
GAIN_TOLERANCE_DB = 0.5

CANDIDATES = {
    "reset, FLL on": TrackSettings(fll_enable=1),
    "chosen": TrackSettings(log2_periods=1, fll_enable=1, fll_shift=1, pll_proportional=1, pll_integral=14,
                            dll_proportional=1, dll_integral=13),
    "U = 0": TrackSettings(log2_periods=0, fll_enable=1, fll_shift=1, pll_proportional=1, pll_integral=14,
                           dll_proportional=2, dll_integral=14),
    "U = 2": TrackSettings(log2_periods=2, fll_enable=1, fll_shift=1, pll_proportional=1, pll_integral=15,
                           dll_proportional=2, dll_integral=14),
}

SCENARIOS = {
    "zero": (0.0, 0.0, 0.0),
    "plus": (40.0, 250e3, 0.0),
    "minus": (-40.0, -250e3, 0.0),
    "plus noisy": (40.0, 250e3, NOISE_RMS),
    "minus noisy": (-40.0, -250e3, NOISE_RMS),
}


def one_run(job):
    name, scenario = job
    code = mseq(8)
    ppm, carrier, noise = SCENARIOS[scenario]
    channel = six_path_channel(clock_ppm=ppm, carrier_offset_hz=carrier, noise_rms=noise, seed=SEED)
    words, clean = converter_stream(code, channel, beats_needed(code.size, PERIODS))
    try:
        run = run_tracking(words, code, track=CANDIDATES[name], periods=PERIODS, clean_words=clean)
    except RuntimeError as error:
        return name, scenario, {"failed": str(error)}
    if not run.captures:
        return name, scenario, {"failed": "no lock and capture within the stream"}
    capture = run.captures[0]
    out = {"lock period": run.run_period, "slips": len(capture.slips)}
    removed = floor_removed_taps(capture.bins, code)
    out["peak"] = float(np.max(np.abs(removed)))
    out["error dB"] = 10 * np.log10(fit_cir(removed, SIX_PATHS)[2])
    out["amplitude"] = chip_amplitude(removed, SIX_PATHS, PERIODS)
    out["plain"] = plain_taps(capture.bins, code)
    out["chip noise"] = capture.chip_noise
    return name, scenario, out


def main():
    length = mseq(8).size
    print(f"peak tap share of the six-path channel: {peak_tap_share(SIX_PATHS, length):.3f} (at least 0.28)")
    jobs = [(name, scenario) for name in CANDIDATES for scenario in SCENARIOS]
    with Pool(int(os.environ.get("STUDY_JOBS", "2"))) as pool:
        results = {(name, scenario): out for name, scenario, out in pool.map(one_run, jobs)}

    ideal_gain = 10 * np.log10(PERIODS * length)
    print(f"{'settings':14} {'case':6} {'lock':>5} {'slips':>5} {'error dB':>9} {'peak loss':>9} {'gain dB':>8}")
    for name in CANDIDATES:
        reference = results[(name, "zero")]
        for case in ("plus", "minus"):
            clean, noisy = results[(name, case)], results[(name, case + " noisy")]
            if "failed" in clean or "failed" in noisy or "failed" in reference:
                print(f"{name:14} {case:6} failed: {clean.get('failed') or noisy.get('failed') or reference['failed']}")
                continue
            loss = 20 * np.log10(reference["peak"] / clean["peak"])

            gain = processing_gain(noisy["plain"], SIX_PATHS, PERIODS, noisy["chip noise"], reference["amplitude"])
            verdict = (clean["error dB"] <= ERROR_LIMIT_DB and loss <= PEAK_LOSS_LIMIT_DB
                       and abs(gain - ideal_gain) <= GAIN_TOLERANCE_DB)
            print(f"{name:14} {case:6} {clean['lock period']:5d} {clean['slips']:5d} {clean['error dB']:9.1f} "
                  f"{loss:9.3f} {gain:8.2f} {'pass' if verdict else 'FAIL'}")
    print(f"ideal processing gain {ideal_gain:.2f} dB, noise {NOISE_RMS} LSB rms per rail, Farrow noise gain "
          f"{farrow_noise_gain():.3f} averaged over mu")


if __name__ == "__main__":
    main()
