from fractions import Fraction

import numpy as np
import pytest

from tbs_model import (FORMAT_BLOCK_FLOAT, FORMAT_RAW, FORMAT_TAP_FLOAT, SPACING_CHIP, SPACING_HALF, Channel,
                       Config, Path, capture, commit_refused_by_stride, converter_words, gap_free_limit, mseq_slot,
                       parse_record, payload_beats, record_bytes, ring_init_refused)
from tbs_model.record import CodeResult, Header, pack_record


def reference_round(value, exponent):
    return round(Fraction(int(value), 1 << exponent))


def reference_exponent(values):
    return next(e for e in range(32) if all(-4096 <= reference_round(v, e) <= 4095 for v in values))


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def random_code(rng, length, scale=1 << 34):
    return [[int(v) for v in rng.integers(-scale, scale, size=length)] for _ in range(4)]


def half_record(fmt, length, taps, codes=1):
    header = Header(sequence=3, length=length, codes=codes, fmt=fmt, mode=0, periods_done=2, spacing=SPACING_HALF)
    results = [CodeResult(tap_i=t[0], tap_q=t[1], mid_i=t[2], mid_q=t[3]) for t in taps]
    return pack_record(header, results)


# Sizes
def test_sizes_from_the_specification():
    assert record_bytes(FORMAT_TAP_FLOAT, 255, 1, SPACING_CHIP) == 1072
    assert record_bytes(FORMAT_TAP_FLOAT, 255, 1, SPACING_HALF) == 2096
    # 2 + 4 + 4 * 9 * 64 beats by the packing table
    assert record_bytes(FORMAT_RAW, 1023, 4, SPACING_CHIP) == 36960
    assert record_bytes(FORMAT_RAW, 1023, 4, SPACING_HALF) == 73824
    assert payload_beats(FORMAT_RAW, 15, SPACING_HALF) == 18
    assert payload_beats(FORMAT_TAP_FLOAT, 15, SPACING_HALF) == 8
    assert payload_beats(FORMAT_BLOCK_FLOAT, 17, SPACING_HALF) == 12
    assert payload_beats(FORMAT_BLOCK_FLOAT, 1024, SPACING_HALF) == 512


def test_gap_free_table():
    table = {
        (15, 1): ((2, 0.80), (2, 0.47), (4, 0.70), (2, 0.73)),
        (15, 4): ((8, 0.70), (8, 0.37), (13, 0.80), (8, 0.63)),
        (31, 1): ((2, 0.68), (2, 0.35), (4, 0.63), (2, 0.61)),
        (31, 4): ((8, 0.63), (8, 0.31), (13, 0.74), (8, 0.56)),
        (127, 1): ((2, 0.59), (2, 0.28), (3, 0.77), (2, 0.53)),
        (127, 4): ((8, 0.58), (8, 0.26), (12, 0.76), (8, 0.52)),
        (255, 1): ((4, 0.29), (4, 0.13), (4, 0.57), (4, 0.26)),
        (255, 4): ((16, 0.29), (16, 0.13), (16, 0.57), (16, 0.25)),
        (1023, 1): ((16, 0.07), (16, 0.03), (16, 0.14), (16, 0.06)),
        (1023, 4): ((64, 0.07), (64, 0.03), (64, 0.14), (64, 0.06)),
    }
    for (length, codes), row in table.items():
        cases = [(FORMAT_RAW, SPACING_CHIP), (FORMAT_TAP_FLOAT, SPACING_CHIP), (FORMAT_RAW, SPACING_HALF),
                 (FORMAT_TAP_FLOAT, SPACING_HALF)]
        for (fmt, spacing), (periods, share) in zip(cases, row):
            got = gap_free_limit(fmt, length, codes, spacing)
            assert got[0] == periods and round(got[1], 2) == share, (length, codes, fmt, spacing, got)
            if fmt == FORMAT_TAP_FLOAT:
                assert gap_free_limit(FORMAT_BLOCK_FLOAT, length, codes, spacing)[0] == periods


def test_stride_checks():
    config = Config(code_length=31, code_count=1, fmt=FORMAT_TAP_FLOAT)
    config.slots[0] = mseq_slot(5)
    assert config.record_size() == 176
    assert not commit_refused_by_stride(config, 176)
    config.tap_spacing = SPACING_HALF
    assert config.record_size() == 16 * (3 + 16)
    assert commit_refused_by_stride(config, 176)

    # A live half-chip capture keeps its stride after the committed set shrinks
    smaller = Config(code_length=31, fmt=FORMAT_TAP_FLOAT)
    assert ring_init_refused(176, committed=smaller, live=[config])
    assert not ring_init_refused(176, committed=smaller, live=[smaller])
    assert not ring_init_refused(16, committed=None)
    assert ring_init_refused(config.record_size() - 16, committed=None, live=[config])


