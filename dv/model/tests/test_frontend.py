import numpy as np

from tbs_model.channel import pack_words, unpack_words
from tbs_model.frontend import (SINE_TABLE, NcoTrack, RunSettings, derotate, farrow, front_end, ingress,
                                load_farrow_table, sin_cos)


def test_sine_table_ends():
    assert SINE_TABLE[0] == 0 and SINE_TABLE[1024] == 8192 and SINE_TABLE.size == 1025
    assert np.all(np.diff(SINE_TABLE) >= 0)


def test_quadrants():
    quarter = 1 << 30
    for q, (sin, cos) in enumerate([(0, 8192), (8192, 0), (0, -8192), (-8192, 0)]):
        s, c = sin_cos(np.array([q * quarter]))
        assert (int(s[0]), int(c[0])) == (sin, cos)
    s, c = sin_cos(np.array([0]), tracking=True)
    assert (int(s[0]), int(c[0])) == (0, (8192 * 5793 + 4096) >> 13)


def test_phase_zero_passes_through():
    values = np.arange(-511, 512, dtype=np.int64)
    grid_i, grid_q = np.meshgrid(values[::7], values[::5])
    yi, yq, ci, cq = derotate(grid_i.ravel(), grid_q.ravel(), np.zeros(grid_i.size, dtype=np.int64))
    assert np.array_equal(yi, grid_i.ravel()) and np.array_equal(yq, grid_q.ravel())
    assert not ci.any() and not cq.any()


def test_rotation_clamps():
    # A full-scale sample turned by 45 degrees reaches 718 and is clamped
    yi, yq, ci, cq = derotate(np.array([511]), np.array([511]), np.array([1 << 29]))
    assert int(yi[0]) == 511 and ci[0]
    assert abs(int(yq[0])) <= 1


def test_ingress():
    out, clipped = ingress(np.array([-128, -1, 0, 127]), 3)
    assert list(out) == [-511, -7, -3, 505]
    assert list(clipped) == [True, False, False, False]
    out, clipped = ingress(np.array([127]), -10)
    assert list(out) == [511] and clipped[0]


def test_farrow_table_and_mu_zero():
    table = load_farrow_table()
    assert list(table[0]) == [0, 0, 0, 16384, 0, 0, 0, 0]
    assert np.abs(table).max() < 2 ** 15
    rng = np.random.default_rng(4)
    x = rng.integers(-511, 512, size=200)
    n = np.arange(3, 196)
    out, clipped = farrow(table, x, n, np.zeros(n.size, dtype=np.int64))
    assert np.array_equal(out, x[n]) and not clipped.any()


def test_farrow_arithmetic_is_floor():
    table = np.zeros((4, 8), dtype=np.int64)
    table[0, 3] = 16384
    table[1, 3] = -1
    x = np.array([0, 0, 0, 5, 0, 0, 0, 0])
    out, _ = farrow(table, x, np.array([3]), np.array([32768]))
    # a1 = ((0 * mu16) >> 16) - 5, a0 = ((-5 * 32768) >> 16) + 81920 = 81917, y = (81917 + 8192) >> 14
    assert int(out[0]) == (81917 + 8192) >> 14


def test_packing():
    samples = np.array([1 - 2j, -128 + 127j, 0 + 0j, -1 - 1j])
    word = int(pack_words(samples)[0])
    assert word & 0xFFFF == (0x01 | 0xFE << 8)
    assert (word >> 16) & 0xFFFF == (0x80 | 0x7F << 8)
    assert (word >> 48) & 0xFFFF == 0xFFFF
    assert np.array_equal(unpack_words(pack_words(samples)), samples)


def test_nominal_timing_takes_samples_directly():
    rng = np.random.default_rng(9)
    samples = rng.integers(-128, 128, size=(2, 400))
    words = pack_words(samples[0] + 1j * samples[1])
    stream = front_end(words)
    chips = stream.ontime_i.size
    assert chips > 190
    assert np.array_equal(stream.ontime_i, np.clip(4 * samples[0, 0:2 * chips:2], -511, 511))
    assert np.array_equal(stream.midchip_q, np.clip(4 * samples[1, 1:2 * chips:2], -511, 511))
    assert np.array_equal(stream.beat, np.arange(chips) // 2)


def test_timing_offset_moves_instants():
    rng = np.random.default_rng(10)
    samples = rng.integers(-100, 100, size=(2, 400))
    words = pack_words(samples[0] + 1j * samples[1])
    settings = RunSettings(timing_step=(2 << 32) + (1 << 24), timing_phase=1 << 31)
    stream = front_end(words, settings=settings)
    assert stream.instant[0] == 1 << 31
    assert stream.instant[1] - stream.instant[0] == settings.timing_step
    assert np.all(np.diff(stream.beat) >= 0)


def test_constant_track_matches_programmed_words():
    rng = np.random.default_rng(1)
    samples = rng.integers(-100, 100, size=(2, 800))
    words = pack_words(samples[0] + 1j * samples[1])
    settings = RunSettings(carrier_freq=12345678, carrier_phase=999, timing_step=(2 << 32) + (1 << 25),
                           timing_phase=123 << 20)
    programmed = front_end(words, settings=settings, run_start_cycle=5)
    track = NcoTrack(carrier_freq=np.full(300, settings.carrier_freq), timing_step=np.full(300, settings.timing_step))
    tracked = front_end(words, settings=settings, run_start_cycle=5, track=track)
    for name in ("ontime_i", "ontime_q", "midchip_i", "midchip_q", "instant", "beat", "beat_clips"):
        assert np.array_equal(getattr(programmed, name), getattr(tracked, name))
