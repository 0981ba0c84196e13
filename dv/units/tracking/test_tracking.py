"""Tests of tbs_tracking against the loop model, update by update."""

import random

import cocotb

from tbs_model.loops import STAGE_LOCKED, STAGE_PULL, TrackSettings
from tracking_bench import (TrackingBench, beat_pattern, fixed_pattern, label, code_of_length,
                            random_values, signal_values)

DRAIN_CYCLES = 200

# PLL and DLL update latency with a replica that never stalls. The short-code gains are chosen
# for it, so we check the bounds rather than only log them.
UPDATE_LATENCY = (36, 42)


def check_update_latency(bench):
    low, high = UPDATE_LATENCY
    assert bench.latencies, "no update to time"
    assert low <= min(bench.latencies) and max(bench.latencies) <= high, \
        f"update latency {min(bench.latencies)} to {max(bench.latencies)} cycles, expected {low} to {high}"


def events_with(events, key, value=None):
    return [e for _, e in events if key in e and (value is None or e[key] == value)]


async def tracking_run(bench, values, align_index, phase_offset, per_cycle, rng):
    await bench.run_start()
    await bench.idle(rng.randint(2, 6))
    chips = label(values, bench.code_length, align_index, phase_offset, rng)
    await bench.stream(chips, per_cycle)
    await bench.idle(DRAIN_CYCLES)


@cocotb.test()
async def test_random_chips(dut):
    """Random chips on random codes with zeros, one to three a beat with gaps."""
    rng = random.Random(11)
    for trial, code_length in enumerate((15, 31, 63, 100)):
        code = [rng.choice((1, -1, 1, -1, 0)) for _ in range(code_length)]
        settings = TrackSettings(log2_periods=rng.randint(0, 2), fll_enable=trial % 2,
                                 carrier_threshold=0x4000, code_threshold=0x4000)
        bench = TrackingBench(dut, code, settings, seed=trial, memory=trial >= 2, stall=0.1)
        await bench.start(clock=trial == 0)
        periods = 24
        values = random_values(periods * code_length + 2 * code_length, rng)
        await tracking_run(bench, values, rng.randint(1, 20), rng.randrange(code_length),
                           beat_pattern(rng), rng)
        events, owed = bench.check(1, exact=True)
        assert owed >= periods, f"only {owed} periods"
        assert events_with(events, "derotator"), "no loop update"


@cocotb.test()
async def test_signal_pull_in(dut):
    """A received code with a small offset: FLL, then PLL and DLL until both locks are set."""
    rng = random.Random(12)
    code_length = 63
    code = code_of_length(code_length, rng)
    settings = TrackSettings(log2_periods=1)
    bench = TrackingBench(dut, code, settings, seed=3, memory=True, stall=0.1)
    await bench.start()
    offset = rng.randrange(code_length)
    values = signal_values(40 * code_length, code, offset, rng, phase=0.001, turn_per_chip=1e-6,
                           early=0.5)
    await tracking_run(bench, values, 7, offset, beat_pattern(rng), rng)
    events, _ = bench.check(1, exact=True)
    assert events_with(events, "stage", STAGE_PULL), "the FLL stage never ended"
    assert events_with(events, "stage", STAGE_LOCKED), "the loops never locked"


@cocotb.test()
async def test_signal_lock_loss(dut):
    """Locks set, then a timing error and a phase step make them fall again."""
    rng = random.Random(13)
    code_length = 31
    code = code_of_length(code_length, rng)
    settings = TrackSettings(log2_periods=0, fll_enable=0, carrier_threshold=0x300,
                             code_threshold=0x600)
    bench = TrackingBench(dut, code, settings, seed=4)
    await bench.start()
    offset = 5
    first = signal_values(12 * code_length, code, offset, rng, phase=0.002, noise=5.0)
    second = signal_values(12 * code_length, code, offset + 12 * code_length, rng, phase=0.1,
                           early=0.8, noise=5.0)
    await tracking_run(bench, first + second, 3, offset, beat_pattern(rng, gaps=0.0), rng)
    events, _ = bench.check(1, exact=True)
    check_update_latency(bench)
    assert events_with(events, "carrier_lock", True) and events_with(events, "carrier_lock", False)
    assert events_with(events, "code_lock", True) and events_with(events, "code_lock", False)


