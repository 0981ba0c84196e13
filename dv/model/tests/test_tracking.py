import numpy as np

from tbs_model.channel import Channel, Path
from tbs_model.codes import mseq
from tbs_model.loops import TrackSettings
from tbs_model.core import accumulate
from tbs_model.tracking import (SIX_PATHS, ElasticBuffer, converter_stream, fit_cir, floor_removed_taps, half_chip_taps,
                                ideal_cir, peak_tap_share, period_at, plain_cir, processing_gain, run_tracking,
                                six_path_channel)

LOOPS = TrackSettings(log2_periods=1, fll_enable=1, fll_shift=1, pll_proportional=1, pll_integral=14,
                      dll_proportional=1, dll_integral=13)


def test_six_path_channel_meets_the_peak_share():
    assert peak_tap_share(SIX_PATHS, 255) >= 0.28


def test_fit_recovers_delay_and_gain():
    taps = (3000 - 1200j) * ideal_cir(SIX_PATHS, 255, 17.3)
    delay, gain, ratio, _ = fit_cir(taps, SIX_PATHS)
    assert abs(delay - 17.3) < 1e-6
    assert abs(gain - (3000 - 1200j)) < 1e-3
    assert ratio < 1e-12


def test_half_chip_ideal_and_fit():
    chip = ideal_cir(SIX_PATHS, 255, 17.3)
    half = ideal_cir(SIX_PATHS, 255, 17.3, step=0.5)
    assert half.size == 510 and np.allclose(half[0::2], chip)
    assert np.allclose(half[1::2], ideal_cir(SIX_PATHS, 255, 16.8))
    delay, gain, ratio, _ = fit_cir((700 + 90j) * half, SIX_PATHS, spacing=0.5)
    assert abs(delay - 17.3) < 1e-6 and abs(gain - (700 + 90j)) < 1e-3 and ratio < 1e-12

    # A stray half-chip tap counts against the peak as on the chip grid
    taps = 1000 * half
    taps[301] += np.max(np.abs(taps)) * 10 ** (-40 / 20)
    assert -41.0 < 10 * np.log10(fit_cir(taps, SIX_PATHS, spacing=0.5)[2]) < -39.0


def test_half_chip_taps_interleave_both_rails():
    code = mseq(5)
    rng = np.random.default_rng(4)
    chips = rng.integers(-300, 300, size=(4, 31 * 3))
    bins = accumulate(np.arange(31 * 3) % 31, *chips, 31)
    half = half_chip_taps(bins, code)
    assert np.array_equal(half[0::2], floor_removed_taps(bins, code))
    midchip = floor_removed_taps((bins[2], bins[3], bins[0], bins[1]), code)
    assert np.array_equal(half[1::2], midchip)


def test_fit_counts_a_stray_tap():
    taps = 1000 * ideal_cir(SIX_PATHS, 255, 40.0)
    peak = np.max(np.abs(taps))
    taps[200] += peak * 10 ** (-40 / 20)
    ratio = fit_cir(taps, SIX_PATHS)[2]
    assert -41.0 < 10 * np.log10(ratio) < -39.0


def test_processing_gain_of_white_noise():
    rng = np.random.default_rng(2)
    periods, length, amplitude, chip_noise = 64, 255, 50.0, 400.0
    paths = (Path(0.0, 1.0),)
    ideal = amplitude * ideal_cir(paths, length, 5.0)
    tap_sigma = np.sqrt(periods * length * chip_noise / 2)
    noise = tap_sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    plain = periods * plain_cir(ideal) + noise
    gain = processing_gain(plain, paths, periods, chip_noise, amplitude)
    assert abs(gain - 10 * np.log10(periods * length)) < 0.5


