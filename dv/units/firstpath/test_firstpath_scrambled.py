"""First-path estimator on scrambled captures: 64-tap windows that never wrap, TOAs from D0."""

import random

import cocotb
import numpy as np

from firstpath_bench import TIME_MASK, Bench, Code, check, label_captures, random_code
from line_reference import LINE_CHIPS
from tbs_model.firstpath import FirstPathEstimator
from tbs_model.pulse import raised_cosine

SCALE_LOG2 = 20
WINDOW_STARTS = (0, 300, 1023)


def line_code(rng, paths, window, factor=6144, snr_db=20.0, noise_start=16, noise_log2=5,
              window_start=0, label=""):
    """A scrambled window of 64 on-time and mid-chip taps holding paths (position in chips,
    amplitude) with nothing beyond its ends, so a path near an end has no image at the other."""
    delay = np.arange(2 * LINE_CHIPS) / 2.0
    cir = np.zeros(2 * LINE_CHIPS, dtype=complex)
    for position, amplitude in paths:
        cir += amplitude * np.exp(2j * np.pi * rng.uniform()) * raised_cosine(delay - position)
    if snr_db is not None:
        sigma = np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
        cir += sigma * (rng.standard_normal(cir.size) + 1j * rng.standard_normal(cir.size))
    cir = np.round(cir.real * 2 ** SCALE_LOG2) + 1j * np.round(cir.imag * 2 ** SCALE_LOG2)
    code = Code(LINE_CHIPS, cir[0::2], cir[1::2], factor=factor, window=window,
                noise_start=noise_start, noise_log2=noise_log2, truth=paths[0][0],
                scrambled=True, window_start=window_start,
                context_length=int(rng.choice([15, 127, 255, 1023])),
                label=f"scrambled D0={window_start} W={window} paths "
                      + ", ".join(f"{p:.3f}" for p, _ in paths) + (f" ({label})" if label else ""))
    return code


def circular_delay(code):
    """The model's answer had the window been circular, to show where the line rule matters."""
    estimator = FirstPathEstimator(factor=code.factor / 256.0, window_chips=min(code.window, 64),
                                   fixed_point=True)
    return int(estimator.estimate(code.ontime, code.midchip, code.noise_mean).delay)


def line_differs(code):
    return circular_delay(code) != code.delay - 64 * code.window_start


def edge_codes(rng):
    """Paths near tap 0, where the search back stops at the first tap, and near tap 63, where
    the taps past the last one are zero."""
    codes = []
    for step in range(8):
        first = -0.4 + step * 0.25
        later = first + rng.uniform(2.0, 6.0)
        codes.append(line_code(rng, [(first, 1.0), (later, 2.0)], window=int(rng.choice([8, 32, 64])),
                               label="first path at the window start"))
    for step in range(4):
        # The strongest path within a few taps of tap 0 and a weaker one by the far end, which a
        # circular search back would reach round the wrap
        strong = 0.5 + step * 0.7
        codes.append(line_code(rng, [(strong, 2.0), (rng.uniform(57.0, 62.0), 1.0)], window=32,
                               noise_start=16, label="far path behind the wrap"))
    for step in range(6):
        strong = 62.0 + step * 0.3
        codes.append(line_code(rng, [(strong - rng.uniform(2.0, 5.0), 1.0), (strong, 2.0)],
                               window=int(rng.choice([16, 64])), noise_start=8,
                               label="strongest path at the window end"))
    for step in range(3):
        codes.append(line_code(rng, [(62.6 + step * 0.3, 1.0)], window=32, noise_start=8,
                               snr_db=None if step % 2 else 25.0, label="lone path at the end"))
    # Half of the pulse lies outside the window here, so the answer is biased: it is checked
    # against the reference only
    codes.append(line_code(rng, [(63.5, 1.0)], window=32, noise_start=8, snr_db=None,
                           label="lone path in the last half chip"))
    for position in (-0.48, -0.45, 0.0):
        codes.append(line_code(rng, [(position, 1.0)], window=16, noise_start=32, snr_db=None,
                               label="lone path at tap 0"))
    return codes


