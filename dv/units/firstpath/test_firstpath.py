"""First-path estimator testbench: model tap streams in, TOAs checked bit for bit against the model."""

import random

import cocotb
import numpy as np

from firstpath_bench import (STUDY_LENGTH, TIME_MASK, Bench, Code, check, clear_earlier_path,
                             correlator_schedule, label_captures, random_code, study_code,
                             wrapped_pulse)
from tbs_model import Channel, Config, Path, capture_chips, mseq_slot
from tbs_model.channel import baseband
from tbs_model.compress import statistics
from tbs_model.firstpath import MASK_FIRST, MASK_LAST, RANGE_SHIFT, TAP_BITS, FirstPathEstimator
from tbs_model.pulse import raised_cosine

TOLERANCE_CHIPS = 1.0 / 16.0
RANGING_TARGET = 0.95
LATE_NOISE_PAIRS = 6


def latency_report(log, codes, matched, sent_last):
    waits = [matched[n][0] - sent_last[n] for n in matched if n in sent_last]
    if waits:
        log.info(f"latency from a code's last tap pair to its TOA: min {min(waits)}, "
                 f"mean {np.mean(waits):.0f}, max {max(waits)} cycles")
    return waits


@cocotb.test()
async def test_single_paths(dut):
    """Lone paths at fractional delays across a chip, without and with noise, N = 127."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(101)
    codes = []
    for step in range(12):
        position = 50 + step / 12.0
        codes.append(random_code(rng, 127, paths=1, snr_db=None if step % 2 else 20.0,
                                 position=position, window=32, factor=6144))
    label_captures(codes, 1, rng=random.Random(5))
    await bench.play(codes, rng, gap=600)
    await bench.drain(800)
    matched, _ = check(bench, codes, dut._log)
    # Noise-free paths land within the 1/64-chip grid and a half step of the search
    for number, code in enumerate(codes):
        error = ((matched[number][1] - code.timestamp) & TIME_MASK) / 64.0 - code.truth
        limit = 1 / 32 if number % 2 else 1 / 8
        assert abs(error) <= limit, f"{code.label}: error {error:.4f} chip"
    dut._log.info(f"{len(codes)} single paths bit-exact, noise-free ones within 1/32 chip")


@cocotb.test()
async def test_mixed_codes(dut):
    """N = 127, 255 and 1023 with K = 1..4, one and two paths, any position (windows that wrap
    included), noise from none to 10 dB, tap scales from 2^10 to 2^33 and random FP settings."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(202)
    pyrng = random.Random(6)
    plan = [(127, 3), (255, 4), (1023, 1), (127, 1), (255, 2), (1023, 2), (255, 1), (127, 4)]
    codes_all = []
    tag = 0
    for length, count in plan:
        codes = []
        for _ in range(count):
            where = rng.integers(0, 4)
            position = (None if where == 0 else float(rng.uniform(0, 3)) if where == 1
                        else float(length - rng.uniform(0, 3)) if where == 2 else None)
            codes.append(random_code(rng, length, paths=int(rng.integers(1, 3)),
                                     snr_db=[None, 30.0, 20.0, 10.0][int(rng.integers(0, 4))],
                                     scale_log2=int(rng.integers(10, 34)), position=position))
        label_captures(codes, count, first_tag=tag, rng=pyrng)
        tag += 1
        # Room between codes so that none is dropped
        await bench.play(codes, rng, gap=700, stall=0.1)
        codes_all += codes
    await bench.drain(800)
    check(bench, codes_all, dut._log)
    earlier = sum(1 for c in codes_all if c.earlier)
    dut._log.info(f"{len(codes_all)} codes bit-exact, {earlier} with an earlier path found")