def test_closed_loop_run_under_drift():
    code = mseq(7)
    periods = 32
    channel = six_path_channel(clock_ppm=40.0, carrier_offset_hz=200e3)
    words, _ = converter_stream(code, channel, 4000 + (200 + periods) * code.size // 2)
    run = run_tracking(words, code, track=LOOPS, periods=periods)
    assert run.run_period is not None and run.loss_period is None
    assert run.captures and not run.captures[0].slips
    freq = 200e3 / 1.44e9 * 2 ** 32
    assert abs(run.periods[-1]['freq'] - freq) < 0.02 * freq
    assert abs(run.periods[-1]['rate'] - 80e-6 * 2 ** 32) < 0.05 * 80e-6 * 2 ** 32
    removed = floor_removed_taps(run.captures[0].bins, code)
    assert 10 * np.log10(fit_cir(removed, SIX_PATHS)[2]) < -40.0



def test_noise_ends_the_capture_with_lock_lost():
    code = mseq(7)
    periods = 64
    channel = six_path_channel(clock_ppm=-40.0, carrier_offset_hz=-200e3)
    words, _ = converter_stream(code, channel, 4000 + (200 + periods) * code.size // 2)
    first = run_tracking(words, code, track=LOOPS, periods=periods)
    switch = first.periods[first.captures[0].first_period + 20]['first_beat']
    quiet, _ = converter_stream(code, Channel(paths=[], noise_rms=4.0, seed=8), 40 * code.size)

    run = run_tracking(np.concatenate([words[:switch], quiet]), code, track=LOOPS, periods=periods)
    capture = run.captures[0]
    assert capture.lock_lost
    # Noise from a period start: that period and the next two miss
    assert run.loss_period - period_at(run, switch) == 2
    assert capture.periods_done == run.loss_period - capture.first_period + 1


def test_missed_periods_are_counted_per_capture():
    code = mseq(7)
    periods = 8
    channel = six_path_channel(clock_ppm=10.0, carrier_offset_hz=50e3)
    words, _ = converter_stream(code, channel, 4000 + (200 + 4 * periods) * code.size // 2)
    first = run_tracking(words, code, track=LOOPS, periods=periods, captures=4)
    quiet, _ = converter_stream(code, Channel(paths=[], noise_rms=4.0, seed=8), words.size)

    # Two whole periods off inside capture 1, and the last period of capture 2 off
    def beats_of(period):
        return first.periods[period]['first_beat'] - 2, first.periods[period]['last_beat'] + 4

    gated = words.copy()
    start = first.captures[1].first_period
    for period in (start + 3, start + 4, start + 2 * periods - 1):
        low, high = beats_of(period)
        gated[low:high] = quiet[low:high]
    run = run_tracking(gated, code, track=LOOPS, periods=periods, captures=4)
    assert run.loss_period is None
    assert [capture.missed for capture in run.captures] == [0, 2, 1, 0]
    assert [capture.miss_run for capture in run.captures] == [False, False, True, False]
    assert sum(entry.get('missed', False) for entry in run.periods) == 3


# Elastic buffer
def test_elastic_example_of_the_slip_rule():
    # F = 10 in the judging cycle: the first pair needs 2 of 3 and is admitted, the second needs 4
    buffer = ElasticBuffer()
    buffer.cycle, buffer.held = 101, 29
    assert buffer.free(101) == 10
    admitted = buffer.offer(np.array([100, 100, 100, 101]), 4)
    assert list(admitted) == [True, True, False, False]


def test_elastic_slipped_unit_still_counts_in_its_cycle():
    # N = 3: a pair and the single-chip unit of bin N - 1 in one cycle
    cases = {29: [True, True, True], 30: [True, True, False], 31: [False, False, False]}
    for held, expected in cases.items():
        buffer = ElasticBuffer()
        buffer.cycle, buffer.held = 51, held
        assert list(buffer.offer(np.array([50, 50, 50]), 3)) == expected, held


def test_elastic_never_slips_at_two_chips_a_cycle():
    buffer = ElasticBuffer()
    for period in range(200):
        beats = 1000 + period * 64 + np.arange(128) // 2
        assert buffer.offer(beats, 128).all()
    assert buffer.peak <= 6


def test_elastic_absorbs_32_chips_of_drift_and_stays_in_its_entries():
    # Three chips a cycle against two departures: the buffer fills by one chip a cycle
    buffer = ElasticBuffer()
    length = 255
    cycle = 0
    admitted_total = 0
    first_slip = None
    for period in range(6):
        beats = cycle + np.arange(length) // 3
        cycle = int(beats[-1]) + 1
        admitted = buffer.offer(beats, length)
        if first_slip is None and not admitted.all():
            first = int(np.argmin(admitted))
            first_slip = admitted_total + first, int(beats[first])
        admitted_total += int(admitted.sum())
    assert first_slip is not None
    chips, slip_cycle = first_slip

    # Before the first slip the held chips, less the chips of the cycle before, reach 32
    departed = 2 * max(0, slip_cycle - 3 + 1)
    assert 32 <= chips - departed <= 32 + 6
    assert buffer.peak <= ElasticBuffer.ENTRIES - 1
