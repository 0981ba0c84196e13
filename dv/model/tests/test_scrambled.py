import random

import numpy as np
import pytest

from tbs_model import Config, mseq_slot
from tbs_model.compress import FORMAT_BLOCK_FLOAT, FORMAT_RAW, FORMAT_TAP_FLOAT, float32_truncated
from tbs_model.firstpath import FirstPathEstimator
from tbs_model.pulse import raised_cosine
from tbs_model.record import (KIND_SCRAMBLED, SPACING_CHIP, SPACING_HALF, Header, parse_record,
                              scrambled_record_bytes)
from tbs_model.scrambled import (HOLD_CYCLES, ScrambleSet, chip_position, hold_takes_new_set, keystream_blocks,
                                 keystream_chips, largest_record, live_taps, registers_of, schedule,
                                 scramble_commit_errors, scrambled_capture, transmitter_chips, window_statistics)

FIPS_KEY = bytes(range(16))
FIPS_PLAIN = 0x00112233445566778899AABBCCDDEEFF
FIPS_CIPHER = 0x69C4E0D86A7B0430D8CDB78070B4C55A


# Second AES-128, written from FIPS-197 sections 5.1 to 5.2
def _xtime(value):
    value <<= 1
    return (value ^ 0x11B) & 0xFF if value & 0x100 else value


def _multiply(a, b):
    out = 0
    while b:
        if b & 1:
            out ^= a
        a = _xtime(a)
        b >>= 1
    return out


def _sbox():
    box = []
    for value in range(256):
        inverse = next((c for c in range(1, 256) if _multiply(value, c) == 1), 0)
        out = 0x63
        for shift in range(5):
            out ^= ((inverse << shift) | (inverse >> (8 - shift))) & 0xFF
        box.append(out)
    return box


SBOX = _sbox()


def _expand(key):
    words = [list(key[4 * i:4 * i + 4]) for i in range(4)]
    rcon = 1
    for i in range(4, 44):
        word = list(words[i - 1])
        if i % 4 == 0:
            word = [SBOX[b] for b in word[1:] + word[:1]]
            word[0] ^= rcon
            rcon = _xtime(rcon)
        words.append([a ^ b for a, b in zip(words[i - 4], word)])
    return words


def reference_aes(key, block):
    """AES-128 of a 16-byte block, state column-major as in the standard."""
    words = _expand(key)
    state = [list(block[4 * c:4 * c + 4]) for c in range(4)]

    def add(round_index):
        for c in range(4):
            state[c] = [a ^ b for a, b in zip(state[c], words[4 * round_index + c])]

    add(0)
    for round_index in range(1, 11):
        for c in range(4):
            state[c] = [SBOX[b] for b in state[c]]
        shifted = [[state[(c + r) % 4][r] for r in range(4)] for c in range(4)]
        state[:] = shifted
        if round_index < 10:
            for c in range(4):
                a = state[c]
                state[c] = [_multiply(a[0], 2) ^ _multiply(a[1], 3) ^ a[2] ^ a[3],
                            a[0] ^ _multiply(a[1], 2) ^ _multiply(a[2], 3) ^ a[3],
                            a[0] ^ a[1] ^ _multiply(a[2], 2) ^ _multiply(a[3], 3),
                            _multiply(a[0], 3) ^ a[1] ^ a[2] ^ _multiply(a[3], 2)]
        add(round_index)
    return bytes(b for column in state for b in column)