def model_capture(rng, degree, count, tag):
    """One capture through the model's accumulation and correlation: a two-path channel on an
    m-sequence, count slots holding the same sequence from other seeds (so each code sees the
    paths at another delay), and random floor removal. The model's capture cannot pack a record
    with a TOA (its TOA is a NumPy integer that the header's 64-bit mask overflows), so each
    code's TOA comes from the model's estimator called as the capture would call it."""
    length = (1 << degree) - 1
    periods = 2
    config = Config(code_length=length, code_count=count, periods=periods,
                    floor_removal=int(rng.integers(0, 16)), noise_start=int(rng.integers(0, length - 32)),
                    noise_log2=5, fp_factor=24.0, fp_window=32)
    seeds = rng.choice(np.arange(1, 1 << degree), size=count, replace=False)
    for slot, seed in enumerate(seeds):
        config.slots[slot] = mseq_slot(degree, seed=int(seed))
    first = float(rng.uniform(0, length))
    channel = Channel(paths=[Path(first, 120.0 * np.exp(2j * np.pi * rng.uniform())),
                             Path(first + float(rng.uniform(1, 8)), 240.0 * np.exp(2j * np.pi * rng.uniform()))])
    times = np.arange(periods * length, dtype=float)
    chips = []
    for offset in (0.0, 0.5):
        value = baseband(config.code(0), channel, times + offset)
        value = value + 25.0 * (rng.standard_normal(value.size) + 1j * rng.standard_normal(value.size))
        value = np.clip(np.round(value.real), -511, 511) + 1j * np.clip(np.round(value.imag), -511, 511)
        chips.append(value)
    timestamp = int(rng.integers(0, 1 << 62))
    result = capture_chips(config, chips[0], chips[1], timestamp=timestamp)
    codes = []
    for slot in range(count):
        r_i, r_q, m_i, m_q = result.taps[slot]
        code = Code(length, np.asarray(r_i) + 1j * np.asarray(r_q), np.asarray(m_i) + 1j * np.asarray(m_q),
                    factor=24 * 256, window=32, noise_start=config.noise_start, noise_log2=config.noise_log2,
                    periods=periods,
                    label=f"model capture N={length} K={count} slot {slot}", tag=tag, slot=slot,
                    timestamp=timestamp)
        code.prepare()
        codes.append(code)
    return codes


@cocotb.test()
async def test_model_captures(dut):
    """Tap streams from the model's own capture path (chips, accumulation, correlation with and
    without floor removal) for N = 127, 255 and 1023 with K = 1..4, codes back to back, checked
    against the model's estimator."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(808)
    plan = [(7, 4), (8, 3), (7, 1), (8, 2), (10, 1), (8, 4), (7, 2)]
    codes_all = []
    for tag, (degree, count) in enumerate(plan):
        codes = model_capture(rng, degree, count, tag)
        await bench.play(codes, rng, gap=700)
        codes_all += codes
    await bench.drain(800)
    check(bench, codes_all, dut._log)
    dut._log.info(f"{len(codes_all)} codes from model captures bit-exact")


@cocotb.test()
async def test_hard_cases(dut):
    """Cases that lean on the sidelobe mask, the lobe climb and the threshold: two paths from 30 dB
    to noise-free (the first path's own sidelobes are over the threshold, so only the mask keeps
    them out), and noisy CIRs searched with a low threshold over the widest window."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(707)
    codes = []
    for number in range(24):
        if number < 16:
            code = random_code(rng, 255, paths=2, snr_db=[None, 50.0, 40.0, 30.0][number % 4],
                               position=40 + rng.uniform(), window=32, factor=6144)
        else:
            code = random_code(rng, 255, paths=2, snr_db=float(rng.uniform(0, 10)),
                               window=64, factor=int(rng.integers(256, 2048)))
        codes.append(code)
    label_captures(codes, 4, rng=random.Random(12))
    await bench.play(codes, rng)
    await bench.drain(1200)
    check(bench, codes, dut._log)
    earlier = sum(1 for c in codes if c.earlier)
    dut._log.info(f"{len(codes)} hard cases bit-exact, {earlier} with an earlier path found")


