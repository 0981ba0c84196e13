import math

import numpy as np
import pytest

from tbs_model.loops import (CORDIC_ANGLES, STAGE_FLL, STAGE_LOCKED, STAGE_PULL, TrackingLoops, TrackSettings,
                             cordic, fingers, normalize, wrap)

CORDIC_GAIN = math.prod(math.sqrt(1 + 4.0 ** -i) for i in range(16))
TURN = 65536


def polar(radius, turns):
    return complex(round(radius * math.cos(2 * math.pi * turns)), round(radius * math.sin(2 * math.pi * turns)))


def angle_error(measured, x, y):
    return (measured - math.atan2(y, x) * TURN / (2 * math.pi) + TURN / 2) % TURN - TURN / 2


# CORDIC

def test_angle_table():
    assert CORDIC_ANGLES == [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0]


def test_cordic_against_atan2_and_hypot():
    rng = np.random.default_rng(7)
    for _ in range(5000):
        x, y = (int(v) for v in rng.integers(-16384, 16384, size=2))
        if math.hypot(x, y) < 2048:
            continue
        angle, magnitude = cordic(x, y)
        assert -32768 <= angle <= 32767
        assert abs(angle_error(angle, x, y)) <= 4
        assert magnitude == pytest.approx(math.hypot(x, y) * CORDIC_GAIN, rel=5e-4)


def test_cordic_axes_and_diagonals():
    assert cordic(16383, 0) == (0, 26979)
    assert cordic(0, 16383)[0] == 16384
    assert cordic(-16384, 0)[0] == -32768
    assert cordic(1000, 1000)[0] == 8192
    assert cordic(-1000, -1000)[0] == -24576


def test_cordic_unit_vector_by_hand():
    # X = 16, Y = 0 takes the Y >= 0 branch first, returns to Y = 0 at i = 4 and then adds
    # every remaining angle, so the bias of the tie rule shows as 806 units
    assert cordic(1, 0) == (806, 1)
    assert cordic(-1, 0) == (wrap(32768 + 806, 16), 1)


def test_cordic_zero_vector():
    assert cordic(0, 0) == (sum(CORDIC_ANGLES), 0)


def test_cordic_half_turn_symmetry():
    rng = np.random.default_rng(3)
    for _ in range(500):
        x = int(rng.integers(1, 16384))
        y = int(rng.integers(-16383, 16384))
        angle, magnitude = cordic(x, y)
        assert cordic(-x, -y) == (wrap(angle + 32768, 16), magnitude)


# Shift rule

@pytest.mark.parametrize("value, shift", [
    (16383, 0), (-16384, 0), (16384, 1), (-16385, 1), (32767, 1), (32768, 2),
    ((1 << 27) - 1, 13), (-(1 << 27), 13), (-(1 << 27) - 1, 14), (0, 0)])
def test_shift_of_one_rail(value, shift):
    assert normalize([complex(value, 0)])[0] == shift
    assert normalize([complex(0, value)])[0] == shift


def test_shift_is_shared_and_floors():
    shift, shifted = normalize([complex(40000, 3), complex(-5, -70000), complex(0, 0)])
    assert shift == 3
    assert shifted == [complex(5000, 0), complex(-1, -8750), complex(0, 0)]


# Fingers

def test_fingers_by_hand():
    ontime = [1 + 2j, 3, -1j]
    midchip = [5, 1 + 1j, -2]
    prompt, early, late = fingers(ontime, midchip, 7 - 7j, [1, -1, 1])
    assert prompt == complex(1 - 3, 2 - 1)
    assert early == (7 - 7j) - 5 + (1 + 1j)
    assert late == 5 - (1 + 1j) - 2


def test_fingers_against_correlation():
    rng = np.random.default_rng(11)
    length = 255
    code = rng.choice([-1, 1], size=length)
    ontime = rng.integers(-511, 512, length) + 1j * rng.integers(-511, 512, length)
    midchip = rng.integers(-511, 512, length) + 1j * rng.integers(-511, 512, length)
    previous = complex(511, -511)
    prompt, early, late = fingers(ontime, midchip, previous, code)
    assert prompt == np.sum(ontime * code)
    assert late == np.sum(midchip * code)
    assert early == np.sum(np.roll(midchip, 1) * code) - midchip[-1] * code[0] + previous * code[0]


# Settings

def test_settings_reset_values():
    # TRACK_CONTROL resets with the FLL off, unlike the constructor's default
    assert TrackSettings.from_registers({}) == TrackSettings(
        log2_periods=1, fll_enable=1, pll_proportional=1, pll_integral=14, dll_proportional=1, dll_integral=13,
        fll_shift=1)
    settings = TrackSettings(log2_periods=5, fll_enable=0, pll_proportional=3, pll_integral=9,
                             dll_proportional=4, dll_integral=11, fll_shift=2, carrier_threshold=0x123,
                             code_threshold=0x4567)
    assert TrackSettings.from_registers(settings.registers()) == settings


