"""First-path estimator at the gap-free limit: codes as fast as gap-free captures deliver them."""

import random

import cocotb
import numpy as np

from firstpath_bench import Bench, check, label_captures, random_code

CAPTURES_PER_COUNT = 3


def limit_gap(length):
    """Idle cycles after each code so that a code takes N x ceil(N/128) cycles, as it does when
    the period count sits at the gap-free limit of 2 x ceil(N/128) per code."""
    passes = (length + 127) // 128
    return length * passes - (length + 1) // 2 * passes


def limit_codes(rng, pyrng, length):
    """Captures of K = 1..4 codes, three of each, with random paths, windows and thresholds. The
    windows include ones longer than the code."""
    codes = []
    tag = 0
    for count in range(1, 5):
        for _ in range(CAPTURES_PER_COUNT):
            capture = [random_code(rng, length, paths=int(rng.integers(1, 3)),
                                   snr_db=[None, 30.0, 20.0][int(rng.integers(0, 3))],
                                   window=int(rng.choice([8, 16, 32, 64, 100])),
                                   factor=int(rng.choice([4000, 6144, 9000])))
                       for _ in range(count)]
            label_captures(capture, count, first_tag=tag, rng=pyrng)
            tag += 1
            codes += capture
    return codes


def refused_without_cause(bench, codes, results, skipped):
    """A code may be refused for room only while the TOA of the code two ahead of it has not
    left when its own first tap pair arrives. Returns the refusals that break this rule."""
    wrong = []
    for number in skipped:
        if number < 2:
            wrong.append(number)
            continue
        ahead_left = results[number - 2][0]
        if ahead_left <= bench.sent_first[number]:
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
        await bench.play(codes, rng, gap=limit_gap(length))
        await bench.drain(2000)
        results = bench.results[start:]
        matched, skipped = check(bench, codes, dut._log, require_all=require_all, results=results)
        wrong = refused_without_cause(bench, codes, results, skipped)
        for number in wrong:
            dut._log.error(f"N = {length}: {codes[number].label} refused with room to spare")
        assert not wrong, f"N = {length}: {len(wrong)} codes refused with room to spare"
        summary.append((length, len(codes), len(matched), len(skipped)))
    for length, total, got, skipped in summary:
        dut._log.info(f"N = {length} at the gap-free limit, K = 1..4: {got} of {total} codes with "
                      f"the model's TOA, {skipped} refused for room")
    return summary


@cocotb.test()
async def test_limit_long(dut):
    """N = 129 and 255 at the gap-free limit with K = 1..4: every code gets the model's TOA."""
    await run_limit(dut, [129, 255], seed=1129)


@cocotb.test()
async def test_limit_short(dut):
    """N = 15, 31 and 127 at the gap-free limit with K = 1..4: every TOA that comes is the
    model's, and a code is refused only as the specification allows, for want of room while the
    code two ahead of it is still in the estimator."""
    await run_limit(dut, [15, 31, 127], seed=1015, require_all=False)


@cocotb.test()
async def test_limit_every_code(dut):
    """N = 15, 31 and 127 at the gap-free limit with K = 1..4, held to the requirement that every
    code gets the model's TOA."""
    await run_limit(dut, [15, 31, 127], seed=1015)
