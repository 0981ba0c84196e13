#!/usr/bin/env python3
"""Pulse roll-off and first-path estimator study on two-path channels."""

import os
import pathlib
import sys
from multiprocessing import Pool

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "rtl" / "gen"))

import gen_farrow_table  # noqa: E402
from scipy.optimize import least_squares  # noqa: E402
from tbs_model.firstpath import FirstPathEstimator  # noqa: E402
from tbs_model.pulse import ROLL_OFF, raised_cosine, raised_cosine_slope  # noqa: E402

SEED = 7160
ROLL_OFFS = (0.25, 0.30, 0.35, 0.40, 0.45, 0.50)
CHANNELS = 3000
ACCEPTANCE = 200
EXTRA_CHANNELS = 500
BOUND_CHANNELS = 1000
TARGET = 0.95
TOLERANCE = 1.0 / 16.0
FARROW_TARGET_DB = -55.0

# Channel: a 255-chip code, first path near chip 40, the later path 6 dB stronger
CODE_LENGTH = 255
FIRST_CHIP = 40
SEPARATION = (1.0, 8.0)
STRONGER_DB = 6.0
SNR_DB = 20.0
TAP_SCALE = 2.0 ** 20
NOISE_START = 128
NOISE_LOG2 = 6

# Estimator settings (FP_CONTROL threshold factor 24.0, window 32 chips)
FACTOR = 24.0
WINDOW = 32


def channel(index, roll_off, snr_db=SNR_DB, second=True, common_noise=False):
    """Half-chip CIR of one seeded channel, as the correlator delivers it.

    The noise floor is the per-tap noise power of the correlated output, and the first path
    (amplitude 1, so a tap of exactly 1 when it sits on a chip instant) is snr_db above it.
    Independent noise on every on-time and mid-chip tap is what the plain correlation of white
    converter noise gives. With common_noise, half of that power is instead shared by all
    on-time taps and half of it by all mid-chip taps, which is what floor removal does.
    """
    rng = np.random.default_rng([SEED, index])
    first = FIRST_CHIP + rng.uniform(0.0, 1.0)
    separation = rng.uniform(*SEPARATION)
    first_amp = np.exp(2j * np.pi * rng.uniform())
    later_amp = 10.0 ** (STRONGER_DB / 20.0) * np.exp(2j * np.pi * rng.uniform())
    sigma = np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
    noise = sigma * (rng.standard_normal(2 * CODE_LENGTH) + 1j * rng.standard_normal(2 * CODE_LENGTH))
    shared = sigma * (rng.standard_normal(2) + 1j * rng.standard_normal(2))
    if common_noise:
        noise = noise / np.sqrt(2.0)
        noise[0::2] += shared[0] / np.sqrt(2.0)
        noise[1::2] += shared[1] / np.sqrt(2.0)

    delay = np.arange(2 * CODE_LENGTH) / 2.0
    cir = first_amp * raised_cosine(delay - first, roll_off) + noise
    if second:
        cir += later_amp * raised_cosine(delay - first - separation, roll_off)
    cir = np.round(cir.real * TAP_SCALE) + 1j * np.round(cir.imag * TAP_SCALE)

    # Noise mean exactly as the statistics take it, on the on-time taps
    window = cir[0::2][NOISE_START:NOISE_START + (1 << NOISE_LOG2)]
    power = window.real.astype(np.int64) ** 2 + window.imag.astype(np.int64) ** 2
    noise_mean = int(power.sum()) >> NOISE_LOG2
    return first, separation, cir[0::2], cir[1::2], noise_mean


def trial(task):
    index, roll_off, options, fixed_point = task
    first, separation, ontime, midchip, noise_mean = channel(index, roll_off, **options)
    estimator = FirstPathEstimator(roll_off=roll_off, factor=FACTOR, window_chips=WINDOW,
                                   fixed_point=fixed_point)
    result = estimator.estimate(ontime, midchip, noise_mean)
    return index, separation, first, result.delay / 64.0


def joint_fit(task):
    """Two-path least-squares fit started at the truth, rounded to 1/64 chip: a practical bound."""
    index, roll_off = task
    first, separation, ontime, midchip, _ = channel(index, roll_off)
    cir = np.empty(2 * len(ontime), dtype=complex)
    cir[0::2] = ontime
    cir[1::2] = midchip
    lo, hi = int(2 * first) - 20, int(2 * (first + separation)) + 20
    delay = np.arange(lo, hi) / 2.0
    taps = cir[lo:hi] / TAP_SCALE

    def residual(x):
        model = ((x[2] + 1j * x[3]) * raised_cosine(delay - x[0], roll_off)
                 + (x[4] + 1j * x[5]) * raised_cosine(delay - x[1], roll_off))
        diff = taps - model
        return np.concatenate([diff.real, diff.imag])

    basis = np.stack([raised_cosine(delay - first, roll_off),
                      raised_cosine(delay - first - separation, roll_off)], axis=1)
    amp = np.linalg.lstsq(basis, taps, rcond=None)[0]
    start = [first, first + separation, amp[0].real, amp[0].imag, amp[1].real, amp[1].imag]
    fit = least_squares(residual, start).x[0]
    return abs(np.round(fit * 64) / 64 - first) <= TOLERANCE


def lone_path_bound(roll_off):
    """Cramér-Rao bound (chip rms) on the delay of a lone path from the half-chip taps."""
    snr = 10.0 ** (SNR_DB / 10.0)
    delay = np.arange(-40, 41) / 2.0
    bounds = [1.0 / np.sqrt(2.0 * snr * np.sum(raised_cosine_slope(delay - f, roll_off) ** 2))
              for f in np.linspace(0.0, 0.5, 17)]
    return float(np.mean(bounds))