@cocotb.test()
async def test_scrambled_window_edges(dut):
    """Paths near tap 0 and tap 63 of a scrambled window, bit-exact against the line reference,
    with the window starts of D0 in {0, 300, 1023}."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(1301)
    codes = edge_codes(rng)
    for number, code in enumerate(codes):
        code.window_start = 0 if "tap 0" in code.label else WINDOW_STARTS[number % 3]
    label_captures(codes, 1, rng=random.Random(13))
    await bench.play(codes, rng, gap=600)
    await bench.drain(900)
    check(bench, codes, dut._log)
    differ = [c.label for c in codes if line_differs(c)]
    negative = [c.label for c in codes if c.delay < 64 * c.window_start]
    dut._log.info(f"{len(codes)} scrambled windows bit-exact, {len(differ)} where a circular "
                  f"window would answer otherwise, {len(negative)} with a TOA before tap D0")
    assert len(differ) >= 4 and negative
    # Lone paths at the end sit within 1/8 chip of the truth
    for number, code in enumerate(codes):
        if code.label.endswith("(lone path at the end)"):
            error = (bench.results[number][4] - code.timestamp) % (1 << 64) / 64.0
            error -= code.window_start + code.truth
            assert abs(error) <= 1 / 8, f"{code.label}: error {error:.4f} chip"


@cocotb.test()
async def test_scrambled_toa_formula(dut):
    """TOA = capture timestamp + 64 (D0 + tap) + fraction for D0 = 0, 300 and 1023 and random
    channels, with capture timestamps whose low part is about to carry or has just done so, so
    that a negative delay borrows from the upper part, and near the 64-bit wrap."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(1302)
    pyrng = random.Random(14)
    codes = []
    for window_start in WINDOW_STARTS:
        for step in range(6):
            # A lone path just before the window's first tap gets a negative delay
            first = rng.uniform(-0.3, 50.0) if step else -0.47
            paths = [(first, 1.0)]
            if step % 3:
                paths.append((first + rng.uniform(1.5, 8.0), 10.0 ** (rng.uniform(0, 10) / 20.0)))
            code = line_code(rng, paths, window=int(rng.choice([8, 16, 32, 64, 100])),
                             noise_start=0 if first > 30 else 32, window_start=window_start,
                             snr_db=[None, 30.0, 20.0][step % 3], label=f"step {step}")
            codes.append(code)
    label_captures(codes, 1, rng=pyrng)
    edges = [0, 1, (1 << 20) - 1, (1 << 20) + 5, (1 << 64) - 100, (1 << 64) - 70000, 1 << 40]
    for number, code in enumerate(codes):
        base = edges[number % len(edges)]
        high = pyrng.getrandbits(44) << 20 if base < (1 << 21) else 0
        code.timestamp = (base + high) & TIME_MASK if number % 2 else pyrng.getrandbits(64)
        code.prepare()
    await bench.play(codes, rng, gap=600)
    await bench.drain(900)
    matched, _ = check(bench, codes, dut._log)
    # The formula itself, on the answers: tap index and fraction against the known path
    for number, code in enumerate(codes):
        toa = matched[number][1]
        offset = (toa - code.timestamp) & TIME_MASK
        offset = offset - (1 << 64) if offset >> 63 else offset
        assert offset == code.delay, f"{code.label}: offset {offset}, reference {code.delay}"
        chips = offset / 64.0 - code.window_start
        assert -1.0 < chips < LINE_CHIPS + 1.0, f"{code.label}: {chips:.3f} chips into the window"
    borrows = sum(1 for c in codes if c.delay < 64 * c.window_start)
    dut._log.info(f"{len(codes)} TOAs bit-exact over D0 {WINDOW_STARTS}, {borrows} negative delays")
    assert borrows >= 1


@cocotb.test()
async def test_scrambled_among_periodic(dut):
    """Scrambled windows between periodic codes of captures of one to four codes, tags reused,
    so a periodic code's last taps sit in the intake's window as a scrambled one starts and a
    scrambled window's taps as a periodic one starts. Every TOA bit-exact."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(1303)
    pyrng = random.Random(15)
    codes = []
    for capture in range(16):
        if capture % 2:
            codes.append(line_code(rng, [(rng.uniform(0.0, 3.0), 1.0),
                                         (rng.uniform(4.0, 12.0), 2.0)],
                                   window=int(rng.choice([16, 32, 64])),
                                   window_start=int(pyrng.choice(WINDOW_STARTS)), noise_start=32,
                                   noise_log2=5, snr_db=30.0))
            codes[-1].capture_last = True
        else:
            count = pyrng.randint(1, 4)
            length = int(rng.choice([64, 100, 127]))
            # The last code's paths sit at its end, so its last taps are strong when the next
            # scrambled window starts
            for slot in range(count):
                position = length - 4.5 if slot == count - 1 else None
                codes.append(random_code(rng, length, paths=2, window=64, position=position))
                codes[-1].slot = slot
                codes[-1].capture_last = slot == count - 1
    # Tags and timestamps per capture, codes of one capture together
    tag = 0
    for number, code in enumerate(codes):
        code.tag = tag % 8
        code.timestamp = pyrng.getrandbits(64) if code.slot == 0 else codes[number - 1].timestamp
        if code.capture_last:
            tag += 1
    for code in codes:
        code.prepare()
    await bench.play(codes, rng, gap=[400 if c.capture_last else 0 for c in codes])
    await bench.drain(1500)
    check(bench, codes, dut._log)
    scrambled = [c for c in codes if c.scrambled]
    earlier = sum(1 for c in scrambled if c.earlier)
    dut._log.info(f"{len(codes)} codes bit-exact, {len(scrambled)} of them scrambled windows, "
                  f"{earlier} of which found their first path")
    assert earlier >= len(scrambled) // 2