@cocotb.test()
async def test_throughput_n15_u0(dut):
    """N = 15 and one update a period: 2.67 chips a cycle from an LFSR-like replica, then
    about two a cycle in bursts of three from a stalling memory-like replica."""
    rng = random.Random(14)
    code = code_of_length(15, rng)
    for fll, memory, pattern in ((1, False, fixed_pattern((3, 3, 2))),
                                 (0, True, beat_pattern(rng, gaps=0.0, weights=(1, 1, 1)))):
        settings = TrackSettings(log2_periods=0, fll_enable=fll)
        bench = TrackingBench(dut, code, settings, seed=5 + fll, memory=memory, stall=0.1)
        await bench.start(clock=fll == 1)
        offset = rng.randrange(15)
        values = signal_values(120 * 15, code, offset, rng, phase=0.003, turn_per_chip=2e-5)
        await tracking_run(bench, values, 2, offset, pattern, rng)
        events, owed = bench.check(1, exact=True)
        assert owed >= 119
        assert len(events_with(events, "resampler")) >= 100, "too few updates"


@cocotb.test()
async def test_widths_n1023_u7(dut):
    """N = 1023 with 128-period updates and full-scale chips: the widest sums."""
    rng = random.Random(15)
    code = code_of_length(1023, rng)
    settings = TrackSettings(log2_periods=7, fll_enable=1, carrier_threshold=0x7FFF)
    bench = TrackingBench(dut, code, settings, seed=6)
    await bench.start()
    offset = rng.randrange(1023)
    periods = 4 + 2 * 128 + 1
    values = [({"i": 511 * c, "q": -511 * c}, {"i": 511 * c, "q": 511 * c})
              for c in (code[(k + offset) % 1023] for k in range(periods * 1023 + 1))]
    await tracking_run(bench, values, 1, offset, fixed_pattern((2,)), rng)
    events, _ = bench.check(1, exact=True)
    assert len(events_with(events, "resampler")) == 2, "expected two 128-period updates"
    assert max(e["prompt_power"] for _, e in events if "prompt_power" in e) == 2 * (511 * 1023) ** 2


@cocotb.test()
async def test_fll_off(dut):
    """FLL disabled: the first update block starts with the first period."""
    rng = random.Random(16)
    code = code_of_length(127, rng)
    settings = TrackSettings(log2_periods=2, fll_enable=0)
    bench = TrackingBench(dut, code, settings, seed=7)
    await bench.start()
    offset = rng.randrange(127)
    values = signal_values(30 * 127, code, offset, rng, phase=0.01, early=0.6)
    await tracking_run(bench, values, 40, offset, beat_pattern(rng), rng)
    events, _ = bench.check(1, exact=True)
    check_update_latency(bench)
    assert not events_with(events, "df"), "the FLL ran although disabled"
    assert len(events_with(events, "resampler")) == 1 + 30 // 4


@cocotb.test()
async def test_run_start_mid_run(dut):
    """A run start in mid-period clears the loops, and the next run starts from scratch."""
    rng = random.Random(17)
    code = code_of_length(31, rng)
    settings = TrackSettings(log2_periods=0)
    bench = TrackingBench(dut, code, settings, seed=8, memory=True, stall=0.05)
    await bench.start()
    offset = rng.randrange(31)
    values = signal_values(40 * 31 + 17, code, offset, rng, phase=0.002, turn_per_chip=1e-5)
    await bench.run_start()
    await bench.stream(label(values, 31, 4, offset, rng), beat_pattern(rng))
    offset = rng.randrange(31)
    values = signal_values(30 * 31, code, offset, rng, phase=-0.004)
    await bench.run_start()
    await bench.stream(label(values, 31, 9, offset, rng), beat_pattern(rng))
    await bench.idle(DRAIN_CYCLES)
    _, owed = bench.check(1, exact=False)
    assert owed >= 30
    bench.check(2, exact=True)
    assert bench.segments[2].updates[0][1:] == ((0, 0), (0, 0)), "no zero update at the run start"


