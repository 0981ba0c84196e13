"""First-path estimator at the gap-free limit: codes as fast as gap-free captures deliver them."""

import random

import cocotb
import numpy as np

from firstpath_bench import Bench, check, clear_earlier_path, label_captures, random_code

CAPTURES_PER_COUNT = 3
LATENCY_LENGTHS = [15, 16, 17, 20, 23, 24, 31, 63, 127, 255]
LATENCY_LONE_CODES = 6
LATENCY_LONE_GAP = 1500
LATENCY_CODES = 120
LATENCY_GAP_MAX = 500
LATENCY_BOUND = 1200
BACKLOG_CODES = 160
OLD_ORDER_DEPTH = 32
NOISE_LATEST = 64
WINDOW_LONGEST = 64
LONE_CAPTURE_GAP = 4000


def limit_gap(length):
    """Idle cycles after each code so that a code takes N x ceil(N/128) cycles, as it does when
    the period count sits at the gap-free limit of 2 x ceil(N/128) per code."""
    passes = (length + 127) // 128
    return length * passes - (length + 1) // 2 * passes


def limit_periods(length, count):
    return 2 * count * ((length + 127) // 128)


def limit_codes(rng, pyrng, length):
    """Captures of K = 1..4 codes, three of each, with random paths, windows and thresholds, at
    the period count of the gap-free limit. The windows include ones longer than the code."""
    codes = []
    tag = 0
    for count in range(1, 5):
        for _ in range(CAPTURES_PER_COUNT):
            capture = [random_code(rng, length, paths=int(rng.integers(1, 3)),
                                   snr_db=[None, 30.0, 20.0][int(rng.integers(0, 3))],
                                   window=int(rng.choice([8, 16, 32, 64, 100])),
                                   factor=int(rng.choice([4000, 6144, 9000])))
                       for _ in range(count)]
            for code in capture:
                code.periods = limit_periods(length, count)
            label_captures(capture, count, first_tag=tag, rng=pyrng)
            tag += 1
            codes += capture
    return codes


def capture_numbers(codes):
    """Capture number of every code, counted from the capture_last marks."""
    numbers = []
    capture = 0
    for code in codes:
        numbers.append(capture)
        capture += int(code.capture_last)
    return numbers


def refused_without_cause(bench, codes, results, skipped):
    """A code may be refused for room only while, at its first tap pair, the answers of two
    codes of earlier captures, or of four codes, have not left. Returns the refusals that break
    this rule."""
    wrong = []
    captures = capture_numbers(codes)
    for number in skipped:
        first = bench.sent_first[number]
        waiting = [m for m in range(number) if results[m][0] > first]
        others = [m for m in waiting if captures[m] != captures[number]]
        if len(others) < 2 and len(waiting) < 4:
            wrong.append(number)
    return wrong


async def run_limit(dut, lengths, seed, require_all=True):
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed)
    pyrng = random.Random(seed)
    summary = []
    for length in lengths:
        codes = limit_codes(rng, pyrng, length)
        start = len(bench.results)
        sent_last = await bench.play(codes, rng, gap=limit_gap(length))
        await bench.drain(2000)
        results = bench.results[start:]
        matched, skipped = check(bench, codes, dut._log, require_all=require_all, results=results)
        wrong = refused_without_cause(bench, codes, results, skipped)
        for number in wrong:
            dut._log.error(f"N = {length}: {codes[number].label} refused with room to spare")
        assert not wrong, f"N = {length}: {len(wrong)} codes refused with room to spare"
        late = [n for n in range(len(codes)) if results[n][0] - sent_last[n] > LATENCY_BOUND]
        for number in late[:10]:
            dut._log.error(f"N = {length}: {codes[number].label} answered "
                           f"{results[number][0] - sent_last[number]} cycles after its taps, "
                           f"bound {LATENCY_BOUND}")
        assert not late, f"N = {length}: {len(late)} answers later than {LATENCY_BOUND} cycles"
        worst = max(results[n][0] - sent_last[n] for n in range(len(codes)))
        summary.append((length, len(codes), len(matched), len(skipped), worst))
    for length, total, got, skipped, worst in summary:
        dut._log.info(f"N = {length} at the gap-free limit, K = 1..4: {got} of {total} codes with "
                      f"the model's TOA, {skipped} refused for room, worst answer {worst} cycles "
                      f"after the code's taps")
    return summary


@cocotb.test()
async def test_limit_long(dut):
    """N = 129 and 255 at the gap-free limit with K = 1..4: every code gets the model's TOA."""
    await run_limit(dut, [129, 255], seed=1129)


@cocotb.test()
async def test_limit_short(dut):
    """N = 15, 31 and 127 at the gap-free limit with K = 1..4: every TOA that comes is the
    model's, a code is refused only while two codes of earlier captures or four codes are still
    in the estimator, and every answer leaves within the latency bound."""
    await run_limit(dut, [15, 31, 127], seed=1015, require_all=False)


@cocotb.test()
async def test_limit_every_code(dut):
    """N = 15, 31 and 127 at the gap-free limit with K = 1..4, held to the requirement that every
    code gets the model's TOA."""
    await run_limit(dut, [15, 31, 127], seed=1015)


async def latencies(bench, rng, pyrng, codes, gaps, first_tag):
    """Plays codes with the longest search back and the noise mean as late as the compressor may
    send it. Returns the latency of each computed code and the worst latency of any answer."""
    for code in codes:
        code.window = WINDOW_LONGEST
    label_captures(codes, 1, first_tag=first_tag, rng=pyrng)
    start = len(bench.results)
    sent_last = await bench.play(codes, rng, gap=gaps, noise_delay=(NOISE_LATEST, NOISE_LATEST))
    await bench.drain(2000)
    results = bench.results[start:]
    matched, _ = check(bench, codes, bench.dut._log, require_all=False, results=results)
    computed = [results[n][0] - sent_last[n] for n in matched]
    answered = [results[n][0] - sent_last[n] for n in range(len(codes))]
    return computed, max(answered)