@cocotb.test()
async def test_noise_over_limit(dut):
    """Noise means that put the scaled limit F x noise >> (2s + 8) at 2^37 to 2^53 and at the
    largest mean, so that the limit is over every power and only the strongest path is taken.
    Every code has an earlier path that its own noise mean finds, so a limit that lost its upper
    bits would move the TOA."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(727)
    noise_top = (1 << 72) - 1
    codes = []
    for exponent in [37, 38, 39, 40, 41, 43, 44, 45, 47, 50, 53, None]:
        code = clear_earlier_path(rng, 127)
        code.prepare()
        assert code.earlier, f"{code.label}: no earlier path under its own noise mean"
        if exponent is None:
            code.noise_given = noise_top
        else:
            # Stimulus only: the shift the normalization takes, so that the limit lands on
            # 2^exponent, with random bits below it
            cir = np.empty(2 * code.length, dtype=complex)
            cir[0::2] = code.ontime
            cir[1::2] = code.midchip
            peak = int(np.argmax(np.abs(cir) ** 2))
            top = int(max(abs(cir[peak].real), abs(cir[peak].imag)))
            shift = max(0, top.bit_length() - TAP_BITS)
            low = int(rng.integers(0, 1 << 16)) if exponent % 2 else 0
            code.noise_given = min((1 << (2 * shift + 8 + exponent)) // code.factor + low, noise_top)
        code.label += f", noise mean {code.noise_given:#x}"
        codes.append(code)
    label_captures(codes, 1, rng=random.Random(17))
    assert not any(c.earlier for c in codes), "the model found an earlier path over the limit"
    await bench.play(codes, rng, gap=300)
    await bench.drain(900)
    check(bench, codes, dut._log)
    dut._log.info(f"{len(codes)} codes with limits over every power bit-exact")


@cocotb.test()
async def test_ranging(dut):
    """The 200 ranging channels of the requirements through the RTL, back to back at N = 255."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(303)
    codes = [study_code(index) for index in range(200)]
    label_captures(codes, 4, rng=random.Random(7))
    await bench.play(codes, rng)
    await bench.drain(1200)
    matched, _ = check(bench, codes, dut._log)
    misses = []
    for number, code in enumerate(codes):
        estimate = ((matched[number][1] - code.timestamp) & TIME_MASK) / 64.0
        if abs(estimate - code.truth) > TOLERANCE_CHIPS:
            misses.append((number, code.truth, estimate))
    hits = len(codes) - len(misses)
    dut._log.info(f"ranging: {hits} of {len(codes)} TOAs within 1/16 chip of the truth "
                  f"({100.0 * hits / len(codes):.1f}%), target {100 * RANGING_TARGET:.0f}%")
    for number, truth, estimate in misses:
        dut._log.info(f"  miss: channel {number}, first path {truth:.4f} chip, "
                      f"TOA {estimate:.4f} chip, error {estimate - truth:+.4f}")
    assert hits >= RANGING_TARGET * len(codes), "ranging target missed"


@cocotb.test()
async def test_throughput(dut):
    """Codes back to back at the correlator's rate: every code gets its TOA for N >= 255 (and
    wherever two contexts keep up); shorter codes may be answered as not computed, never with a
    wrong TOA, and every code is answered in order."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(404)
    pyrng = random.Random(8)
    summary = []
    for length, count, per_capture, must_keep_up in [
            (255, 12, 4, True), (1023, 3, 1, True), (200, 8, 4, False), (171, 8, 4, False),
            (127, 8, 4, False)]:
        codes = [random_code(rng, length, paths=2, snr_db=20.0, window=32, factor=6144)
                 for _ in range(count)]
        label_captures(codes, per_capture, first_tag=len(summary), rng=pyrng)
        start = len(bench.results)
        sent_last = await bench.play(codes, rng)
        await bench.drain(700)
        matched, missing = check(bench, codes, dut._log, require_all=must_keep_up,
                                 results=bench.results[start:])
        waits = latency_report(dut._log, codes, matched, sent_last)
        summary.append((length, per_capture, len(matched), len(codes), max(waits) if waits else 0))
    for length, per_capture, got, total, worst in summary:
        dut._log.info(f"N = {length}, K = {per_capture}, back to back: {got} of {total} codes "
                      f"with a TOA, worst latency {worst} cycles")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of a code stream; codes after it, the first one in the first cycle
    after reset, come out right and nothing from before the reset appears."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(505)
    before = [random_code(rng, STUDY_LENGTH, paths=2, window=32, factor=6144) for _ in range(4)]
    label_captures(before, 4, rng=random.Random(9))
    reset_at = (bench.cycle + 400, bench.cycle + 404)
    await bench.play(before, rng, reset_at=reset_at)
    before_reset = list(bench.results)
    assert all(cycle <= reset_at[0] + 1 for cycle, *_ in before_reset), "a result across the reset"
    check(bench, before[:len(before_reset)], dut._log, results=before_reset)

    # Back out of reset at a falling edge and send a code's first pair at once
    await bench.drain(50)
    bench.dut.rst_n.value = 0
    await bench.drain(3)
    start = len(bench.results)
    after = [random_code(rng, STUDY_LENGTH, paths=2, window=32, factor=6144) for _ in range(3)]
    label_captures(after, 3, first_tag=3, rng=random.Random(10))
    bench.dut.rst_n.value = 1
    await bench.play(after, rng)
    await bench.drain(800)
    check(bench, after, dut._log, results=bench.results[start:])
    dut._log.info(f"reset: {len(before_reset)} results before it, {len(bench.results) - start} after")


@cocotb.test()
async def test_short_codes(dut):
    """Codes of 15 to 39 chips, where the working windows hold the CIR more than once and a
    removal reaches them through up to three images, with windows from 0 to over 64 chips. Half
    of the captures are a single period."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(606)
    codes = [random_code(rng, 15, paths=1, snr_db=None, window=0, factor=6144),
             random_code(rng, 31, paths=1, snr_db=30.0, window=32, factor=6144),
             random_code(rng, 31, paths=1, snr_db=30.0, window=4, factor=6144)]
    for length in [15, 16, 17, 20, 23, 24, 25, 31, 32, 39]:
        for _ in range(3):
            codes.append(random_code(rng, length, paths=int(rng.integers(1, 3)),
                                     snr_db=[None, 30.0, 20.0][len(codes) % 3],
                                     window=int(rng.choice([4, 8, 16, 32, 64, 100])),
                                     factor=int(rng.choice([1024, 4000, 6144]))))
        codes.append(clear_earlier_path(rng, length))
    # Every other capture is a single period
    for number, code in enumerate(codes):
        if number // 2 % 2 == 0:
            code.periods = 1
    label_captures(codes, 2, rng=random.Random(11))
    await bench.play(codes, rng, gap=600)
    await bench.drain(800)
    matched, _ = check(bench, codes, dut._log)
    earlier = sum(1 for c in codes if c.earlier)
    dut._log.info(f"short codes: {len(matched)} of {len(codes)} bit-exact, {earlier} with an earlier "
                  f"path found")
    assert earlier >= 8, "too few short codes exercise the earlier path"


