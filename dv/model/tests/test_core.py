import numpy as np
import pytest

from tbs_model.codes import memory_slot, memory_words, mseq
from tbs_model.core import accumulate, code_taps, correlate


def periodic_bins(code, response, periods):
    # A bin sums periods copies of the code convolved with the channel, circularly
    length = code.size
    one = np.array([sum(int(response[j]) * int(code[(b - j) % length]) for j in range(length))
                    for b in range(length)], dtype=np.int64)
    return periods * one


def test_correlate_against_fft():
    rng = np.random.default_rng(1)
    rail = rng.integers(-1000, 1000, size=63)
    code = mseq(6)
    expected = np.round(np.real(np.fft.ifft(np.fft.fft(rail) * np.conj(np.fft.fft(code))))).astype(np.int64)
    assert np.array_equal(correlate(rail, code), expected)


@pytest.mark.parametrize("degree", [4, 5, 7, 8])
def test_floor_removal_is_exact(degree):
    code = mseq(degree)
    length = code.size
    rng = np.random.default_rng(degree)
    response = [rng.integers(-300, 300, size=length) for _ in range(4)]
    bins = tuple(periodic_bins(code, h, 3) for h in response)
    *taps, applied = code_taps(bins, code, floor_removal=True)
    assert applied
    for tap, h in zip(taps, response):
        assert np.array_equal(tap, (length + 1) * 3 * h)


def test_single_path_leaves_other_taps_zero():
    code = mseq(7)
    response = np.zeros(127, dtype=np.int64)
    response[37] = 509
    bins = (periodic_bins(code, response, 2),) * 4
    *taps, _ = code_taps(bins, code, floor_removal=True)
    for tap in taps:
        assert np.count_nonzero(tap) == 1 and tap[37] == 128 * 2 * 509
    *plain, _ = code_taps(bins, code, floor_removal=False)
    assert np.all(plain[0][np.arange(127) != 37] == -2 * 509)


def test_floor_not_applied_for_other_sums():
    chips = np.array([1, 1, -1, 0, 1] * 4)
    words = memory_words(chips)
    code = memory_slot(0).chips(20, words)
    bins = tuple(np.arange(20, dtype=np.int64) * s for s in (1, -2, 3, 5))
    *taps, applied = code_taps(bins, code, floor_removal=True)
    assert not applied
    for tap, rail in zip(taps, bins):
        assert np.array_equal(tap, correlate(rail, code))


def test_full_scale_does_not_overflow():
    periods = 65536
    length = 1023
    values = np.full(length, 511, dtype=np.int64)
    chips = np.tile(values, 1)
    bins = accumulate(np.arange(length), chips, -chips, chips, -chips, length)
    bins = tuple(b * periods for b in bins)
    assert int(bins[0][0]) == 511 * 65536 < 2 ** 25
    *taps, applied = code_taps(bins, mseq(10, length=length), floor_removal=True)
    assert applied
    assert max(int(np.abs(t).max()) for t in taps) < 2 ** 35


def test_accumulate_rejects_overflow():
    with pytest.raises(OverflowError):
        accumulate(np.zeros(1 << 16, dtype=np.int64) + 0, np.full(1 << 16, 1024), np.zeros(1 << 16),
                   np.zeros(1 << 16), np.zeros(1 << 16), 15)