@cocotb.test()
async def test_enable_falling(dut):
    """Enable falls in mid-run: no update and no prompt power until the next run start."""
    rng = random.Random(18)
    code = code_of_length(31, rng)
    settings = TrackSettings(log2_periods=0)
    bench = TrackingBench(dut, code, settings, seed=9)
    await bench.start()
    offset = rng.randrange(31)
    values = signal_values(50 * 31, code, offset, rng, phase=0.002)
    chips = label(values, 31, 2, offset, rng)
    await bench.run_start()
    await bench.stream(chips[:25 * 31 + 11], beat_pattern(rng))
    bench.enable = 0
    await bench.stream(chips[25 * 31 + 11:], beat_pattern(rng))
    fall = bench.segment.cut_cycle
    held = bench.segment.status[-1][1]
    await bench.idle(50)
    assert all(cycle < fall for cycle, *_ in bench.segment.updates), "update after enable fell"
    assert all(cycle < fall + 3 for cycle, _ in bench.segment.prompts), "prompt power after enable fell"
    assert bench.segment.status[-1][1] == held, "state changed while disabled"
    _, owed = bench.check(1, exact=False)
    assert owed >= 15

    # A new run with the enable high again
    bench.enable = 1
    offset = rng.randrange(31)
    values = signal_values(20 * 31, code, offset, rng, phase=0.001)
    await tracking_run(bench, values, 3, offset, beat_pattern(rng), rng)
    bench.check(2, exact=True)