@cocotb.test()
async def test_wrapped_windows(dut):
    """Windows longer than the code wrap round the circular CIR: N = 40 to 100 with W up to 64
    (and settings over 64), paths anywhere, the earlier path often found across the wrap."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(616)
    codes = []
    for length in [40, 41, 47, 55, 63, 64, 79, 87, 100]:
        for _ in range(3):
            window = int(rng.choice([length - 23, length, 64, 100]))
            codes.append(random_code(rng, length, paths=2, snr_db=[None, 30.0, 20.0][len(codes) % 3],
                                     window=window, factor=int(rng.choice([1024, 4000, 6144]))))
    label_captures(codes, 3, rng=random.Random(16))
    await bench.play(codes, rng, gap=500)
    await bench.drain(900)
    check(bench, codes, dut._log)
    wrapped = sum(1 for c in codes if min(c.window, 64) + 24 > c.length)
    earlier = sum(1 for c in codes if c.earlier)
    dut._log.info(f"{len(codes)} codes bit-exact, {wrapped} with a window that wraps, {earlier} with "
                  f"an earlier path found")


@cocotb.test()
async def test_lost_inputs(dut):
    """A code whose noise mean never comes and a code cut off by the next one's first pair are
    answered as not computed, give back their snapshot and context, and the codes around them
    come out right."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(909)
    codes = [random_code(rng, 255, paths=2, window=32, factor=6144) for _ in range(6)]
    codes[1].send_noise = False
    codes[3].cut = 40
    label_captures(codes, 1, rng=random.Random(13))
    codes[1].expected = None
    codes[3].expected = None
    await bench.play(codes, rng, gap=300)
    await bench.drain(900)
    matched, _ = check(bench, codes, dut._log)
    assert sorted(matched) == [0, 2, 4, 5], f"computed results for {sorted(matched)}"
    dut._log.info("lost inputs: the code without noise and the cut code answered as not computed, "
                  "the others right")



