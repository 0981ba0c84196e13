"""Unit tests of tbs_acquisition against the model's acquisition, dwell by dwell."""

import numpy as np
import cocotb

from tbs_model import acquisition as model
from tbs_model import codes

from acquisition_bench import (AcquisitionBench, code_signal, compare_dwells, compare_result,
                               samples_for_dwells)

DEFAULT = model.AcqSettings()

# Lock must fall within this many cycles of the losing prompt. The specification sets no
# figure, so the bound is the unit's own.
LOSS_LATENCY_MAX = 12


def mseq_code(length):
    return codes.mseq(int(np.log2(length + 1)))


def first_search_phase(length, lane):
    """Phase tested by `lane` in dwell 1, the first search dwell that decides."""
    base = (2 * model.FIRST_SLOT) % (2 * length)
    base = (base + 2 * (model.GAP_SLOTS - model.SLIP_CHIPS)) % (2 * length)
    return (base + lane) % (2 * length)


def lock_dwells(length, settings):
    return model.allowed_dwells(length, settings) + 1


async def new_bench(dut, seed=1):
    bench = AcquisitionBench(dut, seed=seed)
    await bench.start()
    return bench


async def search(bench, code, settings, real, imag, memory=False, invalid=0.0):
    """One run from its run-start beat, compared with the model."""
    bench.configure(code, settings, memory=memory)
    bench.clear_records()
    bench.enable = 1
    bench.invalid_probability = invalid
    bench.queue_run(real, imag)
    await bench.run_beats()
    expected = model.acquire((real, imag), code, settings)
    compare_result(bench, expected, len(code))
    return expected


def signal_run(code, settings, phase, amplitude=60, sigma=24, seed=1, carrier=2e-4, dwells=None):
    dwells = dwells or lock_dwells(len(code), settings)
    count = samples_for_dwells(dwells, settings)
    rng = np.random.default_rng(seed)
    return code_signal(code, count, phase, amplitude, sigma, rng, carrier)


def check_locked_near(expected, phase, length):
    """The stimulus must lead the model to the true phase, or the case tests less than it says."""
    assert expected.locked, "stimulus did not lock the model"
    error = (expected.phase - phase) % (2 * length)
    assert min(error, 2 * length - error) <= 1, f"model locked at {expected.phase}, true {phase}"


@cocotb.test()
async def test_code_lengths(dut):
    """m-sequences of 15, 31, 127 and 255 chips at random phases, default settings."""
    bench = await new_bench(dut)
    rng = np.random.default_rng(11)
    for length in (15, 31, 127, 255):
        code = mseq_code(length)
        phase = int(rng.integers(0, 2 * length))
        real, imag = signal_run(code, DEFAULT, phase, seed=length)
        expected = await search(bench, code, DEFAULT, real, imag)
        check_locked_near(expected, phase, length)


@cocotb.test()
async def test_code_1023(dut):
    """The longest codes: a degree-10 m-sequence and a 1024-chip memory code, and a lane that
    passes 2047 half chips before the period wraps."""
    bench = await new_bench(dut)
    code = mseq_code(1023)
    phase = 1900
    settings = model.AcqSettings(segments=2)
    real, imag = signal_run(code, settings, phase, amplitude=80, seed=7)
    expected = await search(bench, code, settings, real, imag)
    check_locked_near(expected, phase, 1023)

    # A full code memory of 1024 chips, the longest period, whose 2N needs twelve bits
    code = np.random.default_rng(17).choice([-1, 1], size=1024)
    phase = 2047
    real, imag = signal_run(code, settings, phase, amplitude=80, seed=8)
    expected = await search(bench, code, settings, real, imag, memory=True)
    check_locked_near(expected, phase, 1024)

    # At N = 1023 the second sweep has a dwell at base phase 2018, whose lanes 30 and 31 pass
    # 2047 half chips before wrapping. Until the first sweep has passed the true phase the
    # transmitter sends random chips of the same power, so the noise estimate does not jump.
    settings = model.AcqSettings(detect=0x0800, noise_shift=2)
    code = mseq_code(1023)
    phase = 3
    real, imag = signal_run(code, settings, phase, amplitude=80, sigma=20, seed=9, dwells=131)
    other = np.random.default_rng(3).choice([-1, 1], size=4096)
    quiet = model.dwell_last_sample(63, settings) + 1
    other_real, other_imag = code_signal(other, quiet, 0, 80, 20, np.random.default_rng(10), 2e-4)
    real[:quiet] = other_real
    imag[:quiet] = other_imag
    expected = await search(bench, code, settings, real, imag)
    check_locked_near(expected, phase, 1023)
    detecting = [dwell for dwell in expected.dwells if dwell.kind == "search"
                 and dwell.detected_lane is not None]
    assert [(dwell.index, dwell.detected_lane) for dwell in detecting] == [(125, 31)]


