import itertools

import numpy as np
import pytest
from scipy.signal import max_len_seq

from tbs_model.codes import (GOLD7_TAPS, MSEQ_TAPS, SLOT_GOLD, Lfsr, Slot, bits_to_chips, gold_slot,
                             memory_chip, memory_slot, memory_words, mseq, mseq_slot)

# scipy's taps for each degree, typed in so that a change of scipy's defaults shows up here
SCIPY_TAPS = {4: [3], 5: [3], 6: [5], 7: [6], 8: [7, 6, 1], 9: [5], 10: [7]}


def register_taps(degree, scipy_taps):
    # scipy's recurrence a[i+k] = a[i] + sum a[i+t] is ours with stage k-1 and stages k-1-t
    taps = 1 << (degree - 1)
    for t in scipy_taps:
        taps |= 1 << (degree - 1 - t)
    return taps


def test_thesis_sequences():
    assert "".join(map(str, Lfsr(4, 0b1100, 0b0001).bits(15))) == "000100110101111"
    assert "".join(map(str, Lfsr(4, 0b1001, 0b0001).bits(15))) == "000111101011001"


@pytest.mark.parametrize("degree", range(4, 11))
def test_against_scipy(degree):
    length = (1 << degree) - 1
    reference, _ = max_len_seq(degree, taps=SCIPY_TAPS[degree])
    default, _ = max_len_seq(degree)
    assert np.array_equal(reference, default)

    taps = register_taps(degree, SCIPY_TAPS[degree])
    assert taps == MSEQ_TAPS[degree]
    ours = Lfsr(degree, taps, (1 << degree) - 1).bits(length)
    assert np.array_equal(ours, reference.astype(np.uint8))


@pytest.mark.parametrize("degree", range(4, 11))
def test_mseq_properties(degree):
    length = (1 << degree) - 1
    chips = mseq(degree)
    assert chips.sum() == -1
    for shift in range(1, length):
        assert int(np.dot(chips, np.roll(chips, shift))) == -1

    # Cyclic runs: 2^(k-1-r) of length r up to k-2, then one each of k-1 and k
    start = next(i for i in range(length) if chips[i] != chips[i - 1])
    runs = [len(list(group)) for _, group in itertools.groupby(np.roll(chips, -start))]
    expected = {r: 1 << (degree - 1 - r) for r in range(1, degree - 1)}
    expected.update({degree - 1: 1, degree: 1})
    assert {r: runs.count(r) for r in set(runs)} == expected


@pytest.mark.parametrize("seed", [1, 0b0110, 0b1111])
def test_seed_only_shifts(seed):
    base = bits_to_chips(Lfsr(4, 0b1001, 1).bits(15))
    other = bits_to_chips(Lfsr(4, 0b1001, seed).bits(15))
    assert any(np.array_equal(np.roll(base, s), other) for s in range(15))


def test_period_restarts_from_seed():
    slot = mseq_slot(5)
    chips = slot.chips(40)
    assert np.array_equal(chips[:31], mseq(5))
    assert np.array_equal(chips[31:], mseq(5)[:9])
    assert np.array_equal(slot.chips(20), mseq(5)[:20])


def test_gold_preferred_pair():
    a, b = (mseq(7, taps) for taps in GOLD7_TAPS)
    values = {int(np.dot(a, np.roll(b, s))) for s in range(127)}
    assert values <= {-1, -17, 15}
    gold = gold_slot(7, *GOLD7_TAPS, seed_a=1, seed_b=5).chips(127)
    bits_a = Lfsr(7, GOLD7_TAPS[0], 1).bits(127)
    bits_b = Lfsr(7, GOLD7_TAPS[1], 5).bits(127)
    assert np.array_equal(gold, bits_to_chips(bits_a ^ bits_b))


def test_lfsr_register_fields():
    lfsr = Lfsr.from_register((7 << 24) | (0x155 << 10) | 0x2AA)
    assert (lfsr.degree, lfsr.seed, lfsr.taps) == (7, 0x155, 0x2AA)
    assert Lfsr.from_register(lfsr.register()) == lfsr


def test_memory_encoding():
    words = [0] * 64
    words[0] = 0b10_00_11_01
    assert [memory_chip(words, c) for c in range(4)] == [1, -1, 0, 0]
    rng = np.random.default_rng(3)
    chips = rng.choice([-1, 0, 1], size=1024)
    words = memory_words(chips)
    assert all(0 <= w < 2 ** 32 for w in words)
    assert [memory_chip(words, c) for c in range(1024)] == list(chips)

    # Chip c sits in word c/16 at bits [2(c%16)+1 : 2(c%16)]
    single = memory_words([0] * 37 + [-1])
    assert single[2] == 0b11 << 10


def test_memory_slot_wraps():
    chips = np.arange(1024) % 3 - 1
    words = memory_words(chips)
    code = memory_slot(1000).chips(60, words)
    assert np.array_equal(code, np.concatenate([chips[1000:], chips[:36]]))
    assert Slot(kind=SLOT_GOLD, lfsr_a=Lfsr(4, 0b1001, 1), lfsr_b=Lfsr(4, 0b1100, 1)).chips(15).size == 15