# Header
def test_spacing_bit_57():
    taps = random_code(np.random.default_rng(1), 15)
    data = half_record(FORMAT_RAW, 15, [taps])
    beat0 = int.from_bytes(data[0:16], "little")
    assert (beat0 >> 57) & 1 == 1 and (beat0 >> 56) & 1 == 0
    assert beat0 & ~((1 << 57) | ((1 << 57) - 1)) & ((1 << 64) - 1) == 0
    header, codes = parse_record(data)
    assert header.spacing == SPACING_HALF and len(codes[0][0]) == 30

    chip = pack_record(Header(sequence=3, length=15, codes=1, fmt=FORMAT_RAW, mode=0, periods_done=2),
                       [CodeResult(tap_i=taps[0], tap_q=taps[1], mid_i=taps[2], mid_q=taps[3])])
    assert (int.from_bytes(chip[0:16], "little") >> 57) & 1 == 0
    assert len(chip) == 16 * (3 + 9) and len(data) == 16 * (3 + 18)


def test_half_chip_needs_mid_chip_taps():
    header = Header(sequence=0, length=15, codes=1, fmt=FORMAT_RAW, mode=0, periods_done=1, spacing=SPACING_HALF)
    with pytest.raises(ValueError):
        pack_record(header, [CodeResult(tap_i=[0] * 15, tap_q=[0] * 15)])


