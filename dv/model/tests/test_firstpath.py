import numpy as np

from tbs_model.firstpath import FirstPathEstimator
from tbs_model.pulse import raised_cosine


def cir(paths, length=127, scale=2 ** 20):
    delay = np.arange(2 * length) / 2
    taps = sum(a * raised_cosine(delay - d) for d, a in paths) * scale
    taps = np.round(taps.real) + 1j * np.round(taps.imag)
    return taps[0::2], taps[1::2]


def test_single_path_any_fraction():
    estimator = FirstPathEstimator(fixed_point=True)
    for fraction in np.linspace(0, 1, 37, endpoint=False):
        ontime, midchip = cir([(30 + fraction, 0.6 - 0.8j)])
        result = estimator.estimate(ontime, midchip, 1)
        assert not result.earlier_path
        assert abs(result.delay / 64 - (30 + fraction)) <= 1 / 64


def test_two_paths_noise_free():
    estimator = FirstPathEstimator(fixed_point=True)
    rng = np.random.default_rng(12)
    for _ in range(40):
        first = 20 + rng.uniform()
        separation = rng.uniform(1.5, 8)
        phases = np.exp(2j * np.pi * rng.uniform(size=2))
        paths = [(first, phases[0]), (first + separation, 2 * phases[1])]
        ontime, midchip = cir(paths)
        result = estimator.estimate(ontime, midchip, 1)
        assert result.earlier_path
        assert abs(result.delay / 64 - first) <= 1 / 32


def test_window_wraps():
    estimator = FirstPathEstimator()
    ontime, midchip = cir([(125.3, 1.0), (129.0 - 127, 2.0)])
    result = estimator.estimate(ontime, midchip, 1e-6)
    assert abs(result.delay / 64 - 125.3) <= 1 / 32