@cocotb.test()
async def test_slot_kinds(dut):
    """A Gold code from the LFSRs and binary and ternary codes with a memory stream's latency."""
    bench = await new_bench(dut, seed=3)
    rng = np.random.default_rng(5)
    gold = codes.gold_slot(7, *codes.GOLD7_TAPS, seed_a=1, seed_b=0x25).chips(127)
    binary = rng.choice([-1, 1], size=100)
    ternary = rng.choice([-1, 0, 1], size=63, p=[0.4, 0.2, 0.4])
    for code, memory, phase in ((gold, False, 77), (binary, True, 141), (ternary, True, 20)):
        real, imag = signal_run(code, DEFAULT, phase, amplitude=70, seed=phase)
        expected = await search(bench, code, DEFAULT, real, imag, memory=memory)
        check_locked_near(expected, phase, len(code))


@cocotb.test()
async def test_every_lane(dut):
    """The true phase in each of the 32 lanes of the first deciding dwell, and across the wrap."""
    bench = await new_bench(dut, seed=4)
    settings = model.AcqSettings(segments=1, lock_count=2)
    cases = [(127, lane) for lane in range(model.LANES)]
    cases += [(31, lane) for lane in range(26, model.LANES)]
    for length, lane in cases:
        code = mseq_code(length)
        phase = first_search_phase(length, lane)
        # Noise-free and on a fixed carrier, lanes h and h + 1 tie exactly and the lower one wins
        real, imag = signal_run(code, settings, phase, amplitude=90, sigma=0, carrier=0.0,
                                dwells=4)
        expected = await search(bench, code, settings, real, imag)
        assert expected.dwells[1].detected_lane == lane, "stimulus misses its lane"
        check_locked_near(expected, phase, length)
    for phase in (61, 0, 1):
        code = mseq_code(31)
        real, imag = signal_run(code, settings, phase, amplitude=90, sigma=10, seed=phase)
        expected = await search(bench, code, settings, real, imag)
        check_locked_near(expected, phase, 31)


@cocotb.test()
async def test_failed_verification(dut):
    """The signal leaves after the detecting dwell, so verification misses and search resumes."""
    bench = await new_bench(dut, seed=5)
    settings = model.AcqSettings(segments=2)
    length = 127
    code = mseq_code(length)
    phase = first_search_phase(length, 9)
    dwells = 8
    real, imag = signal_run(code, settings, phase, amplitude=80, sigma=20, dwells=dwells)
    gone = model.dwell_last_sample(1, settings) + 1
    rng = np.random.default_rng(9)
    silent = np.zeros(length, dtype=int)
    noise_real, noise_imag = code_signal(silent, real.size - gone, 0, 0, 20, rng)
    real[gone:] = noise_real
    imag[gone:] = noise_imag
    expected = await search(bench, code, settings, real, imag)
    assert expected.dwells[1].detected_lane in (9, 10) and expected.dwells[2].kind == "verify"
    assert expected.dwells[2].detected_lane is None and expected.dwells[3].kind == "search"
    assert not expected.locked


@cocotb.test()
async def test_segments(dut):
    """M of 1, 4 and 15 segments, and 0 acting as 1."""
    bench = await new_bench(dut, seed=6)
    length = 127
    code = mseq_code(length)
    for segments in (1, 4, 15, 0):
        settings = model.AcqSettings(segments=segments)
        phase = 180 + segments
        real, imag = signal_run(code, settings, phase, amplitude=40, sigma=30, seed=segments)
        expected = await search(bench, code, settings, real, imag)
        check_locked_near(expected, phase, length)