def farrow_worst(roll_off):
    table = gen_farrow_table.quantize(gen_farrow_table.design(roll_off))
    model = gen_farrow_table.ErrorModel(roll_off, np.arange(1, 64) / 64)
    return float(model.error_db(table / gen_farrow_table.SCALE).max())


def run(pool, roll_off, count, options=None, fixed_point=True):
    tasks = [(i, roll_off, options or {}, fixed_point) for i in range(count)]
    rows = np.array(pool.map(trial, tasks, chunksize=16))
    error = rows[:, 3] - rows[:, 2]
    return rows, error, np.abs(error) <= TOLERANCE


def main():
    with Pool(os.cpu_count()) as pool:
        farrow = dict(zip(ROLL_OFFS, pool.map(farrow_worst, ROLL_OFFS)))

        print(f"Two-path channels: first path {SNR_DB:.0f} dB over the per-tap noise floor, "
              f"later path {STRONGER_DB:.0f} dB stronger, {SEPARATION[0]:g} to {SEPARATION[1]:g} "
              f"chips later, random phases and fractional delays, seed {SEED}")
        print(f"Estimator: threshold {FACTOR:g} x noise mean, window {WINDOW} chips, "
              f"fixed-point taps and tables. Hit = within 1/16 chip.")
        print()
        print(f"{'roll-off':>8} {'hits':>10} {'hit rate':>9} {'Farrow (dB)':>12} {'lone-path bound':>16}")
        results = {}
        for roll_off in ROLL_OFFS:
            rows, error, hit = run(pool, roll_off, CHANNELS)
            results[roll_off] = (rows, error, hit)
            print(f"{roll_off:8.2f} {hit.sum():>5}/{CHANNELS:<4} {hit.mean():9.3f} {farrow[roll_off]:12.1f} "
                  f"{lone_path_bound(roll_off):12.4f} rms")

        allowed = [r for r in ROLL_OFFS if farrow[r] < FARROW_TARGET_DB]
        chosen = max(allowed, key=lambda r: (results[r][2].sum(), -farrow[r]))
        rows, error, hit = results[chosen]
        print()
        print(f"chosen roll-off {chosen:.2f}: highest hit rate with the Farrow table under "
              f"{FARROW_TARGET_DB:.0f} dB")

        accept = hit[:ACCEPTANCE]
        verdict = "met" if hit.mean() >= TARGET else "MISSED"
        print(f"hit rate {hit.mean():.3f} over {CHANNELS} channels "
              f"(95% interval +/-{1.96 * np.sqrt(hit.mean() * (1 - hit.mean()) / CHANNELS):.3f}), "
              f"{accept.sum()}/{ACCEPTANCE} over channels 0..{ACCEPTANCE - 1}; "
              f"target {TARGET:.0%} {verdict}")
        print(f"rms error of the hits {np.sqrt(np.mean(error[hit] ** 2)):.4f} chip")
        bound = np.array(pool.map(joint_fit, [(i, chosen) for i in range(BOUND_CHANNELS)], chunksize=16))
        print(f"channels 0..{BOUND_CHANNELS - 1}: the estimator scores {hit[:BOUND_CHANNELS].mean():.3f}, "
              f"a two-path least-squares fit started at the truth and rounded to 1/64 chip "
              f"{bound.mean():.3f}")

        print()
        print(f"{'separation':>12} {'channels':>9} {'hit rate':>9}")
        edges = (1.0, 1.5, 2.0, 3.0, 4.0, 6.0, 8.0)
        for low, high in zip(edges[:-1], edges[1:]):
            inside = (rows[:, 1] >= low) & (rows[:, 1] < high)
            print(f"{low:5.1f} - {high:3.1f} {inside.sum():9d} {hit[inside].mean():9.3f}")

        print()
        print(f"Misses over channels 0..{ACCEPTANCE - 1} at roll-off {chosen:.2f} "
              f"({(~accept).sum()} of {ACCEPTANCE}):")
        print(f"{'channel':>8} {'separation':>10} {'first path':>11} {'estimate':>9} {'error':>8}")
        for (index, separation, first, estimate), err, ok in zip(rows[:ACCEPTANCE], error, accept):
            if not ok:
                print(f"{int(index):8d} {separation:10.3f} {first:11.3f} {estimate:9.3f} {err:+8.3f}")

        print()
        print(f"Further cases at roll-off {chosen:.2f} ({EXTRA_CHANNELS} channels each):")
        extras = [
            ("first path alone, 20 dB", {"second": False}, True),
            ("two paths, first at 30 dB", {"snr_db": 30.0}, True),
            ("two paths, first at 40 dB", {"snr_db": 40.0}, True),
            ("two paths, floor-removal noise", {"common_noise": True}, True),
            ("two paths, float arithmetic", {}, False),
        ]
        for name, options, fixed_point in extras:
            _, extra_error, extra_hit = run(pool, chosen, EXTRA_CHANNELS, options, fixed_point)
            gross = np.sum(np.abs(extra_error) > 0.5)
            print(f"  {name:32s} hit rate {extra_hit.mean():.3f}, errors over half a chip {gross}")

    if abs(chosen - ROLL_OFF) > 1e-9:
        print(f"FAIL: the model's pulse has roll-off {ROLL_OFF:g}, the study chose {chosen:g}")
        sys.exit(1)


if __name__ == "__main__":
    main()
