#!/usr/bin/env python3
"""Interpolation error of the committed Farrow table at every mu, in the resampler's integer arithmetic."""

import pathlib
import sys

import numpy as np

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from tbs_model.frontend import FARROW_PACKAGE, farrow, load_farrow_table  # noqa: E402
from tbs_model.pulse import ROLL_OFF, SPAN_CHIPS, raised_cosine  # noqa: E402

SEED = 20240
CHIPS = 2048
RAILS = 8
PEAK = 500
MU_POINTS = 64
TARGET_DB = -55.0


def farrow_float(table, x, n, mu):
    window = np.stack([x[n - 3 + k] for k in range(8)], axis=1).astype(float)
    taps = (np.array([mu ** b for b in range(4)]) @ table) / 16384.0
    return window @ taps


def rail(rng, count):
    """One rail of a pulse-shaped random code at a random timing phase, against time in samples."""
    chips = rng.choice([-1.0, 1.0], size=count)
    phase = rng.uniform(0.0, 1.0)

    def value(time):
        time = np.asarray(time, dtype=float) / 2.0 - phase
        nearest = np.floor(time).astype(int)
        out = np.zeros(time.shape)
        for offset in range(-SPAN_CHIPS, SPAN_CHIPS + 1):
            index = nearest + offset
            valid = (index >= 0) & (index < count)
            out += np.where(valid, chips[np.clip(index, 0, count - 1)], 0.0) * raised_cosine(time - index)
        return out

    return value


def main():
    table = load_farrow_table()
    rng = np.random.default_rng(SEED)
    samples = 2 * CHIPS
    grid = np.arange(samples)
    rails = [rail(rng, CHIPS) for _ in range(RAILS)]
    clean = [r(grid) for r in rails]
    scale = PEAK / max(np.abs(c).max() for c in clean)
    clean = [c * scale for c in clean]
    quantized = [np.round(c).astype(np.int64) for c in clean]

    # Keep away from both ends, where the code has no neighbours
    n = np.arange(4 * SPAN_CHIPS, samples - 4 * SPAN_CHIPS)
    signal_power = np.mean([np.mean(c[n] ** 2) for c in clean])

    rows = []
    for step in range(MU_POINTS):
        mu = step / MU_POINTS
        mu16 = int(np.floor(mu * 65536))
        table_err = integer_err = total_err = 0.0
        for r, c, x in zip(rails, clean, quantized):
            ideal = r(n + mu) * scale
            y_int, _ = farrow(table, x, n, np.full(n.size, mu16, dtype=np.int64))
            through = farrow_float(table, x - c, n, mu)
            table_err += np.mean((farrow_float(table, c, n, mu) - ideal) ** 2)
            integer_err += np.mean((y_int - ideal - through) ** 2)
            total_err += np.mean((y_int - ideal) ** 2)
            if step == 0 and not np.array_equal(y_int, x[n]):
                raise SystemExit("FAIL: mu = 0 does not reproduce the input")
        rows.append([10 * np.log10(max(e / RAILS, 1e-30) / signal_power)
                     for e in (table_err, integer_err, total_err)])
    rows = np.array(rows)

    print(f"Farrow table {FARROW_PACKAGE.name}, roll-off {ROLL_OFF:g}, test signal peak {PEAK}, "
          f"rms {np.sqrt(signal_power):.0f} (chip-sample units), {RAILS} rails at random timing "
          f"phases, {RAILS * len(n)} instants per mu")
    print("error against the band-limited signal, dB below the signal power:")
    print("  table    = float arithmetic on the unquantized signal")
    print("  integer  = exact integer arithmetic, less the converter's own quantization")
    print("  total    = exact integer arithmetic on the quantized input")
    print(f"{'mu':>8} {'table':>8} {'integer':>8} {'total':>8}")
    for step in range(0, MU_POINTS, 4):
        cells = [f"{v:8.1f}" if v > -200 else f"{'exact':>8}" for v in rows[step]]
        print(f"{step:>5}/64 " + " ".join(cells))

    worst = rows[1:].max(axis=0)
    worst_mu = 1 + rows[1:, 1].argmax()
    print("mu = 0 reproduces the input exactly")
    print(f"worst over mu = 1/64 .. 63/64: table {worst[0]:.1f} dB, integer {worst[1]:.1f} dB "
          f"(at mu = {worst_mu}/64), total {worst[2]:.1f} dB")
    verdict = "met" if worst[1] < TARGET_DB else "MISSED"
    print(f"target {TARGET_DB:.0f} dB at every mu: {verdict}")


if __name__ == "__main__":
    main()
