import numpy as np

from tbs_model.compress import FORMAT_BLOCK_FLOAT, FORMAT_RAW, FORMAT_TAP_FLOAT
from tbs_model.record import (CodeResult, Header, pack_record, pack_stub, parse_record, payload_beats,
                              record_bytes)


def test_sizes():
    assert payload_beats(FORMAT_RAW, 127) + 3 == 75
    assert payload_beats(FORMAT_RAW, 15) + 3 == 12
    assert payload_beats(FORMAT_TAP_FLOAT, 1023) == 256
    assert payload_beats(FORMAT_BLOCK_FLOAT, 17) == 8
    assert record_bytes(FORMAT_RAW, 255, 4) == 16 * (2 + 4 + 4 * 9 * 16)


def header():
    return Header(sequence=0x11223344, length=0x3FF, codes=1, fmt=FORMAT_RAW, mode=1, periods_done=65536,
                  flags=0xA5, dropped_before=70000, timestamp=0x0102030405060708, slips=0xBEEF,
                  discarded_before=3, clips=0xCAFEF00D)


def test_header_bytes():
    code = CodeResult(tap_i=[0] * 0x3FF, tap_q=[0] * 0x3FF, toa=0x55, noise_mean=3, peak=1 << 40)
    data = pack_record(header(), [code])
    assert data[0:4] == bytes([0x44, 0x33, 0x22, 0x11])
    assert data[4] == 0xFF and data[5] == 0x03
    assert data[6] == 0x01 | (FORMAT_RAW << 4) and data[7] == 0x01
    assert data[8:11] == bytes([0x00, 0x00, 0x01])
    assert data[12] == 0xA5
    assert data[14:16] == bytes([0xFF, 0xFF])
    assert data[16:24] == bytes(range(8, 0, -1))
    assert data[24:26] == bytes([0xEF, 0xBE]) and data[26:28] == bytes([3, 0])
    assert data[28:32] == bytes([0x0D, 0xF0, 0xFE, 0xCA])
    assert data[32:40] == bytes([0x55] + [0] * 7)
    assert int.from_bytes(data[40:44], "little") == 0x40400000
    assert int.from_bytes(data[44:48], "little") == (127 + 40) << 23


def test_raw_layout():
    tap_i = [0x123456789 if i == 0 else i for i in range(17)]
    tap_q = [-1] + [0] * 16
    h = Header(sequence=0, length=17, codes=1, fmt=FORMAT_RAW, mode=0, periods_done=1)
    data = pack_record(h, [CodeResult(tap_i=tap_i, tap_q=tap_q)])[48:]
    assert len(data) == 18 * 16
    bits = int.from_bytes(data[:144], "little")
    assert bits & (2 ** 36 - 1) == 0x123456789
    assert (bits >> 36) & (2 ** 36 - 1) == 2 ** 36 - 1
    assert (bits >> 72 * 15) & (2 ** 36 - 1) == 15
    assert int.from_bytes(data[144:], "little") == 16
    _, codes = parse_record(pack_record(h, [CodeResult(tap_i=tap_i, tap_q=tap_q)]))
    assert codes[0][0] == tap_i and codes[0][1] == tap_q


def test_tap_float_layout():
    h = Header(sequence=0, length=5, codes=1, fmt=FORMAT_TAP_FLOAT, mode=0, periods_done=1)
    data = pack_record(h, [CodeResult(tap_i=[16382, 0, 0, 0, -1], tap_q=[21, 0, 0, 0, 4095])])[48:]
    assert len(data) == 32
    word0 = int.from_bytes(data[0:4], "little")
    assert word0 == (3 << 26) | (3 << 13) | 2048
    word4 = int.from_bytes(data[16:20], "little")
    assert word4 == (4095 << 13) | 0x1FFF
    assert data[20:32] == bytes(12)


def test_block_float_layout():
    h = Header(sequence=0, length=16, codes=1, fmt=FORMAT_BLOCK_FLOAT, mode=0, periods_done=1)
    tap_i = [8192] + [0] * 14 + [-4]
    data = pack_record(h, [CodeResult(tap_i=tap_i, tap_q=[0] * 15 + [6])])[48:]
    bits = int.from_bytes(data, "little")
    assert (bits >> 416) & 0x1F == 2
    assert bits & 0x1FFF == 2048
    assert (bits >> (26 * 15)) & 0x1FFF == 0x1FFF
    assert (bits >> (26 * 15 + 13)) & 0x1FFF == 2
    assert bits >> 421 == 0


def test_parse_round_trip_and_stub():
    rng = np.random.default_rng(8)
    for fmt in (FORMAT_RAW, FORMAT_TAP_FLOAT, FORMAT_BLOCK_FLOAT):
        taps = [[int(v) for v in rng.integers(-(1 << 34), 1 << 34, size=37)] for _ in range(4)]
        h = Header(sequence=9, length=37, codes=2, fmt=fmt, mode=0, periods_done=4)
        parsed, codes = parse_record(pack_record(h, [CodeResult(taps[0], taps[1]), CodeResult(taps[2], taps[3])]))
        assert (parsed.length, parsed.codes, parsed.fmt, parsed.periods_done) == (37, 2, fmt, 4)
        for (values_i, values_q, exponents), tap_i, tap_q in zip(codes, taps[0::2], taps[1::2]):
            for v, t, e in zip(values_i + values_q, tap_i + tap_q, exponents + exponents):
                assert abs(v - t) <= (2 ** e) // 2
    stub = pack_stub(Header(sequence=1, length=37, codes=2, fmt=FORMAT_RAW, mode=0, periods_done=4))
    assert len(stub) == 16 * 4
    parsed, codes = parse_record(stub)
    assert parsed.flags == 1 << 5 and codes == [] and parsed.toa == [0, 0]


def test_missed_periods_and_flag_8():
    fields = header()
    fields.missed = 40000
    fields.flags = 1 << 8
    data = pack_record(fields, [CodeResult(tap_i=[0] * 0x3FF, tap_q=[0] * 0x3FF)])
    beat0 = int.from_bytes(data[0:16], "little")
    assert (beat0 >> 81) & 0x7FFF == 32767
    assert (beat0 >> 104) & 1 == 1
    assert (beat0 >> 96) & 0xFF == 0
    assert (beat0 >> 64) & 0x1FFFF == 65536

    fields.missed = 5
    parsed, _ = parse_record(pack_record(fields, [CodeResult(tap_i=[0] * 0x3FF, tap_q=[0] * 0x3FF)]))
    assert parsed.missed == 5 and parsed.flags == 1 << 8 and parsed.periods_done == 65536
