import numpy as np

from tbs_model import (FORMAT_TAP_FLOAT, GOLD7_TAPS, Channel, Config, Path, capture, capture_chips,
                       converter_samples, converter_words, gold_slot, mseq_slot, pack_words, parse_record)


def config(length=127, periods=4, **kwargs):
    cfg = Config(code_length=length, periods=periods, **kwargs)
    cfg.slots[0] = mseq_slot(7 if length == 127 else 5)
    return cfg


def test_single_path_end_to_end():
    cfg = config(floor_removal=1)
    words = converter_words(cfg.code(0), Channel(paths=[Path(9.0, 50 - 30j)]), 127 * 4 // 2 + 4)
    result = capture(cfg, words=words)
    assert len(result) == 1
    r_i, r_q, m_i, m_q = result[0].taps[0]
    expected = 128 * 4 * 4 * np.array([50, -30])
    assert np.count_nonzero(r_i) == 1 and (r_i[9], r_q[9]) == tuple(expected)
    header, codes = parse_record(result[0].record)
    assert codes[0][0] == list(r_i) and codes[0][1] == list(r_q)
    assert header.flags == 1 << 6 and header.timestamp == 0 and header.periods_done == 4


def test_words_and_chips_agree():
    cfg = config(periods=3)
    channel = Channel(paths=[Path(2.3, 40.0), Path(5.7, -20 + 25j)], noise_rms=6.0, seed=4)
    samples = converter_samples(cfg.code(0), channel, 4 * 400)
    by_words = capture(cfg, words=pack_words(samples))

    def clamp(v):
        return np.clip(v.real, -511, 511) + 1j * np.clip(v.imag, -511, 511)

    by_chips = capture(cfg, chips=(clamp(4 * samples[0::2]), clamp(4 * samples[1::2])))
    assert len(by_words) == len(by_chips) == 2
    for a, b in zip(by_words, by_chips):
        assert all(np.array_equal(x, y) for x, y in zip(a.bins, b.bins))
    direct = capture_chips(cfg, clamp(4 * samples[0:2 * 381:2]), clamp(4 * samples[1:2 * 381:2]))
    assert direct.record[32:] == by_words[0].record[32:]


def test_tap_float_decodes_within_half_ulp():
    cfg = config(fmt=FORMAT_TAP_FLOAT)
    channel = Channel(paths=[Path(4.4, 60.0), Path(7.1, 30j)], noise_rms=10.0, seed=1)
    result = capture(cfg, words=converter_words(cfg.code(0), channel, 300))[0]
    _, codes = parse_record(result.record)
    values_i, values_q, exponents = codes[0]
    r_i, r_q, _, _ = result.taps[0]
    for v, t, e in zip(values_i + values_q, list(r_i) + list(r_q), exponents + exponents):
        assert 2 * abs(v - t) <= 2 ** e


def test_two_gold_codes():
    cfg = Config(code_length=127, code_count=2, periods=2)
    cfg.slots[0] = gold_slot(7, *GOLD7_TAPS, seed_a=1, seed_b=3)
    cfg.slots[1] = gold_slot(7, *GOLD7_TAPS, seed_a=1, seed_b=77)
    paths = [Path(3.0, 40.0)]
    signal = converter_samples(cfg.code(0), Channel(paths=paths), 600)
    signal = signal + converter_samples(cfg.code(1), Channel(paths=[Path(11.0, 30.0)]), 600)
    result = capture(cfg, words=pack_words(signal))[0]
    first, second = result.taps[0][0], result.taps[1][0]
    assert first.argmax() == 3 and second.argmax() == 11
    header, codes = parse_record(result.record)
    assert header.codes == 2 and codes[1][0] == list(second)


def test_time_gap_and_clips():
    cfg = config(length=31, periods=2)
    channel = Channel(paths=[Path(0.0, 200.0)])
    words = converter_words(cfg.code(0), channel, 80)
    valid = np.ones(words.size, dtype=bool)
    valid[10] = False
    result = capture(cfg, words=words, valid=valid, run_start_cycle=2, time_origin=1000)
    assert result[0].header.timestamp == 1000 + 128 * 2
    assert result[0].header.flags & 0b10
    # Every on-chip sample is +/-200 and clips at the converter, then at the ingress clamp
    assert result[0].header.clips > 0
    clean = capture(cfg, words=words, run_start_cycle=2)
    assert not clean[0].header.flags & 0b10


def test_config_from_registers():
    regs = {
        0x100: 0, 0x104: 31, 0x108: 2, 0x10C: 0x10000, 0x110: 1, 0x114: 0b0101, 0x11C: (6 << 16) | 40,
        0x120: 0x01020304, 0x124: 0x8000_0000, 0x128: 0x0000_1000, 0x12C: 2, 0x130: 0x4000_0000,
        0x138: (0xFFE << 16) | 0x005, 0x140: 0x0010_0C80,
        0x200: 0, 0x204: (5 << 24) | (1 << 10) | 0b10010,
        0x210: 2, 0x21C: 1000, 0x1000 + 4 * 62: (0b01 << 16) | (0b11 << 18),
    }
    cfg = Config.from_registers(regs)
    assert (cfg.code_length, cfg.code_count, cfg.periods, cfg.fmt, cfg.floor_removal) == (31, 2, 65536, 1, 5)
    assert (cfg.noise_start, cfg.noise_log2) == (40, 6)
    assert (cfg.fp_factor, cfg.fp_window) == (12.5, 16)
    assert (cfg.run.dc_offset_i, cfg.run.dc_offset_q) == (5, -2)
    assert cfg.run.timing_step == (2 << 32) | 0x1000 and cfg.run.timing_phase == 1 << 30
    assert cfg.run.carrier_freq == 0x01020304 and cfg.run.carrier_phase == 1 << 31
    assert np.array_equal(cfg.code(0), mseq_slot(5).chips(31))
    # Memory slot 1 starts at chip 1000, and word 62 holds chips 992..1007
    assert list(cfg.code(1)[:3]) == [1, -1, 0] and cfg.slots[1].mem_base == 1000
    assert Config.from_registers({}).fp_factor == 24.0


def test_code_memory_write_refusal():
    from tbs_model import code_memory_write_refused, memory_slot
    with_memory = config()
    with_memory.code_count = 2
    with_memory.slots[1] = memory_slot(0)
    dropped = config()
    dropped.slots[1] = memory_slot(0)
    idle = dict(run_active=False, armed=False)
    # Slot 1 outside K = 1 counts for nothing, and an idle block takes every write
    assert not code_memory_write_refused(dropped, dropped, run_active=True, armed=False)
    assert not code_memory_write_refused(with_memory, with_memory, **idle)
    # K = 2 to K = 1 in a run: refused while a K = 2 capture lives, taken after
    assert code_memory_write_refused(dropped, dropped, run_active=True, armed=False, live=[with_memory])
    assert code_memory_write_refused(dropped, dropped, **idle, live=[with_memory])
    # A committed run-level change: the run set in force still holds the memory slot
    assert code_memory_write_refused(dropped, with_memory, run_active=True, armed=False)
    assert not code_memory_write_refused(dropped, with_memory, **idle)
    # Armed
    assert code_memory_write_refused(with_memory, dropped, run_active=False, armed=True)
    assert not code_memory_write_refused(dropped, dropped, run_active=False, armed=True)