@cocotb.test()
async def test_thresholds(dut):
    """Detect factors, lock counts including 1 and 0, noise shifts, and noise alone."""
    bench = await new_bench(dut, seed=7)
    length = 127
    code = mseq_code(length)
    cases = [
        model.AcqSettings(detect=0x0C00, lock_count=2),
        model.AcqSettings(detect=0x0280, noise_shift=0),
        model.AcqSettings(lock_count=1, noise_shift=15),
        model.AcqSettings(lock_count=0, noise_shift=1),
        model.AcqSettings(lock_count=5, detect=0x0300),
    ]
    for number, settings in enumerate(cases):
        phase = 33 + 47 * number
        real, imag = signal_run(code, settings, phase, amplitude=45, sigma=40, seed=number)
        await search(bench, code, settings, real, imag)

    # All-zero samples give E = Z = 0 in every lane, and E x 2^16 > F x Z is then false
    settings = model.AcqSettings(detect=0)
    zeros = np.zeros(samples_for_dwells(6, settings), dtype=np.int64)
    expected = await search(bench, code, settings, zeros, zeros.copy())
    assert not expected.locked and len(expected.dwells) == 6

    # Full scale on an all-ones code with M = 15 gives the largest energy in every lane, and
    # ACQ_NOISE saturates
    settings = model.AcqSettings(segments=15)
    ones = np.ones(31, dtype=np.int64)
    full = np.full(samples_for_dwells(3, settings), model.CHIP_MAX, dtype=np.int64)
    expected = await search(bench, ones, settings, full, full.copy(), memory=True)
    assert max(expected.dwells[0].energy) == 15 * 2 * (31 * model.CHIP_MAX) ** 2
    assert expected.noise_register == (1 << 32) - 1

    # Noise alone: neither the model nor the design may lock
    for detect in (0x0400, 0x0180):
        settings = model.AcqSettings(detect=detect)
        real, imag = signal_run(code, settings, 0, amplitude=0, sigma=60, seed=detect)
        expected = await search(bench, code, settings, real, imag)
        if detect == 0x0400:
            assert not expected.locked, "model locked on noise at the default threshold"