@cocotb.test()
async def test_latency(dut):
    """Worst answer latency, from a code's last tap pair to its result, for two-path codes whose
    earlier path is found (the longest work a code can bring), with the noise mean as late as
    the compressor may send it. Each length runs once with every code alone in the estimator
    and once with codes arriving while the other snapshot holds such a code.

    The older code has the array and the scan first, so a code that arrives behind another
    waits at most for the other's noise mean and work and then its own work, which
    NOISE_LATEST + twice the worst lone latency bounds. The test
    checks the busy latencies against that and against LATENCY_BOUND."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(1414)
    pyrng = random.Random(1414)
    summary = []
    for length in LATENCY_LENGTHS:
        codes = [clear_earlier_path(rng, length) for _ in range(LATENCY_LONE_CODES)]
        lone, _ = await latencies(bench, rng, pyrng, codes, LATENCY_LONE_GAP, 2 * len(summary))
        assert len(lone) == len(codes), f"N = {length}: a lone code was refused"
        count = LATENCY_CODES if length < 32 else LATENCY_CODES // 2
        codes = [clear_earlier_path(rng, length) for _ in range(count)]
        gaps = [int(rng.integers(0, LATENCY_GAP_MAX)) for _ in codes]
        busy, worst_answer = await latencies(bench, rng, pyrng, codes, gaps, 2 * len(summary) + 1)
        summary.append((length, max(lone), len(busy), count, max(busy), worst_answer))
    dut._log.info("N, worst lone work, computed behind another, worst latency computed, any answer")
    for length, lone, got, count, busy, answer in summary:
        dut._log.info(f"N = {length:4d}: lone {lone:4d}, {got:3d} of {count:3d} computed, worst "
                      f"{busy:4d}, any answer {answer:4d} cycles")
    worst_lone = max(row[1] for row in summary)
    worst = max(row[5] for row in summary)
    dut._log.info(f"worst answer latency {worst} cycles, bound {LATENCY_BOUND}")
    assert worst <= NOISE_LATEST + 2 * worst_lone, "a code waited longer than two codes' work"
    assert worst <= LATENCY_BOUND, f"answer latency {worst} over the bound of {LATENCY_BOUND}"


@cocotb.test()
async def test_backlog(dut):
    """N = 15 at the gap-free limit with K = 1, every code a two-path code with its earlier path
    found, the longest window and the noise mean as late as it may come. Answers then trail the
    codes by hundreds of cycles, so more codes are waiting for their answers than eight captures
    hold, and both contexts can hold codes of the same tag and slot. Every answer must still be
    the model's or a refusal for room, in order, and within the latency bound."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(1616)
    pyrng = random.Random(1616)
    codes = [clear_earlier_path(rng, 15) for _ in range(BACKLOG_CODES)]
    for code in codes:
        code.window = WINDOW_LONGEST
        code.periods = limit_periods(15, 1)
    label_captures(codes, 1, rng=pyrng)
    sent_last = await bench.play(codes, rng, gap=limit_gap(15),
                                 noise_delay=(NOISE_LATEST, NOISE_LATEST))
    await bench.drain(2000)
    matched, skipped = check(bench, codes, dut._log, require_all=False)
    wrong = refused_without_cause(bench, codes, bench.results, skipped)
    assert not wrong, f"{len(wrong)} codes refused with room to spare"
    answered = [bench.results[n][0] for n in range(len(codes))]
    worst = max(answered[n] - sent_last[n] for n in range(len(codes)))
    assert worst <= LATENCY_BOUND, f"answer latency {worst} over the bound of {LATENCY_BOUND}"
    waiting = max(sum(1 for m in range(len(codes)) if sent_last[m] <= sent_last[n] < answered[m])
                  for n in range(len(codes)))
    dut._log.info(f"backlog at N = 15: {len(matched)} of {len(codes)} codes with the model's TOA, "
                  f"{len(skipped)} refused for room, up to {waiting} codes waiting for their "
                  f"answers, worst answer {worst} cycles after the code's taps")
    assert waiting > OLD_ORDER_DEPTH, f"only {waiting} codes waited at once"



@cocotb.test()
async def test_lone_captures(dut):
    """Captures of four two-path codes, each capture alone in the estimator, at N = 15, 31, 63,
    127 and 255 and P = 2 and 14: the codes of a capture leave the correlator back to back, and
    every one of them gets the model's TOA."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(1404)
    pyrng = random.Random(1404)
    codes = []
    gaps = []
    for length in [15, 31, 63, 127, 255]:
        for periods in [2, 14]:
            capture = [random_code(rng, length, paths=2, snr_db=30.0,
                                   window=int(rng.choice([16, 32, 64])), factor=6144)
                       for _ in range(4)]
            for code in capture:
                code.periods = periods
                code.label += f" P={periods}"
            label_captures(capture, 4, first_tag=len(codes) // 4, rng=pyrng)
            codes += capture
            gaps += [0, 0, 0, LONE_CAPTURE_GAP]
    sent_last = await bench.play(codes, rng, gap=gaps)
    await bench.drain(3000)
    matched, skipped = check(bench, codes, dut._log)
    assert not skipped and len(matched) == len(codes), "a code of a lone capture was refused"
    worst = max(bench.results[n][0] - sent_last[n] for n in range(len(codes)))
    dut._log.info(f"{len(codes) // 4} lone captures of four codes, all {len(codes)} codes with the "
                  f"model's TOA, worst answer {worst} cycles after the code's taps")