# Payload, bit for bit from the packing table
@pytest.mark.parametrize("length", [15, 16, 17, 31, 127])
def test_raw_tap_order_and_packing(length):
    taps = random_code(np.random.default_rng(length), length)
    data = half_record(FORMAT_RAW, length, [taps])[48:]
    total = 2 * length
    assert len(data) == 16 * 9 * -(-total // 16)
    for group in range(-(-total // 16)):
        bits = int.from_bytes(data[144 * group:144 * (group + 1)], "little")
        for lane in range(16):
            index = 16 * group + lane
            tap_i = signed((bits >> (72 * lane)) & (2 ** 36 - 1), 36)
            tap_q = signed((bits >> (72 * lane + 36)) & (2 ** 36 - 1), 36)
            if index >= total:
                assert tap_i == tap_q == 0
                continue
            rail_i, rail_q = (taps[0], taps[1]) if index % 2 == 0 else (taps[2], taps[3])
            assert (tap_i, tap_q) == (rail_i[index // 2], rail_q[index // 2])


@pytest.mark.parametrize("length", [15, 17, 31, 64])
def test_tap_float_per_half_chip_tap(length):
    rng = np.random.default_rng(100 + length)
    taps = random_code(rng, length)
    # Wide spread, so neighbouring half-chip taps take different exponents
    taps[2] = [v >> int(s) for v, s in zip(taps[2], rng.integers(0, 30, size=length))]
    data = half_record(FORMAT_TAP_FLOAT, length, [taps])[48:]
    total = 2 * length
    assert len(data) == 16 * -(-total // 4)
    exponents = set()
    for index in range(4 * -(-total // 4)):
        word = int.from_bytes(data[4 * index:4 * index + 4], "little")
        if index >= total:
            assert word == 0
            continue
        rail_i, rail_q = (taps[0], taps[1]) if index % 2 == 0 else (taps[2], taps[3])
        value_i, value_q = rail_i[index // 2], rail_q[index // 2]
        exponent = reference_exponent([value_i, value_q])
        assert word >> 31 == 0
        assert (word >> 26) & 0x1F == exponent
        assert signed(word & 0x1FFF, 13) == reference_round(value_i, exponent)
        assert signed((word >> 13) & 0x1FFF, 13) == reference_round(value_q, exponent)
        exponents.add(exponent)
    assert len(exponents) > 2


@pytest.mark.parametrize("length", [15, 16, 17, 31, 33, 127])
def test_block_float_blocks_of_half_chip_taps(length):
    rng = np.random.default_rng(200 + length)
    taps = random_code(rng, length)
    # Small on-time taps and large mid-chip taps, so each block's exponent comes from its mid-chip taps
    taps[0] = [v >> 20 for v in taps[0]]
    taps[1] = [v >> 20 for v in taps[1]]
    data = half_record(FORMAT_BLOCK_FLOAT, length, [taps])[48:]
    total = 2 * length
    blocks = -(-total // 16)
    assert len(data) == 64 * blocks
    order = []
    for t in range(length):
        order += [(taps[0][t], taps[1][t]), (taps[2][t], taps[3][t])]
    partial = total % 16
    assert partial == {15: 14, 16: 0, 17: 2, 31: 14, 33: 2, 127: 14}[length]
    for block in range(blocks):
        bits = int.from_bytes(data[64 * block:64 * (block + 1)], "little")
        members = order[16 * block:16 * (block + 1)]
        exponent = reference_exponent([v for pair in members for v in pair])
        assert (bits >> 416) & 0x1F == exponent
        assert bits >> 421 == 0
        assert (bits >> 416) << 416 == bits & ~((1 << 416) - 1)
        for lane in range(16):
            mant_i = signed((bits >> (26 * lane)) & 0x1FFF, 13)
            mant_q = signed((bits >> (26 * lane + 13)) & 0x1FFF, 13)
            if lane >= len(members):
                assert mant_i == mant_q == 0
                continue
            assert (mant_i, mant_q) == (reference_round(members[lane][0], exponent),
                                        reference_round(members[lane][1], exponent))


def test_last_partial_block_counts_only_its_taps():
    # A huge tap just past the code's last tap would change the exponent if padding were counted
    length = 15
    taps = [[1000] * length, [0] * length, [-3000] * length, [7] * length]
    data = half_record(FORMAT_BLOCK_FLOAT, length, [taps])[48:]
    last = int.from_bytes(data[64:128], "little")
    assert (last >> 416) & 0x1F == 0
    assert signed((last >> (26 * 13)) & 0x1FFF, 13) == -3000


def test_round_trip_several_codes():
    rng = np.random.default_rng(9)
    for fmt in (FORMAT_RAW, FORMAT_TAP_FLOAT, FORMAT_BLOCK_FLOAT):
        codes = [random_code(rng, 37) for _ in range(3)]
        header, parsed = parse_record(half_record(fmt, 37, codes, codes=3))
        assert header.codes == 3 and header.spacing == SPACING_HALF
        for (values_i, values_q, exponents), taps in zip(parsed, codes):
            assert len(values_i) == 74
            for index, (v_i, v_q, e) in enumerate(zip(values_i, values_q, exponents)):
                rail_i, rail_q = (taps[0], taps[1]) if index % 2 == 0 else (taps[2], taps[3])
                assert 2 * abs(v_i - rail_i[index // 2]) <= 2 ** e
                assert 2 * abs(v_q - rail_q[index // 2]) <= 2 ** e


# Captures in both spacings
def spaced_config(spacing, fmt, length=31, periods=3, floor=0):
    config = Config(code_length=length, periods=periods, fmt=fmt, floor_removal=floor, tap_spacing=spacing,
                    noise_start=8, noise_log2=3)
    config.slots[0] = mseq_slot(length.bit_length())
    return config


@pytest.mark.parametrize("fmt", [FORMAT_RAW, FORMAT_TAP_FLOAT, FORMAT_BLOCK_FLOAT])
@pytest.mark.parametrize("floor", [0, 1])
def test_same_capture_in_both_spacings(fmt, floor):
    chip = spaced_config(SPACING_CHIP, fmt, floor=floor)
    half = spaced_config(SPACING_HALF, fmt, floor=floor)
    channel = Channel(paths=[Path(3.3, 50.0), Path(6.8, -20 + 25j)], noise_rms=3.0, seed=2)
    words = converter_words(chip.code(0), channel, 31 * 3 // 2 + 8)
    [a] = capture(chip, words=words, estimate_toa=True)
    [b] = capture(half, words=words, estimate_toa=True)
    header_a, codes_a = parse_record(a.record)
    header_b, codes_b = parse_record(b.record)

    assert header_a.spacing == SPACING_CHIP and header_b.spacing == SPACING_HALF
    assert (header_a.toa, header_a.noise_mean, header_a.peak) == (header_b.toa, header_b.noise_mean, header_b.peak)
    assert header_a.flags == header_b.flags
    assert a.record[16:16 * 3] == b.record[16:16 * 3]
    assert a.record[:7] == b.record[:7] and a.record[8:16] == b.record[8:16]
    assert b.record[7] == a.record[7] | 0x02

    r_i, r_q, m_i, m_q = b.taps[0]
    values_i, values_q, _ = codes_b[0]
    if fmt == FORMAT_RAW:
        assert values_i[0::2] == codes_a[0][0] and values_q[0::2] == codes_a[0][1]
        assert values_i[1::2] == list(m_i) and values_q[1::2] == list(m_q)
    if fmt == FORMAT_TAP_FLOAT:
        assert values_i[0::2] == codes_a[0][0] and values_q[0::2] == codes_a[0][1]
    assert len(b.record) == record_bytes(fmt, 31, 1, SPACING_HALF)


def test_tap_spacing_register():
    assert Config.from_registers({0x144: 1}).tap_spacing == SPACING_HALF
    assert Config.from_registers({0x144: 0xFFFFFFFE}).tap_spacing == SPACING_CHIP
    assert Config.from_registers({}).tap_spacing == SPACING_CHIP


def test_gap_free_bus_bound_only_in_half_chip_spacing():
    # Raw chip records at N = 17 need more beats than cycles at the correlator bound, and no
    # bound is added for them, while the same code in half-chip spacing is bus-bound
    periods, share = gap_free_limit(FORMAT_RAW, 17, 1, SPACING_CHIP)
    assert periods == 2 and share == 21 / 17
    periods, share = gap_free_limit(FORMAT_RAW, 17, 1, SPACING_HALF)
    assert periods == 5 and share <= 0.8
    assert gap_free_limit(FORMAT_BLOCK_FLOAT, 17, 1, SPACING_HALF)[0] == 3
    assert gap_free_limit(FORMAT_BLOCK_FLOAT, 17, 2, SPACING_HALF)[0] == 5