# Loop filters, wraps and saturation

def loops_without_fll(**changes):
    fields = dict(log2_periods=0, fll_enable=0, pll_proportional=0, pll_integral=0, dll_proportional=0,
                  dll_integral=0)
    fields.update(changes)
    return TrackingLoops(TrackSettings(**fields), 255)


def update_of(events):
    found = [e for e in events if 'dp' in e]
    assert len(found) <= 1
    return found[0] if found else None


def test_pll_and_dll_filters():
    loops = loops_without_fll(pll_proportional=6, pll_integral=12, dll_proportional=5, dll_integral=10)
    prompt = polar(12000, 0.1)
    event = update_of(loops.period(prompt, 6000, 9000))
    dp, dd = event['dp'], event['dd']
    assert dp == cordic(prompt.real, prompt.imag)[0]
    magnitudes = [cordic(v, 0)[1] for v in (6000, 9000)]
    assert dd == ((magnitudes[1] - magnitudes[0]) << 14) >> (cordic(prompt.real, prompt.imag)[1].bit_length() - 1)
    assert event['derotator'] == ((dp << 16) >> 12, (dp << 16) >> 6)
    assert event['resampler'] == ((dd << 16) >> 10, (dd << 16) >> 5)
    second = update_of(loops.period(prompt, 6000, 9000))
    assert second['derotator'][0] == 2 * ((dp << 16) >> 12)
    assert second['resampler'][0] == 2 * ((dd << 16) >> 10)


def test_dll_sign_and_saturation():
    loops = loops_without_fll()
    assert update_of(loops.period(1, 0, 16383))['dd'] == 32767
    assert update_of(loops.period(1, 16383, 0))['dd'] == -32768
    assert update_of(loops.period(0, 100, 16383))['dd'] == 0


def test_frequency_and_rate_wrap():
    loops = loops_without_fll()
    loops.freq = (1 << 31) - 1
    loops.rate = -(1 << 31)
    event = update_of(loops.period(polar(10000, 0.25), 16383, 0))
    dp, dd = event['dp'], event['dd']
    assert dp > 0 and dd < 0
    assert event['derotator'][0] == (1 << 31) - 1 + (dp << 16) - (1 << 32)
    assert event['resampler'][0] == -(1 << 31) + (dd << 16) + (1 << 32)


def test_fll_difference_wraps():
    loops = TrackingLoops(TrackSettings(fll_enable=1, fll_shift=0), 255)
    assert loops.period(polar(15000, 0.46), 0, 0) == [{'prompt_power': int(abs(polar(15000, 0.46)) ** 2 + 0.5)}]
    events = loops.period(polar(15000, -0.46), 0, 0)
    fll = [e for e in events if 'df' in e][0]
    first = cordic(*(lambda v: (v.real, v.imag))(polar(15000, 0.46)))[0]
    second = cordic(*(lambda v: (v.real, v.imag))(polar(15000, -0.46)))[0]
    assert fll['df'] == wrap(second - first, 16)
    assert abs(fll['df'] - 0.08 * TURN) <= 8
    log2_bins = 9
    assert fll['derotator'] == ((fll['df'] << 16) >> log2_bins, 0)


def test_prompt_power_every_period():
    loops = TrackingLoops(TrackSettings(log2_periods=3), 1023)
    for n in range(20):
        prompt = complex(n * 1000 - 7, -3 * n)
        events = loops.period(prompt, 0, 0)
        assert events[0] == {'prompt_power': int(prompt.real) ** 2 + int(prompt.imag) ** 2}


def test_log2_periods_above_seven():
    loops = TrackingLoops(TrackSettings(log2_periods=12, fll_enable=0), 63)
    updates = [n for n in range(300) if update_of(loops.period(polar(9000, 0.01), 100, 100))]
    assert updates == [127, 255]


# Stage machine and lock counts

def periods_until_update(loops, prompt):
    for n in range(1000):
        events = loops.period(prompt, 5000, 5000)
        if update_of(events):
            return n, events
    raise AssertionError("no update")


def test_fll_stage_then_update_blocks():
    settings = TrackSettings(log2_periods=2, fll_enable=1, carrier_threshold=0x200)
    loops = TrackingLoops(settings, 255)
    assert loops.stage == STAGE_FLL
    turns = [0.0, 0.2, 0.205, 0.21, 0.215, 0.4, 0.405, 0.41, 0.415, 0.42]
    stage_changes = []
    for n, turn in enumerate(turns):
        events = loops.period(polar(12000, turn), 4000, 4000)
        assert not update_of(events)
        has_df = any('df' in e for e in events)
        assert has_df == (n > 0)
        stage_changes += [(n, e['stage']) for e in events if 'stage' in e]
    assert stage_changes == [(9, STAGE_PULL)]
    assert loops.stage == STAGE_PULL

    # The first update block is the four periods after the FLL stage
    count, events = periods_until_update(loops, polar(12000, 0.43))
    assert count == 3
    assert not any('df' in e for e in events)