@cocotb.test()
async def test_late_noise_mean(dut):
    """A noise mean that comes late, while a newer code with the same tag and slot is already
    streaming in, belongs to the older code. Each pair runs a noise-free code whose mean is zero
    and then, back to back, a two-path code of the same tag and slot whose TOA would move with a
    zero threshold. The older mean arrives 20 cycles after its code's last pair, during the
    newer code's taps, and the newer code's own mean 40 cycles after its last pair."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(2020)
    codes = []
    while len(codes) < 2 * LATE_NOISE_PAIRS:
        older = random_code(rng, 63, paths=1, snr_db=None, position=float(rng.uniform(2, 8)),
                            window=16, factor=6144)
        older.noise_start = 40
        newer = clear_earlier_path(rng, 63)
        newer.window = 64
        newer.prepare()
        moved = FirstPathEstimator(factor=newer.factor / 256.0, window_chips=newer.window,
                                   fixed_point=True).estimate(newer.ontime, newer.midchip, 0)
        if int(moved.delay) == newer.delay:
            continue
        older.noise_delay = 20
        newer.noise_delay = 40
        codes += [older, newer]
    label_captures(codes, 1, rng=random.Random(20))
    for number in range(0, len(codes), 2):
        assert codes[number].noise_mean == 0, "the older code must have a zero noise mean"
        codes[number + 1].tag = codes[number].tag
        codes[number + 1].slot = codes[number].slot
    gaps = [0, 1500] * LATE_NOISE_PAIRS
    await bench.play(codes, rng, gap=gaps)
    await bench.drain(1500)
    matched, _ = check(bench, codes, dut._log)
    assert sorted(matched) == list(range(len(codes))), "a code was not computed"
    dut._log.info(f"{LATE_NOISE_PAIRS} late noise means, each taken by its own code")


@cocotb.test()
async def test_refused_noise_mean(dut):
    """A refused code's noise mean never lands on an admitted code of the same tag and slot.
    Ten one-code captures at N = 15 leave the correlator back to back, so capture 9 reuses
    tag 1 and slot 0 eight codes after capture 1. Captures 0 and 1 are two-path codes with the
    longest window whose means come 64 cycles after their last taps, so both still hold their
    snapshots when captures 2 to 9 arrive and those are refused. Every mean comes in code order
    within the 64 cycles, and capture 9's mean, 2^16 times capture 1's, arrives 8 cycles after
    capture 1's, while capture 1 still waits for its search back. Taken by capture 1, it would
    move capture 1's TOA."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(3030)
    for _ in range(50):
        codes = [clear_earlier_path(rng, 15) for _ in range(10)]
        for code in codes[:2]:
            code.window = 64
        codes[9].ontime = codes[9].ontime * 256
        codes[9].midchip = codes[9].midchip * 256
        label_captures(codes, 1, rng=random.Random(30))
        moved = FirstPathEstimator(factor=codes[1].factor / 256.0, window_chips=codes[1].window,
                                   fixed_point=True).estimate(codes[1].ontime, codes[1].midchip,
                                                              codes[9].noise_mean)
        if int(moved.delay) != codes[1].delay:
            break
    else:
        assert False, "no channel on which the other mean moves capture 1's TOA"
    assert (codes[9].tag, codes[9].slot) == (codes[1].tag, codes[1].slot)

    # Means in code order, the first two 64 cycles late
    last = {}
    for cycle, (number, _, _, final) in correlator_schedule(codes).items():
        if final:
            last[number] = cycle
    arrival = {0: last[0] + 64, 1: last[1] + 64}
    for number in range(2, 10):
        arrival[number] = arrival[1] + number - 1
    for number, code in enumerate(codes):
        code.noise_delay = arrival[number] - last[number]
        assert 1 <= code.noise_delay <= 64

    sent_last = await bench.play(codes, rng, gap=0)
    await bench.drain(1500)
    matched, skipped = check(bench, codes, dut._log, require_all=False)
    dut._log.info(f"last pairs {sent_last}, answers {[(r[0], r[3]) for r in bench.results]}")
    assert 1 in matched, "capture 1 was not computed"
    assert skipped == list(range(2, 10)), f"refused {skipped}, expected captures 2 to 9"
    mean_9 = sent_last[9] + codes[9].noise_delay
    assert mean_9 < bench.results[1][0], "capture 1 was answered before capture 9's mean"
    dut._log.info(f"capture 9's mean came {bench.results[1][0] - mean_9} cycles before capture "
                  f"1's answer, which kept its own mean")


class TapReferenced(FirstPathEstimator):
    """The model's estimator with one change: the first refinement of the strongest path takes
    the phase of the strongest tap (with the earlier path removed) instead of the path's
    amplitude. Used only to pick channels on which the two references give different TOAs."""

    def estimate(self, ontime, midchip, noise_mean):
        self._calls = 0
        return super().estimate(ontime, midchip, noise_mean)

    def _normalize(self, cir, peak, noise_mean):
        self._peak = peak
        return super()._normalize(cir, peak, noise_mean)

    def _delay(self, cir, start, reference):
        self._calls += 1
        if self._calls == 3:
            reference = np.conj(cir[self._peak % cir.size])
        return super()._delay(cir, start, reference)