async def lock_then_prompts(bench, code, settings, phase, powers, early=False, spacing=None):
    """Lock on a signal, then send prompts around the bit threshold and check the loss count.

    With early set, the first prompt comes in the cycle after lock rises, and the prompts follow
    every `spacing` cycles (8 unless given).
    """
    real, imag = signal_run(code, settings, phase, amplitude=70, sigma=20, seed=phase)
    if early:
        bench.configure(code, settings)
        bench.clear_records()
        bench.enable = 1
        bench.queue_run(real, imag)
        idle = 0
        while not bench.lock_rises:
            if not bench.beats:
                idle += 1
                assert idle < 200, "no lock within 200 cycles of the last sample"
            await bench.step(beat=bool(bench.beats))
        bench.beats = []
        expected = model.acquire((real, imag), code, settings)
    else:
        expected = await search(bench, code, settings, real, imag)
    check_locked_near(expected, phase, len(code))
    threshold = settings.bit * expected.noise * len(code) // (
        model.SEGMENT_CHIPS * settings.segments_used << 16)
    sequence = [max(0, threshold + offset) for offset in powers]
    assert bench.last_lock == 1
    falls_before = len(bench.lock_falls)
    if spacing is None:
        spacing = 8 if early else max(8, len(code) // 2)
    await bench.send_prompts(sequence, spacing=spacing)
    falls = bench.lock_falls[falls_before:]
    if early:
        compare_result(bench, expected, len(code), misses=None)
    lost_at = model.loss_period(sequence, expected.noise, len(code), settings)
    checked = sequence if lost_at is None else sequence[:lost_at + 1]
    misses = sum(1 for power in checked
                 if model.period_misses(power, expected.noise, len(code), settings))
    status = bench.status()
    assert status["misses"] == misses, f"missed periods {status['misses']}, model {misses}"
    if lost_at is None:
        assert not falls, "lock lost with no loss in the model"
        assert status["state"] == model.STATE_LOCKED
        trailing = 0
        for power in sequence:
            missed = model.period_misses(power, expected.noise, len(code), settings)
            trailing = trailing + 1 if missed else 0
        assert status["run_count"] == trailing, (
            f"consecutive misses {status['run_count']}, model {trailing}")
    else:
        assert len(falls) == 1, "lock did not fall once"
        assert status["state"] == model.STATE_IDLE, f"state {status['state']} after the loss"
        # ACQ_STATUS[15:8] counts only in verification and in lock
        assert status["run_count"] == 0, f"run count {status['run_count']} in idle after the loss"
        prompt_cycle = bench.prompt_cycles[-len(sequence) + lost_at]
        assert falls[0] > prompt_cycle, "lock fell before the losing period"
        assert falls[0] <= prompt_cycle + LOSS_LATENCY_MAX, (
            f"lock fell {falls[0] - prompt_cycle} cycles after the losing prompt")
    return lost_at


@cocotb.test()
async def test_loss_count(dut):
    """Prompt powers on both sides of the bit threshold, with loss counts of 3, 1 and 0."""
    bench = await new_bench(dut, seed=8)
    length = 127
    code = mseq_code(length)
    pattern = [5, 0, 0, 1, -3, 0, 40, 0, -1000, 0, 7, 7]
    lost = await lock_then_prompts(bench, code, DEFAULT, 90, pattern)
    assert lost == 9
    lost = await lock_then_prompts(bench, code, DEFAULT, 91, [1, 1, 0, 0, 2, 1, 1])
    assert lost is None
    for loss_count in (1, 0):
        settings = model.AcqSettings(loss_count=loss_count, segments=3, bit=0x0123)
        lost = await lock_then_prompts(bench, code, settings, 200, [3, 2, 1, 0, 0])
        assert lost == 3

    # With no smoothing Z is a whole multiple of 2^8, and B = 31 x 2^8 with M = 1 puts the
    # threshold power exactly on the boundary, Q x 31 x 2^16 = B x Z x N, which is a miss
    settings = model.AcqSettings(segments=1, bit=31 << 8, noise_shift=0, lock_count=2)
    lost = await lock_then_prompts(bench, code, settings, 60, [1, 0, 1, 0, 0, 0])
    assert lost == 5

    # Lock at the search dwell with prompts from the cycle after lock, at N = 15 spacing
    settings = model.AcqSettings(lock_count=1, noise_shift=2)
    lost = await lock_then_prompts(bench, code, settings, 140, [0, 1, 0, 0, 0], early=True)
    assert lost == 4

    # Prompts on every cycle from the cycle after lock, far closer than any code period
    settings = model.AcqSettings(lock_count=1, loss_count=3, noise_shift=3)
    pattern = [1, 0, 0, 1, 0, 1, 0, 0, 0, 1]
    lost = await lock_then_prompts(bench, code, settings, 141, pattern, early=True, spacing=1)
    assert lost == 8


# A prompt taken in lock leaves as a period decision this many cycles later
DECISION_LATENCY = 11


def expected_decisions(powers, captures, noise, code_length, settings):
    """Decisions the specification asks for: one for every period tested in lock whose last chip lies
    in a capture, up to and including the period that declares the loss, in order."""
    lost_at = model.loss_period(powers, noise, code_length, settings)
    tested = len(powers) if lost_at is None else lost_at + 1
    return [(captures[index], int(model.period_misses(powers[index], noise, code_length, settings)))
            for index in range(tested) if captures[index] is not None]


def capture_counts(decisions):
    """Missed periods and flag 8 of each capture, as the records would carry them."""
    counts = {}
    for tag, miss in decisions:
        count, _ = counts.get(tag, (0, 0))
        counts[tag] = (count + miss, miss)
    return counts


@cocotb.test()
async def test_period_decisions(dut):
    """Each period tested in lock goes to control with the capture of its last chip and whether it
    missed, periods outside a capture go nowhere, and the period that declares the loss is the last.
    A run of misses straddles the boundary from capture 2 to capture 5, so capture 2 closes during a
    run and capture 5 does not, and a later run reaches the loss count inside capture 6."""
    bench = await new_bench(dut, seed=21)
    length = 127
    code = mseq_code(length)
    settings = model.AcqSettings(loss_count=5)
    phase = 77
    real, imag = signal_run(code, settings, phase, amplitude=70, sigma=20, seed=phase)
    expected = await search(bench, code, settings, real, imag)
    check_locked_near(expected, phase, length)
    threshold = settings.bit * expected.noise * length // (
        model.SEGMENT_CHIPS * settings.segments_used << 16)
    hit, miss = threshold + 1, max(0, threshold)
    powers = [hit, miss, hit, hit, miss, miss, miss, miss, hit, hit, hit, hit] + [miss] * 7
    captures = [None, None, 2, 2, 2, 2, 5, 5, 5, 5, 6, 6, 6, 6, 6, 6, 6, 6, 6]
    bench.decisions = []
    first = len(bench.prompt_cycles)
    await bench.send_prompts(powers, spacing=9, captures=captures)
    wanted = expected_decisions(powers, captures, expected.noise, length, settings)
    seen = [(tag, missed) for _, tag, missed in bench.decisions]
    assert seen == wanted, f"period decisions {seen}, expected {wanted}"
    issued = [cycle for cycle, tag in zip(bench.prompt_cycles[first:], captures) if tag is not None]
    for (cycle, _, _), prompt in zip(bench.decisions, issued):
        assert cycle == prompt + DECISION_LATENCY, f"decision {cycle - prompt} cycles after its prompt"
    counts = capture_counts(wanted)
    assert counts == {2: (2, 1), 5: (2, 0), 6: (5, 1)}, counts
    assert len(bench.lock_falls) == 1, "the run of misses in capture 6 did not lose lock"

    # Prompts after the loss give no decision
    bench.decisions = []
    await bench.send_prompts([miss, hit], spacing=9, captures=[6, 6])
    assert not bench.decisions, f"decisions after the loss: {bench.decisions}"