@cocotb.test()
async def test_shared_reference(dut):
    """Shared-reference mode: a run start sends nothing, clears what a tracking run left in the
    status, and the loops stay quiet."""
    rng = random.Random(19)
    code = code_of_length(15, rng)
    bench = TrackingBench(dut, code, TrackSettings(log2_periods=0, fll_enable=0), seed=10)
    await bench.start()
    values = signal_values(30 * 15, code, 0, rng, phase=0.001, noise=2.0)
    await tracking_run(bench, values, 1, 0, beat_pattern(rng), rng)
    events, _ = bench.check(1, exact=True)
    assert events_with(events, "stage", STAGE_LOCKED), "the tracking run did not lock"

    bench.set_mode(0)
    await bench.idle(2)
    shared = len(bench.segments) - 1
    start_cycle = bench.cycle + 1
    taken = bench.taken
    await bench.step(run_start=1)
    values = random_values(40 * 15, rng)
    await bench.stream(label(values, 15, 0, 0, rng), beat_pattern(rng))
    await bench.idle(DRAIN_CYCLES)
    segment = bench.segments[shared]
    assert len(bench.segments) - 1 == shared, "a shared-reference run start opened a run"
    assert all(cycle < start_cycle for cycle, *_ in segment.updates), "update in shared-reference mode"
    assert all(cycle < start_cycle for cycle, _ in segment.prompts), "prompt power in shared-reference mode"
    assert bench.taken == taken, "replica chips taken in shared-reference mode"
    zero = {"stage": 0, "carrier_lock": 0, "code_lock": 0, "freq": 0, "rate": 0, "phase_error": 0,
            "code_error": 0}
    assert all(status == zero for cycle, status in segment.status if cycle > start_cycle), \
        "status not cleared by the shared-reference run start"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-run: quiet until the next run start, which then matches the model."""
    rng = random.Random(20)
    code = code_of_length(31, rng)
    settings = TrackSettings(log2_periods=1)
    bench = TrackingBench(dut, code, settings, seed=11, memory=True, stall=0.1)
    await bench.start()
    offset = rng.randrange(31)
    values = signal_values(20 * 31 + 9, code, offset, rng, phase=0.002)
    await bench.run_start()
    await bench.stream(label(values, 31, 3, offset, rng), beat_pattern(rng))

    bench = TrackingBench(dut, code, settings, seed=12, memory=True, stall=0.1)
    await bench.start(clock=False)
    bench.enable = 0
    for _ in range(20):
        await bench.step(label(random_values(2, rng), 31, 0, 0, rng))
        bench.check_quiet("after reset")
    bench.enable = 1
    offset = rng.randrange(31)
    values = signal_values(20 * 31, code, offset, rng, phase=-0.003)
    await tracking_run(bench, values, 3, offset, beat_pattern(rng), rng)
    bench.check(1, exact=True)


@cocotb.test()
async def test_random_settings(dut):
    """Random N, block length, gains and thresholds, over signal-like and random chips."""
    rng = random.Random(21)
    for trial in range(8):
        code_length = rng.choice((15, 16, 31, 47, 63, 100, 127, 255))
        code = code_of_length(code_length, rng)
        settings = TrackSettings(
            log2_periods=rng.choice((0, 1, 2, 3, 9)), fll_enable=rng.randint(0, 1),
            pll_proportional=rng.randint(0, 31), pll_integral=rng.randint(0, 31),
            dll_proportional=rng.randint(0, 31), dll_integral=rng.randint(0, 31),
            fll_shift=rng.randint(0, 31), carrier_threshold=rng.choice((0, 0x100, 0x800, 0xFFFF)),
            code_threshold=rng.choice((0, 0x400, 0x2000, 0xFFFF)))
        bench = TrackingBench(dut, code, settings, seed=30 + trial, memory=rng.random() < 0.5,
                              stall=0.1)
        await bench.start(clock=trial == 0)
        offset = rng.randrange(code_length)
        periods = max(12, 1500 // code_length)
        if trial % 3 == 2:
            values = random_values(periods * code_length, rng)
        else:
            values = signal_values(periods * code_length, code, offset, rng,
                                   phase=rng.uniform(-0.5, 0.5), turn_per_chip=rng.uniform(-1e-4, 1e-4),
                                   early=rng.uniform(0.3, 0.7), noise=rng.uniform(2.0, 60.0))
        await tracking_run(bench, values, rng.randint(1, code_length), offset,
                           beat_pattern(rng, gaps=rng.uniform(0.0, 0.3)), rng)
        events, owed = bench.check(1, exact=True)
        assert owed >= periods - 2


# Tracking with a pattern
def scramble(chips, first_period, last_period, code_length, phase_offset, bin_offset, rng):
    """Mark the chips of run periods first_period .. last_period as scrambled and give them the
    random values of a burst that the loops' code does not match."""
    for k, chip in enumerate(chips):
        run_period = (k + phase_offset + bin_offset) // code_length
        if first_period <= run_period <= last_period:
            chip["scrambled"] = 1
            chip["ontime"], chip["midchip"] = random_values(1, rng)[0]
    return chips


def quiet_window(bench, start, end):
    """Updates sent and distinct TRACK_FREQ and TRACK_RATE values seen from start to end."""
    updates = [cycle for cycle, *_ in bench.segment.updates if start <= cycle <= end]
    words = {(status["freq"], status["rate"]) for cycle, status in bench.segment.status
             if start <= cycle <= end}
    return updates, words


async def pattern_run(bench, values, code_length, offset, per_cycle, rng, spans=(), bin_offset=5):
    chips = label(values, code_length, 3, offset, rng, bin_offset=bin_offset)
    for first, last in spans:
        scramble(chips, first, last, code_length, offset, bin_offset, rng)
    await bench.run_start()
    await bench.idle(3)
    await bench.stream(chips, per_cycle)
    await bench.idle(DRAIN_CYCLES)
    return chips


def pll_latencies(bench, events):
    """Cycles from each block's last chip to its PLL and DLL update."""
    _, ends = bench.expected(1)
    periods = [index for index, e in events if "resampler" in e and index >= 0]
    cycles = [cycle for cycle, _, resampler in bench.segment.updates[1:] if resampler]
    return [cycle - ends[index] for index, cycle in zip(periods, cycles)]


def reference_differs(bench, pattern):
    """Whether the model's events change when the pattern is flipped, so that a test of the
    withheld periods can fail."""
    events, _ = bench.expected(1)
    saved = bench.pattern
    bench.pattern = pattern
    other, _ = bench.expected(1)
    bench.pattern = saved
    bench.expected(1)
    return [e for _, e in events] != [e for _, e in other]