def split_strong_path(rng, length=255):
    """An earlier path and, 2 to 6 chips later, a stronger pair of paths 0.3 to 0.9 chip apart
    and turned 60 to 120 degrees against each other, so that the strongest tap and the fitted
    amplitude of the strong path point in clearly different directions."""
    delay = np.arange(2 * length) / 2.0
    first = 40 + rng.uniform()
    later = first + rng.uniform(2.0, 6.0)
    spread = rng.uniform(0.3, 0.9)
    phase = np.exp(2j * np.pi * rng.uniform())
    turn = np.exp(1j * rng.uniform(np.pi / 3, 2 * np.pi / 3) * rng.choice([-1, 1]))
    cir = phase * raised_cosine(delay - first)
    cir = cir + 2.0 * phase * np.exp(2j * np.pi * rng.uniform()) * (
        raised_cosine(delay - later) + turn * raised_cosine(delay - later - spread))
    sigma = np.sqrt(1e-3 / 2.0)
    cir = cir + sigma * (rng.standard_normal(2 * length) + 1j * rng.standard_normal(2 * length))
    cir = np.round(cir.real * 2 ** 20) + 1j * np.round(cir.imag * 2 ** 20)
    return Code(length, cir[0::2], cir[1::2], factor=6144, window=32, noise_start=128, noise_log2=6,
                truth=first, label=f"split strong path, first at {first:.3f}, pair at {later:.3f}")


@cocotb.test()
async def test_phase_reference(dut):
    """The refinement rounds take each path's phase from its fitted amplitude, not from its
    strongest tap. Channels on which the two choices give different TOAs go through the RTL."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(1021)
    codes = []
    for _ in range(800):
        code = split_strong_path(rng)
        tap_i = code.ontime.real.astype(np.int64)
        tap_q = code.ontime.imag.astype(np.int64)
        noise_mean, _ = statistics(tap_i, tap_q, code.noise_start, code.noise_log2)
        right = FirstPathEstimator(factor=code.factor / 256.0, window_chips=code.window,
                                   fixed_point=True).estimate(code.ontime, code.midchip, noise_mean)
        other = TapReferenced(factor=code.factor / 256.0, window_chips=code.window,
                              fixed_point=True).estimate(code.ontime, code.midchip, noise_mean)
        if right.delay != other.delay:
            codes.append(code)
        if len(codes) == 12:
            break
    assert len(codes) >= 8, f"only {len(codes)} channels tell the phase references apart"
    label_captures(codes, 2, rng=random.Random(21))
    await bench.play(codes, rng, gap=600)
    await bench.drain(800)
    check(bench, codes, dut._log)
    dut._log.info(f"{len(codes)} channels where the tap's phase would move the TOA, all bit-exact")


@cocotb.test()
async def test_short_captures(dut):
    """Codes of short captures, each alone in the estimator, are all computed: N = 15 to 200 at
    P = 1 and 2, the old 200-chip line on both sides, and period counts up to the largest. The
    estimator refuses a code only when it has no room, so a code that finds it idle is always
    answered with the model's TOA."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(1111)
    cases = [(15, 1), (15, 2), (16, 1), (17, 2), (23, 1), (31, 1), (31, 6), (31, 7), (40, 1),
             (63, 2), (99, 2), (100, 2), (127, 1), (199, 1), (200, 1), (15, 13), (15, 14),
             (15, 16), (17, 65536), (22, 9), (67, 2)]
    codes = []
    for length, periods in cases:
        code = random_code(rng, length, paths=int(rng.integers(1, 3)), snr_db=30.0, window=16,
                           factor=6144)
        code.periods = periods
        code.label += f" P={periods}"
        codes.append(code)
    label_captures(codes, 1, rng=random.Random(31))
    sent_last = await bench.play(codes, rng, gap=1300)
    await bench.drain(1500)
    matched, _ = check(bench, codes, dut._log)
    assert sorted(matched) == list(range(len(codes))), "a lone code was not computed"
    waits = latency_report(dut._log, codes, matched, sent_last)
    dut._log.info(f"{len(codes)} codes of short captures, each alone, all computed, worst "
                  f"latency {max(waits)} cycles")


