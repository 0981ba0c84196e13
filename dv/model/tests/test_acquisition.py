import numpy as np
import pytest

from tbs_model.acquisition import (FIRST_SLOT, GAP_SLOTS, LANES, SEGMENT_CHIPS, STATE_SEARCH, STATE_VERIFY,
                                   AcqSettings, acquire, alignment, allowed_dwells, dwell_energy,
                                   dwell_first_slot, dwell_last_sample, ingress_chips, loss_period)
from tbs_model.channel import Channel, Path, converter_words, pack_words
from tbs_model.codes import mseq


def circular_error(phase, true_phase, length):
    return (phase - true_phase + length) % (2 * length) - length


def periodic_signal(code, segments, amplitude=30.0, extra_dwells=2):
    """Noiseless ingress chips with code chip 0 on sample 0, long enough for the allowed dwells."""
    settings = AcqSettings(segments=segments)
    length = code.size
    samples = dwell_last_sample(allowed_dwells(length, settings) + extra_dwells, settings) + 1 + 2 * length
    beats = -(-samples // 4)
    return ingress_chips(converter_words(code, Channel(paths=[Path(0.0, amplitude)]), beats))


def reference_energy(x, code, first_slot, replica_start, segments):
    """Segment sums written straight from the formula, one lane at a time."""
    energy = []
    for lane in range(LANES):
        total = 0
        for segment in range(segments):
            s_i = s_q = 0
            for k in range(SEGMENT_CHIPS * segment, SEGMENT_CHIPS * segment + SEGMENT_CHIPS):
                chip = int(code[(replica_start + k) % code.size])
                sample = x[2 * (first_slot + k) + lane]
                s_i += int(sample.real) * chip
                s_q += int(sample.imag) * chip
            total += s_i * s_i + s_q * s_q
        energy.append(total)
    return energy


# Settings and registers
def test_reset_values():
    settings = AcqSettings.from_registers({})
    assert settings == AcqSettings()
    assert settings.registers() == {"ACQ_CONTROL": 4, "ACQ_DETECT": 0x400, "ACQ_BIT": 0x200,
                                    "ACQ_COUNTS": 0x00040303}


def test_register_fields():
    settings = AcqSettings.from_registers({"ACQ_CONTROL": 0xFFFFFFF0, "ACQ_DETECT": 0x12345678,
                                           "ACQ_BIT": 0xABCD0123, "ACQ_COUNTS": 0xFFF50007})
    assert settings.segments == 0 and settings.segments_used == 1
    assert settings.detect == 0x5678 and settings.bit == 0x0123
    assert settings.lock_count == 7 and settings.loss_count == 0 and settings.loss_used == 1
    assert settings.noise_shift == 5
    assert AcqSettings(lock_count=0).lock_used == 1


def test_dwell_schedule():
    settings = AcqSettings(segments=15)
    assert dwell_first_slot(0, settings) == FIRST_SLOT
    assert dwell_first_slot(3, settings) == FIRST_SLOT + 3 * (31 * 15 + GAP_SLOTS)
    assert dwell_last_sample(0, settings) == 2 * (FIRST_SLOT + 31 * 15 - 1) + 31
    assert allowed_dwells(255, AcqSettings(lock_count=3)) == 2 * 16 + 2 * 3 + 1
    assert allowed_dwells(15, AcqSettings(lock_count=0)) == 2 * 1 + 2 + 1


# Ingress chips
def test_ingress_chips():
    samples = np.array([-128 + 127j, 3 - 1j, 0, 127 - 128j])
    chips = ingress_chips(pack_words(samples), dc=(5, -6))
    assert list(chips.real) == [-511, 7, -5, 503]
    assert list(chips.imag) == [511, 2, 6, -506]


# Hand-worked dwells
def test_single_sample_reaches_three_lanes():
    code = mseq(4)
    x = np.zeros(2000, dtype=complex)
    x[2 * FIRST_SLOT + 5] = 3 + 4j
    result = acquire(x, code, AcqSettings(segments=1), max_dwells=1)
    dwell = result.dwells[0]
    assert dwell.kind == "search" and dwell.first_slot == FIRST_SLOT and dwell.replica_start == 0
    assert dwell.energy == [0, 25, 0, 25, 0, 25] + [0] * 26
    assert dwell.mean == 75 >> 5
    assert dwell.noise_before is None and dwell.noise_after == 2 << 8
    assert dwell.detected_lane is None and not result.locked


def test_noise_update_and_tie():
    code = mseq(4)
    settings = AcqSettings(segments=1, lock_count=2)
    x = np.zeros(2000, dtype=complex)
    x[2 * dwell_first_slot(0, settings) + 5] = 3 + 4j
    x[2 * dwell_first_slot(2, settings) + 7] = 3 + 4j
    result = acquire(x, code, settings, max_dwells=4)
    first, second, third, fourth = result.dwells

    # Dwell 1 is silent, so Z decays by a sixteenth
    assert second.kind == "search" and second.mean == 0 and second.detected_lane is None
    assert second.noise_before == 512 and second.noise_after == 512 + ((0 - 512) >> 4) == 480

    # Four lanes of 25 beat 1024 * 480 / 65536 and the lowest lane wins the tie
    assert third.energy[1] == third.energy[3] == third.energy[5] == third.energy[7] == 25
    assert third.detected_lane == 1 and third.run_count == 1
    assert third.noise_after == 480 + (((100 >> 5) << 8) - 480 >> 4)

    # Verification on lane 1 finds nothing and Z holds
    assert fourth.kind == "verify" and fourth.detected_lane is None and fourth.run_count == 0
    assert fourth.noise_after == fourth.noise_before == third.noise_after
    assert result.state == STATE_SEARCH and not result.locked


def test_detect_threshold_is_strict():
    code = mseq(4)
    settings = AcqSettings(segments=1, detect=0x2000, lock_count=1, noise_shift=0)
    x = np.zeros(4000, dtype=complex)
    x[2 * dwell_first_slot(0, settings)] = 32
    x[2 * dwell_first_slot(1, settings)] = 32
    x[2 * dwell_first_slot(2, settings)] = 32 + 1j
    result = acquire(x, code, settings, max_dwells=3)

    # Lane 0 alone carries 1024 and the mean is 32, so Z = 8192 and 1024 * 2^16 equals 32.0 * Z
    assert result.dwells[0].noise_after == 32 << 8
    assert result.dwells[1].energy == [1024] + [0] * 31 and result.dwells[1].detected_lane is None
    assert result.dwells[2].noise_before == 32 << 8
    assert result.dwells[2].energy[0] == 1025 and result.dwells[2].detected_lane == 0
    assert result.locked and result.lock_dwell == 2


@pytest.mark.parametrize("segments", [1, 3])
def test_energy_matches_formula(segments):
    rng = np.random.default_rng(7)
    code = mseq(5)
    x = rng.integers(-511, 512, 3000) + 1j * rng.integers(-511, 512, 3000)
    for first_slot, replica_start in [(32, 0), (200, 29), (517, 13)]:
        fast = dwell_energy(x.real.astype(np.int64), x.imag.astype(np.int64), code, first_slot, replica_start,
                            segments)
        assert fast == reference_energy(x, code, first_slot, replica_start, segments)


def test_full_scale_energy_is_exact():
    code = mseq(8)
    x = np.full(4000, 511 - 511j)
    energy = dwell_energy(x.real.astype(np.int64), x.imag.astype(np.int64), np.ones(255, dtype=np.int64),
                          32, 0, 15)
    assert energy[0] == 15 * 2 * (31 * 511) ** 2
    assert energy[0] < 2 ** 33 and isinstance(energy[0], int)
    assert code.size == 255


# Noiseless lock at every phase
@pytest.mark.parametrize("degree, segments", [(5, 1), (5, 15), (8, 4), (7, 15)])
def test_noiseless_lock_every_phase(degree, segments):
    code = mseq(degree)
    length = code.size
    settings = AcqSettings(segments=segments)
    base = periodic_signal(code, segments)
    lanes = set()
    for true_phase in range(2 * length):
        # The signal repeats every 2N samples, so a roll moves code chip 0 to sample true_phase
        result = acquire(np.roll(base, true_phase), code, settings)
        assert result.locked, true_phase
        assert result.lock_dwell < allowed_dwells(length, settings), true_phase
        assert abs(circular_error(result.phase, true_phase, length)) <= 1, (true_phase, result.phase)
        lock = result.dwells[-1]
        assert result.phase == lock.phase(result.held_lane, length)
        assert [dwell.kind for dwell in result.dwells[-settings.lock_count + 1:]] == \
            ["verify"] * (settings.lock_count - 1)
        lanes.add(result.held_lane)
    assert lanes == set(range(LANES))


def test_lock_across_period_wrap():
    code = mseq(8)
    length = code.size
    settings = AcqSettings()
    base = periodic_signal(code, 4)
    for true_phase in [2 * length - 2, 2 * length - 1, 0, 1]:
        result = acquire(np.roll(base, true_phase), code, settings)
        assert result.locked and abs(circular_error(result.phase, true_phase, length)) <= 1


def test_search_sweeps_32_half_chips():
    code = mseq(8)
    settings = AcqSettings(segments=2)
    result = acquire(np.zeros(40000, dtype=complex), code, settings, max_dwells=20)
    phases = [dwell.phase(0, code.size) for dwell in result.dwells]
    assert all((later - earlier) % (2 * code.size) == 32 for earlier, later in zip(phases, phases[1:]))
    assert all(dwell.kind == "search" and dwell.detected_lane is None for dwell in result.dwells)
    assert [dwell.first_slot for dwell in result.dwells] == [dwell_first_slot(d, settings) for d in range(20)]


@pytest.mark.parametrize("segments", [1, 15])
def test_segment_extremes(segments):
    code = mseq(8)
    length = code.size
    settings = AcqSettings(segments=segments, lock_count=4)
    base = periodic_signal(code, segments)
    for true_phase in [0, 77, 300, 509]:
        result = acquire(np.roll(base, true_phase), code, settings)
        assert result.locked and abs(circular_error(result.phase, true_phase, length)) <= 1
        assert result.dwells[-1].run_count == 4
        for dwell in result.dwells:
            assert dwell.first_slot == FIRST_SLOT + dwell.index * (31 * segments + GAP_SLOTS)


# Verification
def test_verification_miss_returns_to_search():
    rng = np.random.default_rng(11)
    code = mseq(8)
    length = code.size
    settings = AcqSettings()
    signal = np.roll(periodic_signal(code, 4), 100)
    noise = np.rint(rng.normal(0, 20, signal.size)) + 1j * np.rint(rng.normal(0, 20, signal.size))
    clean = acquire(signal + noise, code, settings)
    detecting = next(dwell for dwell in clean.dwells if dwell.detected_lane is not None)

    # Remove the signal from the dwell after the first detection on
    cut = 2 * detecting.first_slot + 2 * settings.dwell_slots
    x = signal + noise
    x[cut:] = noise[cut:]
    result = acquire(x, code, settings, max_dwells=detecting.index + 3)
    held, missed, after = result.dwells[detecting.index:detecting.index + 3]
    assert held.detected_lane == detecting.detected_lane and held.run_count == 1
    assert missed.kind == "verify" and missed.detected_lane is None and missed.run_count == 0
    assert missed.noise_after == missed.noise_before
    assert missed.phase(0, length) == held.phase(0, length)
    assert after.kind == "search"
    assert (after.phase(0, length) - held.phase(0, length)) % (2 * length) == 32
    assert not result.locked


def test_verify_state_while_counting():
    code = mseq(8)
    settings = AcqSettings(lock_count=5)
    x = np.roll(periodic_signal(code, 4), 40)
    locked = acquire(x, code, settings)
    first = next(dwell.index for dwell in locked.dwells if dwell.detected_lane is not None)
    partial = acquire(x, code, settings, max_dwells=first + 2)
    assert partial.state == STATE_VERIFY and partial.run_count == 2 and not partial.locked


def test_lock_count_one_locks_in_search():
    code = mseq(8)
    x = np.roll(periodic_signal(code, 4), 222)
    result = acquire(x, code, AcqSettings(lock_count=0))
    assert result.locked and result.dwells[-1].kind == "search"
    assert abs(circular_error(result.phase, 222, 255)) <= 1


def test_samples_run_out():
    code = mseq(6)
    settings = AcqSettings()
    result = acquire(np.zeros(dwell_last_sample(2, settings) + 1, dtype=complex), code, settings)
    assert len(result.dwells) == 3 and not result.locked
    result = acquire(np.zeros(dwell_last_sample(2, settings), dtype=complex), code, settings)
    assert len(result.dwells) == 2


# Loss count
def test_loss_count():
    settings = AcqSettings(segments=1, bit=0x100, loss_count=3)
    noise = 31 << 8

    # Q * 31 * 2^16 <= 256 * 31 * 256 * N is Q <= N
    powers = [300, 255, 255, 256, 0, 0, 0, 0]
    assert loss_period(powers, noise, 255, settings) == 6
    assert loss_period(powers[:6], noise, 255, settings) is None
    assert loss_period(powers, noise, 255, AcqSettings(segments=1, bit=0x100, loss_count=0)) == 1
    assert loss_period([256] * 50, noise, 255, settings) is None


def test_loss_threshold_wide_values():
    settings = AcqSettings(segments=15, bit=0xFFFF, loss_count=1)
    noise = (1 << 42) - 1
    limit = (0xFFFF * noise * 1024) // (31 * 15 << 16)
    powers = np.array([limit + 1, limit], dtype=np.int64)
    assert loss_period(powers, noise, 1024, settings) == 1
    assert loss_period(powers[:1], noise, 1024, settings) is None


# Alignment
@pytest.mark.parametrize("phase, length, expected", [
    (0, 255, (0, 0)), (1, 255, (1, 0)), (2, 255, (0, 254)), (509, 255, (1, 1)), (100, 15, (0, 10)),
    (29, 15, (1, 1)), (2047, 1024, (1, 1))])
def test_alignment(phase, length, expected):
    assert alignment(phase, length) == expected


def test_alignment_numbers_the_code_chip():
    # Chip k of the resampler with bin (k + delta) mod N sits on code chip (k + delta) mod N
    length = 127
    for phase in range(2 * length):
        half, delta = alignment(phase, length)
        for chip in [0, 1, 64, 300]:
            instant = 2 * chip + half
            code_chip = ((instant - phase) // 2) % length
            assert (chip + delta) % length == code_chip


def test_run_probability_against_enumeration():
    from itertools import product

    from tbs_model.acquisition import run_probability
    for miss, run_length, periods in ((0.3, 2, 6), (0.5, 3, 8), (0.9, 4, 7), (0.1, 1, 5)):
        total = 0.0
        for pattern in product((0, 1), repeat=periods):
            text = "".join(map(str, pattern))
            if "1" * run_length in text:
                total += miss ** sum(pattern) * (1 - miss) ** (periods - sum(pattern))
        assert abs(run_probability(miss, run_length, periods) - total) < 1e-12
    assert run_probability(0.0, 3, 100) == 0.0
    assert run_probability(1.0, 3, 3) == 1.0
    assert run_probability(1.0, 3, 2) == 0.0


def test_miss_factor_is_the_threshold():
    from tbs_model.acquisition import miss_factor, period_misses
    noise = 123456 << 8
    for power in (1000, 54321, 10 ** 7, 3 * 123456 * 63):
        lowest = int(np.ceil(miss_factor(power, noise, 63, 4) * 256))
        assert period_misses(power, noise, 63, AcqSettings(segments=4, bit=lowest))
        assert not period_misses(power, noise, 63, AcqSettings(segments=4, bit=lowest - 1))