@cocotb.test()
async def test_pattern_miss_runs(dut):
    """With a pattern, runs of P_S = 3, P_S + 1 and P_S + 2 missed periods, in the FLL stage and
    after it, never reach the loops, and the FLL takes no difference across them."""
    rng = random.Random(40)
    code_length = 63
    code = code_of_length(code_length, rng)
    for trial, log2_periods in enumerate((1, 0)):
        settings = TrackSettings(log2_periods=log2_periods)
        bench = TrackingBench(dut, code, settings, seed=40 + trial, memory=trial == 1, stall=0.1)
        bench.pattern = 1
        bench.misses = {2, 3, 4} | set(range(12, 16)) | set(range(24, 29)) | {33}
        await bench.start(clock=trial == 0)
        offset = rng.randrange(code_length)
        values = signal_values(44 * code_length, code, offset, rng, phase=0.003,
                               turn_per_chip=2e-6, noise=10.0)
        await pattern_run(bench, values, code_length, offset, beat_pattern(rng), rng)
        events, owed = bench.check(1, exact=True)
        assert owed >= 42
        assert reference_differs(bench, 0), "the misses would not have moved the loops"
        if trial == 0:
            # The replica never stalls here, so each block's update waits exactly for the verdict
            low, high = UPDATE_LATENCY
            latencies = pll_latencies(bench, events)
            assert latencies and min(latencies) >= low + 16 and max(latencies) <= high + 16, \
                f"PLL and DLL latency {min(latencies)} to {max(latencies)} with a pattern"
        pull = [index for index, e in events if e.get("stage") == STAGE_PULL and index >= 0]
        if trial == 0:
            assert pull and min(bench.misses) < pull[0] < max(bench.misses), \
                f"the FLL stage ended at period {pull[:1]}, not among the misses"
        withheld = [index for index in range(len(bench.segments[1].prompts)) if index in bench.misses]
        assert len(withheld) == len(bench.misses), "a missed period sent no prompt power"
        assert events_with(events, "stage", STAGE_LOCKED), "the loops never locked"


@cocotb.test()
async def test_miss_runs_without_pattern(dut):
    """The same verdicts without a pattern change nothing: every period reaches the loops, bit
    for bit as before, with release 1.0's update latency."""
    rng = random.Random(41)
    code_length = 63
    code = code_of_length(code_length, rng)
    settings = TrackSettings(log2_periods=1, fll_enable=0)
    bench = TrackingBench(dut, code, settings, seed=41)
    bench.misses = {2, 3, 4} | set(range(12, 16)) | set(range(24, 29))
    await bench.start()
    offset = rng.randrange(code_length)
    values = signal_values(36 * code_length, code, offset, rng, phase=0.003, noise=10.0)
    await pattern_run(bench, values, code_length, offset, beat_pattern(rng, gaps=0.0), rng)
    bench.check(1, exact=True)
    check_update_latency(bench)
    assert reference_differs(bench, 1), "the verdicts would not have mattered with a pattern"