class ClimbCounter(FirstPathEstimator):
    """The model's estimator, noting how many half-chips its search back climbed from the earliest
    tap it accepted to the top of that tap's lobe. Used only to pick channels, and the TOAs come
    from the model's own estimator."""

    def _search_back(self, residual, peak, peak_power, noise_mean, floor=None):
        first = super()._search_back(residual, peak, peak_power, noise_mean, floor)
        self.climb = None
        if first is not None:
            size = residual.size
            power = np.abs(residual) ** 2
            taps = np.arange(peak - 2 * self.window, peak - 1)
            level = power[taps % size]
            later = power[(taps[:, None] + np.arange(MASK_FIRST, MASK_LAST + 1)[None, :]) % size]
            threshold = max(self.factor * noise_mean, peak_power / 2 ** RANGE_SHIFT)
            accept = (level > threshold) & np.all(level[:, None] >= self.mask * later, axis=1)
            self.climb = first - int(taps[np.nonzero(accept)[0][0]])
        return first


def rising_lobe(rng, length):
    """A weak first path, one or two stronger paths 0.4 to 1 chip apart after it in nearly the same
    phase, so that the taps rise over several half-chips, and the strongest path 2.5 to 6 chips
    after them, with no noise or at 40 or 30 dB."""
    delay = np.arange(2 * length) / 2.0
    first = float(rng.uniform(20, length - 20))
    count = int(rng.integers(2, 4))
    positions = first + np.concatenate([[0.0], np.cumsum(rng.uniform(0.4, 1.0, count - 1))])
    amplitudes = np.cumprod(np.concatenate([[1.0], rng.uniform(1.1, 1.8, count - 1)]))
    phase = np.exp(2j * np.pi * rng.uniform()) * np.exp(1j * rng.uniform(-0.5, 0.5, count))
    cir = sum(a * p * wrapped_pulse(delay, x, length)
              for a, p, x in zip(amplitudes, phase, positions))
    strongest = positions[-1] + rng.uniform(2.5, 6.0)
    cir = cir + rng.uniform(1.5, 4.0) * amplitudes[-1] * np.exp(2j * np.pi * rng.uniform()) * \
        wrapped_pulse(delay, strongest, length)
    snr_db = rng.choice([np.inf, 40.0, 30.0])
    if np.isfinite(snr_db):
        sigma = np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
        cir = cir + sigma * (rng.standard_normal(2 * length) + 1j * rng.standard_normal(2 * length))
    cir = np.round(cir.real * 2 ** 20) + 1j * np.round(cir.imag * 2 ** 20)
    start = min(128, max(0, length - 64))
    return Code(length, cir[0::2], cir[1::2], factor=6144, window=32, noise_start=start,
                noise_log2=6 if length >= 64 else 4, truth=first % length,
                label=f"N={length} rising lobe of {count} paths from {first:.3f}, strongest at "
                      f"{strongest % length:.3f}, snr {snr_db}")


@cocotb.test()
async def test_lobe_climb_three(dut):
    """Earlier paths whose first accepted tap lies three half-chips or more below the top of its
    lobe, so that the search back climbs the most it can. The distance that the scan reports for
    such a climb places the earlier path, so a distance off by one tap moves every TOA here."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(3303)
    codes = []
    for trial in range(2000):
        code = rising_lobe(rng, [255, 63][trial % 2])
        tap_i = code.ontime.real.astype(np.int64)
        tap_q = code.ontime.imag.astype(np.int64)
        noise_mean, _ = statistics(tap_i, tap_q, code.noise_start, code.noise_log2)
        counter = ClimbCounter(factor=code.factor / 256.0, window_chips=code.window,
                               fixed_point=True)
        result = counter.estimate(code.ontime, code.midchip, noise_mean)
        if counter.climb == 3 and result.earlier_path:
            codes.append(code)
        if len(codes) == 12:
            break
    assert len(codes) >= 8, f"only {len(codes)} channels climb three half-chips"
    label_captures(codes, 2, rng=random.Random(41))
    assert all(code.earlier for code in codes)
    await bench.play(codes, rng, gap=600)
    await bench.drain(800)
    check(bench, codes, dut._log)
    lengths = sorted({code.length for code in codes})
    dut._log.info(f"{len(codes)} earlier paths found by a climb of three half-chips "
                  f"(N = {lengths}), all bit-exact")
