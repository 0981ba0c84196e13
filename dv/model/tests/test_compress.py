import struct
from fractions import Fraction

import numpy as np
import pytest

from tbs_model.compress import (block_float, exponent_for, float32_truncated, rne, statistics,
                                tap_float)


def reference_round(value, exponent):
    # Python rounds a Fraction half to even
    return round(Fraction(int(value), 1 << exponent))


def reference_exponent(values):
    return next(e for e in range(32) if all(-4096 <= reference_round(v, e) <= 4095 for v in values))


def test_rne_ties_to_even():
    assert [rne(v, 1) for v in (1, 3, 5, -1, -3, -5)] == [0, 2, 2, 0, -2, -2]
    assert [rne(v, 2) for v in (6, 10, -6, -10, 7, -7)] == [2, 2, -2, -2, 2, -2]
    assert rne(12345, 0) == 12345


def test_double_rounding_case():
    # The exponent comes from the unrounded values: I carries at e = 2, so e = 3 for both
    (exponent, mant_i, mant_q), = tap_float([16382], [21])
    assert (exponent, mant_i, mant_q) == (3, 2048, 3)
    assert abs(mant_q * 8 - 21) <= 4
    assert rne(rne(21, 2), 1) * 8 == 16


@pytest.mark.parametrize("exponent", range(0, 23))
def test_carry_boundaries(exponent):
    half = (1 << exponent) >> 1
    cases = []
    for top in (4095, -4096):
        centre = top << exponent
        cases += [centre + d for d in (-half - 1, -half, -half + 1, -1, 0, 1, half - 1, half, half + 1)]
    for value in cases:
        for other in (0, 1, -1, value, -value):
            (e, mi, mq), = tap_float([value], [other])
            assert e == reference_exponent([value, other])
            assert (mi, mq) == (reference_round(value, e), reference_round(other, e))
            for v, m in ((value, mi), (other, mq)):
                assert abs(m * 2 ** e - v) <= 2 ** e / 2


def test_random_against_reference():
    rng = np.random.default_rng(11)
    for _ in range(3000):
        bits = int(rng.integers(1, 36))
        i, q = (int(v) for v in rng.integers(-(1 << (bits - 1)), 1 << (bits - 1), size=2))
        (e, mi, mq), = tap_float([i], [q])
        assert e == reference_exponent([i, q])
        assert (mi, mq) == (reference_round(i, e), reference_round(q, e))


def test_block_float():
    rng = np.random.default_rng(5)
    tap_i = [int(v) for v in rng.integers(-(1 << 30), 1 << 30, size=37)]
    tap_q = [int(v) >> int(s) for v, s in zip(rng.integers(-(1 << 30), 1 << 30, size=37), rng.integers(0, 25, size=37))]
    blocks = block_float(tap_i, tap_q)
    assert [len(m) for _, m in blocks] == [16, 16, 5]
    for g, (e, mantissas) in enumerate(blocks):
        values_i = tap_i[16 * g:16 * g + 16]
        values_q = tap_q[16 * g:16 * g + 16]
        assert e == reference_exponent(values_i + values_q)
        assert mantissas == [(reference_round(i, e), reference_round(q, e)) for i, q in zip(values_i, values_q)]
    assert exponent_for([0]) == 0


def float32_by_truncation(value):
    # Below 2^53 a double holds the integer exactly; drop the 29 low mantissa bits
    bits = struct.unpack("<Q", struct.pack("<d", float(value)))[0]
    exponent = ((bits >> 52) & 0x7FF) - 1023
    return ((exponent + 127) << 23) | ((bits >> 29) & 0x7FFFFF)


def test_float32_truncation():
    assert float32_truncated(0) == 0
    assert float32_truncated(1) == 0x3F800000
    for value in (3, 255, 1 << 23, (1 << 24) - 1, 1 << 24):
        assert float32_truncated(value) == struct.unpack("<I", struct.pack("<f", value))[0]
    assert float32_truncated((1 << 24) + 1) == 0x4B800000
    assert float32_truncated((1 << 25) - 1) == 0x4BFFFFFF
    rng = np.random.default_rng(2)
    for value in rng.integers(1, 1 << 52, size=2000):
        assert float32_truncated(int(value)) == float32_by_truncation(int(value))
    assert float32_truncated(1 << 71) == (127 + 71) << 23
    assert float32_truncated((1 << 72) - 1) == ((127 + 71) << 23) | 0x7FFFFF


def test_statistics_window():
    tap_i = list(range(20))
    tap_q = [1] * 20
    power = [i * i + 1 for i in tap_i]
    assert statistics(tap_i, tap_q, 4, 2) == (sum(power[4:8]) >> 2, max(power))
    # The window stops at N-1 and the sum is still shifted by the full log2 length
    assert statistics(tap_i, tap_q, 18, 3) == (sum(power[18:20]) >> 3, max(power))
    assert statistics(tap_i, tap_q, 25, 1)[0] == 0
    big = (1 << 35) - 1
    assert statistics([big], [-big], 0, 0) == (2 * big * big, 2 * big * big)