@cocotb.test()
async def test_scrambled_coast(dut):
    """Two scrambled captures of five run periods at bin offset 5, one in the FLL stage and one
    after it: no period that touches them is reported or reaches the loops, the NCO words stay
    put while they pass, and tracking resumes after each."""
    rng = random.Random(42)
    code_length = 63
    code = code_of_length(code_length, rng)
    settings = TrackSettings(log2_periods=1)
    bench = TrackingBench(dut, code, settings, seed=42, memory=True, stall=0.1)
    bench.pattern = 1
    bench.misses = {30, 31}
    await bench.start()
    offset = rng.randrange(code_length)
    values = signal_values(48 * code_length, code, offset, rng, phase=0.003, turn_per_chip=2e-6,
                           noise=10.0)
    spans = ((4, 8), (26, 30))
    await pattern_run(bench, values, code_length, offset, beat_pattern(rng), rng, spans=spans)
    events, _ = bench.check(1, exact=True)
    # A span of five run periods touches six tracking periods when the bin offset is not 0
    assert len(bench.scrambled_periods) == 12, f"scrambled periods {bench.scrambled_periods}"
    assert not any(index in bench.scrambled_periods for index, e in events if "prompt_power" in e)

    _, ends = bench.expected(1)
    periods = bench.scrambled_periods
    for first, last in ((periods[0], periods[5]), (periods[6], periods[11])):
        assert last - first == 5
        scrambled_cycles = [chip["cycle"] for chip in bench.chips if chip.get("scrambled")]
        start = min(cycle for cycle in scrambled_cycles if cycle > ends[first - 1])
        # Corrections of the periods before the span land within about 60 cycles of their end
        updates, words = quiet_window(bench, ends[first - 1] + 60, ends[last + 1])
        assert start < ends[first - 1] + 60 < ends[last + 1]
        assert not updates, f"updates at cycles {updates} while the span passed"
        assert len(words) == 1, f"the NCO words moved while the span passed: {words}"
        resumed = [cycle for cycle, *_ in bench.segment.updates if cycle > ends[last + 1]]
        assert resumed, "tracking did not resume after the span"
    assert events_with(events, "stage", STAGE_PULL), "the FLL stage never ended"


@cocotb.test()
async def test_pattern_throughput_n15(dut):
    """N = 15, one update a period and 2.67 chips a cycle with a pattern: periods wait for
    their verdicts without overflowing the queue, and scattered misses and a scrambled span
    stay out of the loops."""
    rng = random.Random(43)
    code = code_of_length(15, rng)
    settings = TrackSettings(log2_periods=0, fll_enable=1)
    bench = TrackingBench(dut, code, settings, seed=43)
    bench.pattern = 1
    bench.misses = {5, 6, 40, 41, 42, 60, 61, 62, 63}
    await bench.start()
    offset = rng.randrange(15)
    values = signal_values(110 * 15, code, offset, rng, phase=0.003, turn_per_chip=2e-5)
    await pattern_run(bench, values, 15, offset, fixed_pattern((3, 3, 2)), rng,
                      spans=((70, 75),), bin_offset=0)
    events, owed = bench.check(1, exact=True)
    assert owed >= 108
    assert len(bench.scrambled_periods) == 6
    assert len(events_with(events, "resampler")) >= 80, "too few updates"


@cocotb.test()
async def test_pattern_random(dut):
    """Random N, block length, FLL and beat patterns with a pattern committed: random runs of
    misses and scrambled spans at random bin offsets, period by period against the reference."""
    rng = random.Random(44)
    for trial in range(6):
        code_length = rng.choice((15, 31, 47, 63, 127))
        code = code_of_length(code_length, rng)
        settings = TrackSettings(log2_periods=rng.choice((0, 1, 2)), fll_enable=rng.randint(0, 1),
                                 pll_integral=rng.choice((10, 12, 14)),
                                 dll_integral=rng.choice((11, 13)))
        bench = TrackingBench(dut, code, settings, seed=50 + trial, memory=rng.random() < 0.5,
                              stall=0.1)
        bench.pattern = 1
        periods = max(30, 1800 // code_length)
        misses = set()
        while len(misses) < periods // 4:
            first = rng.randrange(periods)
            misses |= set(range(first, first + rng.randint(1, 5)))
        bench.misses = misses
        await bench.start(clock=trial == 0)
        offset = rng.randrange(code_length)
        values = signal_values(periods * code_length, code, offset, rng, phase=rng.uniform(-0.5, 0.5),
                               turn_per_chip=rng.uniform(-2e-5, 2e-5), noise=rng.uniform(2.0, 40.0))
        start = rng.randint(3, periods // 3)
        spans = ((start, start + rng.randint(0, 3)),
                 (start + periods // 2, start + periods // 2 + rng.randint(0, 3)))
        await pattern_run(bench, values, code_length, offset,
                          beat_pattern(rng, gaps=rng.uniform(0.0, 0.2)), rng, spans=spans,
                          bin_offset=rng.randrange(code_length))
        _, owed = bench.check(1, exact=True)
        assert owed >= periods - 3
        assert bench.scrambled_periods, "no period touched a scrambled span"