def reference_chips(key, counter, position, count):
    """Keystream chips bit by bit from the second AES, straight from the bit rule."""
    out = []
    cache = {}
    for j in range(position, position + count):
        block = j // 128
        if block not in cache:
            cache[block] = reference_aes(key, ((counter + block) % (1 << 128)).to_bytes(16, "big"))
        byte = cache[block][(j // 8) % 16]
        out.append(-1 if byte >> (7 - j % 8) & 1 else 1)
    return out


# Keystream
def test_fips197_c1():
    assert keystream_blocks(FIPS_KEY, FIPS_PLAIN, 0, 1) == FIPS_CIPHER.to_bytes(16, "big")
    assert reference_aes(FIPS_KEY, FIPS_PLAIN.to_bytes(16, "big")) == FIPS_CIPHER.to_bytes(16, "big")
    # 0x69 = 0110 1001: chips +1, -1, -1, +1, then -1, +1, +1, -1
    assert list(keystream_chips(FIPS_KEY, FIPS_PLAIN, 0, 8)) == [1, -1, -1, 1, -1, 1, 1, -1]


def test_keystream_against_second_aes():
    rng = random.Random(7)
    for _ in range(12):
        key = bytes(rng.getrandbits(8) for _ in range(16))
        counter = rng.getrandbits(128)
        position = rng.randrange(0, 1 << 20)
        count = rng.randrange(1, 400)
        assert list(keystream_chips(key, counter, position, count)) == reference_chips(key, counter, position, count)


def test_counter_wraps():
    key = bytes(range(100, 116))
    counter = (1 << 128) - 2
    ours = keystream_chips(key, counter, 100, 300)
    assert list(ours) == reference_chips(key, counter, 100, 300)
    # Block 2 is the counter block 0 after the wrap
    assert keystream_blocks(key, counter, 2, 1) == reference_aes(key, bytes(16))
    assert chip_position(counter, 3 * 128 + 5) == (1, 5)
    assert chip_position((1 << 128) - 1, 127) == ((1 << 128) - 1, 127)


def test_register_layout():
    scramble = ScrambleSet(enable=True, periodic=3, burst=8, window_start=5, noise_start=16, noise_log2=4,
                           match=0x1234, anchor=(7 << 32) | 9, key=FIPS_KEY, counter=FIPS_PLAIN)
    values = registers_of(scramble)
    assert values[0x1B0] == 0x00010203 and values[0x1BC] == 0x0C0D0E0F
    assert values[0x1C0] == 0x00112233 and values[0x1CC] == 0xCCDDEEFF
    assert values[0x148] == 0x0301 and values[0x150] == 0x04100005
    assert ScrambleSet.from_registers(values) == scramble
    default = ScrambleSet.from_registers({})
    assert (default.window_start, default.noise_start, default.noise_log2, default.match, default.burst) == \
        (0, 32, 5, 0x1000, 1)


# Pattern
def test_guard_and_pattern():
    scramble = ScrambleSet(enable=True, periodic=1, burst=4, window_start=0)
    assert scramble.guard(255) == 1 and scramble.guard(15) == 5 and scramble.guard(64) == 1
    scramble.window_start = 40
    assert scramble.guard(15) == 7 and scramble.guard(31) == 4 and scramble.guard(127) == 1
    assert scramble.pattern(31, 8) == 8 + 4 + 4


def test_schedule_anchor_ahead():
    # N = 15, P = 4, A = 2, P_S = 1, D0 = 0: G = 5, T = 14, anchor 3
    scramble = ScrambleSet(enable=True, periodic=2, burst=1, anchor=3)
    plan = schedule(15, 4, scramble, 40)
    got = [(p.start_period, p.periods, p.kind, p.slot, p.position) for p in plan]
    assert got == [(0, 3, 0, None, None), (3, 6, 1, 0, 0), (9, 4, 0, None, None), (13, 4, 0, None, None),
                   (17, 6, 1, 1, 15), (23, 4, 0, None, None), (27, 4, 0, None, None), (31, 6, 1, 2, 30)]


def test_schedule_anchor_behind_and_every_capture_scrambled():
    scramble = ScrambleSet(enable=True, periodic=2, burst=1, anchor=3)
    plan = schedule(15, 4, scramble, 50, first_period=20)
    # Period 20 lies in slot 1's span (17..22), so the next capture waits for its end
    assert [(p.start_period, p.kind, p.slot) for p in plan][:4] == [(23, 0, None), (27, 0, None), (31, 1, 2),
                                                                  (37, 0, None)]
    assert plan[2].position == 30
    every = ScrambleSet(enable=True, periodic=0, burst=2, window_start=5)
    plan = schedule(31, 8, every, 40)
    # G = ceil(69/31) = 3, so a scrambled capture of 5 periods every 5 periods
    assert [(p.start_period, p.periods, p.slot, p.position) for p in plan] == \
        [(5 * m, 5, m, 62 * m) for m in range(8)]


def test_hold():
    assert HOLD_CYCLES == 128
    assert not hold_takes_new_set(1127, 1000) and hold_takes_new_set(1128, 1000)


# Live correlation worked by hand
# The first 15 keystream chips of the FIPS-197 C.1 block 69 c4 ...: 0110 1001 1100 010
HAND_CHIPS = [1, -1, -1, 1, -1, 1, 1, -1, -1, -1, 1, 1, 1, -1, 1]


def test_live_impulse():
    # An impulse at chip 20 of a 90-chip capture (N = 15, P_S = 1, G = 5): R[i] = s[20 - i]
    ontime = np.zeros(90, dtype=complex)
    ontime[20] = 3 - 2j
    midchip = np.zeros(90, dtype=complex)
    midchip[50] = 1
    r_i, r_q, m_i, m_q = live_taps(ontime, midchip, HAND_CHIPS, 0)
    want_i = [0] * 64
    want_q = [0] * 64
    for i in range(6, 21):
        want_i[i] = 3 * HAND_CHIPS[20 - i]
        want_q[i] = -2 * HAND_CHIPS[20 - i]
    assert r_i == want_i and r_q == want_q
    want_m = [0] * 64
    for i in range(36, 51):
        want_m[i] = HAND_CHIPS[50 - i]
    assert m_i == want_m and m_q == [0] * 64
    # With D0 = 10 the window starts ten taps later
    r_i, _, _, _ = live_taps(ontime, midchip, HAND_CHIPS, 10)
    assert r_i == want_i[10:] + [0] * 10


def test_single_path_sums_the_burst():
    # N = 15, P_S = 1, a single path of amplitude 5 at delay 2, the periodic code around the burst
    code = mseq_slot(4).chips(15)
    scramble = ScrambleSet(enable=True, periodic=1, burst=1, anchor=1, key=FIPS_KEY, counter=FIPS_PLAIN)
    tx = transmitter_chips(code, scramble, 2, 20)
    assert list(tx[15:30]) == HAND_CHIPS and list(tx[:15]) == list(code) and list(tx[30:45]) == list(code)
    received = 5 * np.roll(tx, 2)
    ontime = received[15:15 + 90]
    r_i, r_q, _, _ = live_taps(ontime.astype(complex), np.zeros(90, dtype=complex), HAND_CHIPS, 0)
    assert r_i[2] == 5 * 15 and r_q == [0] * 64
    for i in range(64):
        assert r_i[i] == sum(5 * HAND_CHIPS[j] * tx[15 + j + i - 2] for j in range(15))


def test_36_bits():
    ontime = np.full(128 + 64, float(1 << 28))
    live_taps(ontime, ontime, np.ones(127), 0)
    with pytest.raises(OverflowError):
        live_taps(ontime, ontime, np.ones(128), 0)


def test_statistics_and_match():
    tap_i = [0] * 64
    tap_q = [0] * 64
    tap_i[10] = 40
    for t in range(32, 64):
        tap_q[t] = 3 if t % 2 else -1
    mean, peak, match = window_statistics(tap_i, tap_q, 32, 5, 0x1000)
    # Mean power (16 x 9 + 16 x 1) / 32 = 5, peak 1600 >= 16 x 5
    assert (mean, peak, match) == (5, 1600, 1)
    assert window_statistics(tap_i, tap_q, 32, 5, 320 * 256)[2] == 1
    assert window_statistics(tap_i, tap_q, 32, 5, 320 * 256 + 1)[2] == 0


# Records
def test_record_sizes():
    assert scrambled_record_bytes(FORMAT_RAW, SPACING_CHIP) == 640
    assert scrambled_record_bytes(FORMAT_RAW, SPACING_HALF) == 1216
    assert scrambled_record_bytes(FORMAT_TAP_FLOAT, SPACING_CHIP) == 320
    assert scrambled_record_bytes(FORMAT_TAP_FLOAT, SPACING_HALF) == 576
    assert scrambled_record_bytes(FORMAT_BLOCK_FLOAT, SPACING_CHIP) == 320
    assert scrambled_record_bytes(FORMAT_BLOCK_FLOAT, SPACING_HALF) == 576


@pytest.mark.parametrize("fmt,spacing", [(FORMAT_RAW, SPACING_CHIP), (FORMAT_TAP_FLOAT, SPACING_HALF),
                                         (FORMAT_BLOCK_FLOAT, SPACING_CHIP)])
def test_scrambled_record(fmt, spacing):
    config = Config(code_length=15, periods=2, fmt=fmt, tap_spacing=spacing)
    config.slots[0] = mseq_slot(4)
    scramble = ScrambleSet(enable=True, periodic=1, burst=2, window_start=0, key=FIPS_KEY,
                           counter=(1 << 128) - 1)
    position = 6 * 2 * 15
    chips = keystream_chips(FIPS_KEY, scramble.counter, position, 30)
    total = scramble.span(15) * 15
    tx = np.concatenate([chips, np.resize(config.code(0), total - 30)])
    ontime = (7 - 3j) * np.roll(tx, 4)
    midchip = 2 * np.roll(tx, 4)
    header = Header(sequence=12, length=15, codes=1, fmt=fmt, mode=0, periods_done=0, timestamp=1 << 20)
    result = scrambled_capture(config, scramble, ontime, midchip, position, header)
    assert result.taps[0][4] == 7 * 30 and result.taps[1][4] == -3 * 30
    # Chip 180 lies in the block after the last counter value, which wraps to 0
    assert result.ks_block == 0 and result.ks_bit == 52
    assert len(result.record) == scrambled_record_bytes(fmt, spacing)
    power = [i * i + q * q for i, q in zip(result.taps[0], result.taps[1])]
    mean = sum(power[32:64]) // 32
    match = int(256 * max(power) >= 0x1000 * mean)
    parsed, codes = parse_record(result.record)
    assert parsed.kind == KIND_SCRAMBLED and parsed.codes == 1 and parsed.periods_done == 2 + 5
    assert parsed.ks_block == 0 and parsed.ks_bit == 52 and parsed.match == match
    assert parsed.noise_mean[0] == float32_truncated(mean) and parsed.peak[0] == float32_truncated(max(power))
    beat0 = int.from_bytes(result.record[:16], "little")
    assert beat0 >> 58 & 1 == 1 and beat0 >> 59 & 1 == match and beat0 >> 105 & 0x7F == 52
    assert int.from_bytes(result.record[32:48], "little") == 0
    taps = 128 if spacing == SPACING_HALF else 64
    decoded_i = codes[0][0]
    assert len(decoded_i) == taps
    if fmt == FORMAT_RAW:
        assert decoded_i == result.taps[0]


@pytest.mark.parametrize("delay", [20.3, 2.0, 60.75])
def test_window_first_path(delay):
    # A pulse-shaped single path in the window: the TOA lands within 1/32 chip, and a path at
    # the window's edges finds no tap outside it
    taps = np.arange(64)
    amplitude = 3.0e6 * np.exp(0.7j)
    ontime = np.round(amplitude * raised_cosine(taps - delay))
    midchip = np.round(amplitude * raised_cosine(taps + 0.5 - delay))
    estimator = FirstPathEstimator(factor=24.0, window_chips=32, fixed_point=True)
    path = estimator.estimate_window(ontime, midchip, 10.0)
    assert abs(path.delay - 64 * delay) <= 2


def test_commit_checks():
    config = Config(code_length=31, code_count=1, periods=8, fmt=FORMAT_TAP_FLOAT)
    scramble = ScrambleSet(enable=True, periodic=1, burst=1)
    # The periodic record is 176 bytes, the scrambled one 320
    assert largest_record(config, ScrambleSet()) == 176 and largest_record(config, scramble) == 320
    half = Config(code_length=255, code_count=1, periods=8, fmt=FORMAT_RAW, tap_spacing=SPACING_HALF)
    assert largest_record(half, scramble) == 16 * (3 + 9 * 32)
    assert scramble_commit_errors(config, scramble, 176) == ["stride"]
    assert scramble_commit_errors(config, scramble, 320) == []
    assert scramble_commit_errors(config, ScrambleSet(enable=False), 176) == []
    assert "burst" in scramble_commit_errors(config, ScrambleSet(enable=True, periodic=1, burst=0), 320)
    assert "burst" in scramble_commit_errors(config, ScrambleSet(enable=True, periodic=1, burst=65537), 320)
    assert scramble_commit_errors(config, ScrambleSet(enable=True, periodic=1, burst=65536), 320) == []
    assert "noise window" in scramble_commit_errors(config, ScrambleSet(noise_start=57, noise_log2=3), 320)
    assert scramble_commit_errors(config, ScrambleSet(noise_start=56, noise_log2=3), 320) == []
    tracking = Config(mode=1, code_length=31, periods=8, fmt=FORMAT_TAP_FLOAT)
    assert "periodic count" in scramble_commit_errors(tracking, ScrambleSet(enable=True, periodic=0), 320)
    assert scramble_commit_errors(config, ScrambleSet(enable=True, periodic=0), 320) == []


def test_window_edges():
    # The specification's examples: a lone noise-free path at tap 0 reads 11/64 chip late, and one
    # at tap 63.5 gains a false earlier path about 3.4 chips before it
    taps = np.arange(64)
    amplitude = 3.0e6 * np.exp(0.7j)
    estimator = FirstPathEstimator(factor=24.0, window_chips=32, fixed_point=True)
    for delay, late in ((0.0, 11), (63.5, None)):
        ontime = np.round(amplitude * raised_cosine(taps - delay))
        midchip = np.round(amplitude * raised_cosine(taps + 0.5 - delay))
        path = estimator.estimate_window(ontime, midchip, 10.0)
        if late is not None:
            assert path.delay - 64 * delay == late and not path.earlier_path
        else:
            assert path.earlier_path and round((64 * delay - path.delay) / 64, 1) == 3.4