def test_fll_off_starts_with_updates():
    loops = TrackingLoops(TrackSettings(log2_periods=1, fll_enable=0), 255)
    assert loops.stage == STAGE_PULL
    assert not update_of(loops.period(polar(9000, 0), 1000, 1000))
    assert update_of(loops.period(polar(9000, 0), 1000, 1000))


def test_lock_counts_and_stage():
    settings = TrackSettings(log2_periods=0, fll_enable=0, carrier_threshold=0x200, code_threshold=0x800,
                             pll_proportional=31, pll_integral=31, dll_proportional=31, dll_integral=31)
    loops = TrackingLoops(settings, 255)
    good = (polar(12000, 0.001), 5000, 5000)
    bad_carrier = (polar(12000, 0.1), 5000, 5000)
    bad_code = (polar(12000, 0.001), 2000, 9000)

    def feed(vectors):
        events = loops.period(*vectors)
        return {k: v for e in events for k, v in e.items() if k in ('stage', 'carrier_lock', 'code_lock')}

    assert [feed(good) for _ in range(3)] == [{}, {}, {}]
    assert feed(good) == {'carrier_lock': True, 'code_lock': True, 'stage': STAGE_LOCKED}

    # Three misses, a hit, then four misses
    assert [feed(bad_carrier) for _ in range(3)] == [{}, {}, {}]
    assert feed(good) == {}
    assert [feed(bad_carrier) for _ in range(3)] == [{}, {}, {}]
    assert feed(bad_carrier) == {'carrier_lock': False, 'stage': STAGE_PULL}
    assert loops.code_lock and not loops.carrier_lock

    assert [feed(bad_code) for _ in range(3)] == [{}, {}, {}]
    assert feed(bad_code) == {'carrier_lock': True, 'code_lock': False}
    assert [feed(good) for _ in range(4)] == [{}, {}, {}, {'code_lock': True, 'stage': STAGE_LOCKED}]


def test_threshold_is_inclusive():
    settings = TrackSettings(log2_periods=0, fll_enable=0, carrier_threshold=8192, code_threshold=0,
                             pll_proportional=31, pll_integral=31, dll_proportional=31, dll_integral=31)
    loops = TrackingLoops(settings, 255)
    for _ in range(4):
        event = update_of(loops.period(complex(1000, 1000), 3000, 3000))
        assert event['dp'] == 8192 and event['dd'] == 0
    assert loops.carrier_lock and loops.code_lock


def test_start_clears_state():
    loops = loops_without_fll()
    loops.period(polar(9000, 0.2), 100, 9000)
    assert loops.freq != 0 and loops.rate != 0
    assert loops.start() == [{'derotator': (0, 0), 'resampler': (0, 0), 'stage': STAGE_PULL}]
    assert (loops.freq, loops.rate, loops.carrier_lock, loops.code_lock) == (0, 0, False, False)


# Closed loop on an ideal phase model

def test_fll_and_pll_remove_a_carrier_offset():
    length = 255
    offset = 250e3 / 1.44e9 * 2 ** 32
    settings = TrackSettings(fll_shift=1, pll_proportional=1, pll_integral=15)
    loops = TrackingLoops(settings, length)
    phase = 0.0
    freq = 0
    for _ in range(400):
        # Residual phase at the period's middle, in turns
        phase += (offset - freq) * 2 * length / 2 ** 32
        prompt = polar(10000, phase)
        for event in loops.period(prompt, 4000, 4000):
            if 'derotator' in event:
                freq, correction = event['derotator']
                phase -= correction / 2 ** 32
    assert loops.stage == STAGE_LOCKED
    assert abs(freq - offset) < 1e-3 * offset


def test_dll_follows_a_clock_offset():
    length = 255
    true_step = 2.0 * (1 + 40e-6)
    loops = TrackingLoops(TrackSettings(fll_enable=0, dll_proportional=2, dll_integral=14), length)
    error = -0.3
    rate = 0

    def finger(offset_chips):
        return round(12000 * max(0.0, 1 - abs(offset_chips)))

    for _ in range(600):
        # Instant error in samples, negative when the instants are early
        error += (2.0 + rate / 2 ** 32 - true_step) * length
        chips = error / 2
        for event in loops.period(finger(chips), finger(chips - 0.5), finger(chips + 0.5)):
            if 'resampler' in event:
                rate, correction = event['resampler']
                error += correction / 2 ** 32
    assert loops.code_lock
    assert abs(rate / 2 ** 32 - (true_step - 2.0)) < 0.02 * (true_step - 2.0)
    assert abs(error) < 0.02