@cocotb.test()
async def test_invalid_beats(dut):
    """adc_valid low on about a third of the cycles, inside and between dwells."""
    bench = await new_bench(dut, seed=9)
    for length, memory in ((127, True), (31, False)):
        code = mseq_code(length)
        phase = 3 * length // 2
        real, imag = signal_run(code, DEFAULT, phase, seed=length)
        expected = await search(bench, code, DEFAULT, real, imag, memory=memory, invalid=0.35)
        check_locked_near(expected, phase, length)


@cocotb.test()
async def test_enable_and_run_start(dut):
    """Enable falling mid-search idles the unit at once; a run start mid-search starts again."""
    bench = await new_bench(dut, seed=10)
    length = 127
    code = mseq_code(length)
    settings = DEFAULT

    # Enable falls in the middle of the third dwell
    real, imag = signal_run(code, settings, 150, seed=1)
    bench.configure(code, settings)
    bench.enable = 1
    bench.queue_run(real, imag)
    cut = model.dwell_first_slot(2, settings) // 2 + 20
    for _ in range(cut):
        await bench.step()
    assert bench.status()["state"] in (model.STATE_SEARCH, model.STATE_VERIFY)
    bench.enable = 0
    await bench.step()
    await bench.step()
    assert bench.status()["state"] == model.STATE_IDLE, "still searching after the enable fell"
    assert int(dut.acquisition_control_lock.value) == 0
    decided = len(bench.dwells)
    for _ in range(200):
        await bench.step()
    assert len(bench.dwells) == decided, "dwells decided while disabled"
    bench.beats = []

    # A fresh run after the enable returns
    for _ in range(5):
        await bench.step(beat=False)
    real, imag = signal_run(code, settings, 77, seed=2)
    await search(bench, code, settings, real, imag)

    # A run start in the middle of a search replaces it
    bench.clear_records()
    real, imag = signal_run(code, settings, 210, seed=3)
    bench.queue_run(real, imag)
    for _ in range(model.dwell_first_slot(1, settings) // 2 + 31):
        await bench.step()
    bench.beats = []
    real, imag = signal_run(code, settings, 5, seed=4)
    bench.clear_records()
    await search(bench, code, settings, real, imag)

    # Shared-reference mode leaves the unit idle
    bench.configure(code, settings, mode=0)
    bench.clear_records()
    bench.queue_run(real, imag)
    await bench.run_beats()
    assert not bench.dwells and bench.status()["state"] == model.STATE_IDLE
    assert int(dut.acquisition_codegen_restart.value) == 0


@cocotb.test()
async def test_reset_mid_search(dut):
    """Reset in the middle of a search, then a run start in the first cycle after reset."""
    bench = await new_bench(dut, seed=12)
    length = 255
    code = mseq_code(length)
    settings = DEFAULT
    real, imag = signal_run(code, settings, 300, seed=5)
    bench.configure(code, settings)
    bench.enable = 1
    bench.queue_run(real, imag)
    for _ in range(model.dwell_first_slot(3, settings) // 2 + 17):
        await bench.step()
    assert len(bench.dwells) >= 2
    bench.beats = []
    await bench.reset()
    assert bench.status()["dwells"] == 0 and bench.status()["state"] == model.STATE_IDLE

    real, imag = signal_run(code, settings, 411, seed=6)
    expected = await search(bench, code, settings, real, imag)
    check_locked_near(expected, 411, length)


@cocotb.test()
async def test_random_runs(dut):
    """Random code kinds, lengths, settings, SNR down to -5 dB, carrier and invalid beats."""
    bench = await new_bench(dut, seed=13)
    rng = np.random.default_rng(2026)
    for trial in range(40):
        kind = rng.choice(["mseq", "gold", "binary", "ternary"])
        if kind == "mseq":
            length = int(rng.choice([15, 31, 63, 127, 255]))
            code = mseq_code(length)
        elif kind == "gold":
            code = codes.gold_slot(7, *codes.GOLD7_TAPS, seed_a=int(rng.integers(1, 128)),
                                   seed_b=int(rng.integers(1, 128))).chips(127)
        else:
            length = int(rng.integers(15, 260))
            weights = [0.5, 0.0, 0.5] if kind == "binary" else [0.35, 0.3, 0.35]
            code = rng.choice([-1, 0, 1], size=length, p=weights)
        settings = model.AcqSettings(
            segments=int(rng.integers(0, 16)), detect=int(rng.integers(0x200, 0x800)),
            bit=int(rng.integers(0, 0x10000)), lock_count=int(rng.integers(0, 5)),
            loss_count=int(rng.integers(0, 4)), noise_shift=int(rng.integers(0, 16)))
        amplitude = int(rng.integers(20, 120))
        snr_db = float(rng.uniform(-5.0, 15.0))
        sigma = amplitude / 10 ** (snr_db / 20)
        phase = int(rng.integers(0, 2 * len(code)))
        dwells = int(rng.integers(3, lock_dwells(len(code), settings) + 2))
        real, imag = signal_run(code, settings, phase, amplitude=amplitude, sigma=sigma,
                                seed=trial, carrier=float(rng.uniform(-2e-3, 2e-3)),
                                dwells=dwells)
        memory = kind in ("binary", "ternary")
        invalid = float(rng.choice([0.0, 0.1, 0.4]))
        expected = await search(bench, code, settings, real, imag, memory=memory, invalid=invalid)
        dut._log.info("trial %d: %s N=%d M=%d SNR %.1f dB, %d dwells, %s", trial, kind, len(code),
                      settings.segments_used, snr_db, len(expected.dwells),
                      f"lock at {expected.phase} (true {phase})" if expected.locked else "no lock")


# Tracking with a pattern
BURST = 3


def pattern_loss(misses, settings, pattern, burst):
    """Run count after each decided period and the index of the losing one, by the rules of
    tracking with a pattern. Without one every miss counts. With one, a run of up to P_S + 1
    misses adds nothing, and a longer run counts whole, from its first period on."""
    counts = []
    run = count = 0
    for index, missed in enumerate(misses):
        reached = False
        if missed:
            run += 1
            if not pattern:
                count += 1
                reached = count >= settings.loss_used
            elif run > burst + 1:
                count = min(run, 255)
                reached = run >= settings.loss_used
        else:
            run = count = 0
        if reached:
            counts.append(0)
            return counts, index
        counts.append(count)
    return counts, None


async def pattern_prompts(bench, code, settings, phase, misses, pattern, burst=BURST):
    """Lock, commit the pattern, then send one prompt per entry of misses and check decisions,
    run counts, verdicts and the loss against pattern_loss. Returns the losing index."""
    length = len(code)
    real, imag = signal_run(code, settings, phase, amplitude=70, sigma=20, seed=phase)
    expected = await search(bench, code, settings, real, imag)
    check_locked_near(expected, phase, length)
    threshold = settings.bit * expected.noise * length // (
        model.SEGMENT_CHIPS * settings.segments_used << 16)
    powers = [max(0, threshold) if missed else threshold + 1 for missed in misses]
    for power, missed in zip(powers, misses):
        assert model.period_misses(power, expected.noise, length, settings) == bool(missed)
    bench.set_pattern(pattern, burst, length)
    await bench.step(beat=False)
    bench.decisions, bench.decision_periods, bench.decision_counts = [], [], []
    bench.verdicts = []
    falls_before = len(bench.lock_falls)
    first = len(bench.prompt_cycles)
    first_period = 250
    await bench.send_prompts(powers, spacing=9, captures=[1] * len(powers),
                             first_period=first_period)
    cycles = bench.prompt_cycles[first:]
    counts, lost_at = pattern_loss(misses, settings, pattern, burst)
    tested = len(misses) if lost_at is None else lost_at + 1

    wanted = [(1, int(missed), (first_period + index) & 0xFF)
              for index, missed in enumerate(misses[:tested])]
    seen = [(tag, missed, period)
            for (_, tag, missed), period in zip(bench.decisions, bench.decision_periods)]
    assert seen == wanted, f"decisions {seen}, expected {wanted}"
    assert bench.decision_counts == counts, f"run counts {bench.decision_counts}, expected {counts}"

    wanted = [(cycle + DECISION_LATENCY, (first_period + index) & 0xFF,
               int(bool(missed) and index < tested))
              for index, (cycle, missed) in enumerate(zip(cycles, misses))]
    assert bench.verdicts == wanted, f"verdicts {bench.verdicts}, expected {wanted}"

    falls = bench.lock_falls[falls_before:]
    if lost_at is None:
        assert not falls, "lock lost with no loss by the rules"
        assert bench.status()["state"] == model.STATE_LOCKED
    else:
        assert len(falls) == 1, "lock did not fall once"
        assert cycles[lost_at] < falls[0] <= cycles[lost_at] + LOSS_LATENCY_MAX, (
            f"lock fell {falls[0] - cycles[lost_at]} cycles after the losing prompt")
    bench.set_pattern(0, 1, length)
    return lost_at


@cocotb.test()
async def test_pattern_miss_runs(dut):
    """P_S = 3: with a pattern, runs of P_S and P_S + 1 misses leave the loss count at 0 and
    keep lock, and a run of P_S + 2 counts whole from its first period. Without a pattern the
    same periods lose lock as in release 1.0."""
    bench = await new_bench(dut, seed=30)
    length = 127
    code = mseq_code(length)
    runs = [0, 1, 1, 1, 0, 1, 1, 1, 1, 0, 0, 1, 1, 1, 1, 1, 0, 1]
    longer = [0, 1, 1, 1, 0, 1, 1, 1, 1, 0] + [1] * 8 + [0]

    settings = model.AcqSettings(loss_count=3)
    assert await pattern_prompts(bench, code, settings, 90, runs, 1) == 15
    assert await pattern_prompts(bench, code, settings, 91, runs, 0) == 3

    settings = model.AcqSettings(loss_count=7)
    assert await pattern_prompts(bench, code, settings, 92, longer, 1) == 16
    assert await pattern_prompts(bench, code, settings, 93, runs[:11], 1) is None

    settings = model.AcqSettings(loss_count=5)
    assert await pattern_prompts(bench, code, settings, 94, runs, 0) == 15

    # P_S = 1 with a loss count of 1: runs of one and two misses are set aside, three lose lock
    settings = model.AcqSettings(loss_count=1)
    assert await pattern_prompts(bench, code, settings, 95, [1, 0, 1, 1, 0, 1, 1, 1], 1,
                                 burst=1) == 7


def acquire_with_pattern(samples, code, settings, burst_chips=None):
    """The model's search with the rule for missed verification dwells under a pattern.

    With burst_chips (P_S x N) given, a verification dwell that misses keeps the held phase and
    the run count while it starts less than P_S x N + N + 31M slots after the first missed
    dwell of its run, and a later miss of the run returns to the search as before.
    """
    real, imag = (np.asarray(rail, dtype=np.int64) for rail in samples)
    code = np.asarray(code, dtype=np.int64)
    length = code.size
    segments = settings.segments_used
    result = model.AcqResult()
    noise = held_lane = run_start = None
    kind = "search"
    run_count = first_slot = replica_start = index = 0
    first_slot = model.FIRST_SLOT
    while model.dwell_last_sample(index, settings) < real.size:
        energy = model.dwell_energy(real, imag, code, first_slot, replica_start, segments)
        mean = sum(energy) >> 5
        noise_before = noise
        detected = None
        if index == 0:
            noise = mean << model.NOISE_FRACTION
            next_kind = "search"
        elif kind == "search":
            hits = [lane for lane in range(model.LANES) if energy[lane] << 16 > settings.detect * noise]
            if hits:
                detected = held_lane = max(hits, key=lambda lane: (energy[lane], -lane))
                run_count = 1
            noise = noise + (((mean << model.NOISE_FRACTION) - noise) >> settings.noise_shift)
            next_kind = "verify" if hits else "search"
            run_start = None
        elif energy[held_lane] << 16 > settings.detect * noise:
            detected = held_lane
            run_count += 1
            next_kind = "verify"
            run_start = None
        else:
            span = 0 if run_start is None else (index - run_start) * settings.dwell_slots
            limit = None if burst_chips is None else burst_chips + length + settings.active_slots
            if limit is not None and span < limit:
                run_start = index if run_start is None else run_start
                next_kind = "verify"
            else:
                run_count = 0
                run_start = None
                next_kind = "search"
        result.dwells.append(model.Dwell(index, kind, first_slot, replica_start, energy, mean,
                                         noise_before, noise, detected, run_count))
        if detected is not None and run_count >= settings.lock_used:
            result.locked = True
            result.lock_dwell = index
            result.held_lane = held_lane
            result.phase = (2 * first_slot + held_lane - 2 * replica_start) % (2 * length)
            break
        replica_start = (replica_start + settings.active_slots + model.replica_gap(next_kind)) % length
        first_slot += settings.dwell_slots
        kind = next_kind
        index += 1
    result.noise = noise
    return result


@cocotb.test()
async def test_pattern_verification(dut):
    """The signal leaves for three or five verification dwells after the detecting one and
    comes back. Under a pattern of P_S = 1 (a span of 316 slots at N = 127, M = 2) three missed
    dwells keep the held phase and the search locks on it, while the fifth missed dwell, 376
    slots after the first, returns to the search. Without a pattern the first miss does."""
    bench = await new_bench(dut, seed=31)
    settings = model.AcqSettings(segments=2)
    length = 127
    code = mseq_code(length)
    phase = first_search_phase(length, 9)
    rng = np.random.default_rng(31)
    outcomes = []
    for away, burst in ((3, 1), (5, 1), (3, None)):
        dwells = 2 + away + settings.lock_used + 2
        real, imag = signal_run(code, settings, phase, amplitude=80, sigma=20, dwells=dwells,
                                seed=away)
        gone = model.dwell_last_sample(1, settings) + 1
        back = model.dwell_first_slot(2 + away, settings) * 2
        noise_real, noise_imag = code_signal(np.zeros(length, dtype=int), back - gone, 0, 0, 20, rng)
        real[gone:back] = noise_real
        imag[gone:back] = noise_imag

        bench.set_pattern(int(burst is not None), burst or 1, length)
        bench.configure(code, settings)
        bench.clear_records()
        bench.enable = 1
        bench.queue_run(real, imag)
        await bench.run_beats()
        expected = acquire_with_pattern((real, imag), code, settings,
                                        None if burst is None else burst * length)
        compare_dwells(bench, expected)
        assert expected.dwells[1].detected_lane in (9, 10)
        kinds = [dwell.kind for dwell in expected.dwells[2:2 + away + 1]]
        outcomes.append((expected.locked, kinds))
        assert bool(bench.lock_rises) == expected.locked, "lock differs from the reference"
        if expected.locked:
            assert bench.status()["phase"] == expected.phase
        bench.enable = 0
        await bench.step(beat=False)
        bench.set_pattern(0, 1, length)

    held, lost, plain = outcomes
    assert held == (True, ["verify"] * 4), f"three missed dwells under a pattern: {held}"
    assert lost[1][:5] == ["verify"] * 5 and lost[1][5] == "search", f"five missed dwells: {lost}"
    assert plain[1] == ["verify", "search", "search", "search"], f"no pattern: {plain}"
