"""Checks of the top-level testbench's own pieces against the model, without a simulator.

Run with: python3 -m pytest dv/top/environment_check.py
"""

import random
import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent / "model")]

import programs  # noqa: E402
import records  # noqa: E402
import stimulus  # noqa: E402
from axi_memory import ReadyPattern  # noqa: E402
from expected import RunModel, config_from  # noqa: E402
from tbs_model import (Channel, Header, Path as ModelPath, block_float, capture, converter_words,  # noqa: E402
                       pack_record, pack_stub, tap_float, unpack_words)
from tbs_model.record import CodeResult  # noqa: E402


def random_taps(rng, length, bits):
    limit = 1 << (bits - 1)
    return ([int(v) for v in rng.integers(-limit, limit, length)], [int(v) for v in rng.integers(-limit, limit, length)])


@pytest.mark.parametrize("fmt", [records.RAW, records.TAP_FLOAT, records.BLOCK_FLOAT])
@pytest.mark.parametrize("length", [15, 16, 31, 61, 100, 255, 1023])
def test_parser_reads_the_models_records(fmt, length):
    rng = np.random.default_rng(length * 7 + fmt)
    codes = 1 + length % 4
    results = []
    for code in range(codes):
        bits = int(rng.integers(4, 36))
        tap_i, tap_q = random_taps(rng, length, bits)
        results.append(CodeResult(tap_i, tap_q, toa=int(rng.integers(0, 1 << 63)), noise_mean=int(rng.integers(0, 1 << 40)),
                                  peak=int(rng.integers(0, 1 << 60))))
    missed = (0, 1, 32767, 40000)[length % 4]
    header = Header(sequence=123456, length=length, codes=codes, fmt=fmt, mode=0, periods_done=65536,
                    flags=0b111000101, missed=missed, dropped_before=7, timestamp=(1 << 50) + 12345, slips=3,
                    discarded_before=9, clips=99)
    data = pack_record(header, results)
    parsed, payloads = records.parse(data)
    assert parsed.size() == len(data)
    assert (parsed.sequence, parsed.length, parsed.codes, parsed.fmt, parsed.periods, parsed.flags) == \
        (123456, length, codes, fmt, 65536 & 0x1FFFF, 0b111000101)
    assert parsed.missed == min(missed, 32767)
    assert "miss_run" in parsed.flag_names()
    assert (parsed.dropped, parsed.timestamp, parsed.slips, parsed.discarded, parsed.clips) == \
        (7, (1 << 50) + 12345, 3, 9, 99)
    assert parsed.reserved == 0
    for result, payload in zip(results, payloads):
        assert payload.padding_clean
        if fmt == records.RAW:
            assert payload.mantissa_i == result.tap_i and payload.mantissa_q == result.tap_q
        elif fmt == records.TAP_FLOAT:
            assert [(e, i, q) for e, i, q in zip(payload.exponent, payload.mantissa_i, payload.mantissa_q)] == \
                tap_float(result.tap_i, result.tap_q)
        else:
            blocks = block_float(result.tap_i, result.tap_q)
            flat = [(e, i, q) for e, pairs in blocks for i, q in pairs]
            assert list(zip(payload.exponent, payload.mantissa_i, payload.mantissa_q)) == flat
        decoded_i, decoded_q = payload.decoded()
        for exponent, got_i, got_q, raw_i, raw_q in zip(payload.exponent, decoded_i, decoded_q, result.tap_i,
                                                        result.tap_q):
            half = (1 << exponent) // 2
            assert abs(got_i - raw_i) <= half and abs(got_q - raw_q) <= half


def test_parser_reads_a_stub():
    header = Header(sequence=5, length=63, codes=2, fmt=records.RAW, mode=0, periods_done=4, flags=1 << 6)
    data = pack_stub(header)
    parsed, payloads = records.parse(data)
    assert parsed.stub and payloads == [] and parsed.size() == len(data) == 4 * records.BEAT
    assert all(word.toa == 0 and word.noise_mean == 0 and word.peak == 0 for word in parsed.code_words)


def test_run_model_matches_the_models_capture():
    """Our capture-by-capture walk gives the same records as the model's own run."""
    slots = [programs.mseq(5, seed=3), programs.gold(5, 0b10010, 0b11110, 1, 5)]
    # A 4-chip search-back window lets N = 31 get a TOA
    registers = programs.capture_registers(31, slots, periods=3, fmt=records.TAP_FLOAT, floor=1, noise_start=4,
                                           noise_log2=3, extra={0x140: 0x0004_1800})
    config = config_from(registers)
    code = programs.codes_of(slots, 31)[0]
    words = stimulus.channel_words(code, [(2.5, 40 + 5j), (9.0, -20j)], 400, noise_rms=3.0, seed=2)
    valid = stimulus.valid_with_gaps(np.random.default_rng(3), words.size, 0.05)
    reference = capture(config, words=words, valid=valid, run_start_cycle=5, captures=6, time_origin=128 * 40,
                        estimate_toa=True)
    walk = RunModel(stimulus.Stream(words, valid, origin=100), run_start=105, time_zero=60,
                    settings=config.run).captures(config, 0, 6)
    assert len(walk) == len(reference) == 6
    for ours, theirs in zip(walk, reference):
        assert ours.record == theirs.record
    assert all(code.toa_computed and code.toa for capture_ in walk for code in capture_.codes)


def test_one_transmitter_matches_the_model():
    code = programs.codes_of([programs.mseq(6)], 63)[0]
    channel = Channel(paths=[ModelPath(3.25, 30 + 4j), ModelPath(8.0, -9j)], noise_rms=2.0, seed=4,
                      carrier_offset_hz=1e5)
    assert np.array_equal(stimulus.transmitters([(code, channel)], 300, noise_rms=2.0, seed=4),
                          converter_words(code, channel, 300))


@pytest.mark.parametrize("fraction", [0.07, 0.29, 0.59, 0.8])
def test_ready_quota_meets_its_fraction_in_every_window(fraction):
    pattern = ReadyPattern.for_fraction(random.Random(1), fraction)
    ready = np.array([pattern.next(cycle) for cycle in range(20_000)])
    windows = np.convolve(ready, np.ones(1024, dtype=int), mode="valid")
    assert windows.min() >= fraction * 1024


def test_full_scale_words_reach_the_rails():
    code = programs.codes_of([programs.mseq(4)], 15)[0]
    values = unpack_words(stimulus.full_scale_words(code, 30))
    assert set(values.real.astype(int)) == {-128, 127} and set(values.imag.astype(int)) == {-128, 127}


@pytest.mark.parametrize("length, window, computed", [(63, 39, True), (63, 40, True), (88, 100, True),
                                                      (87, 100, True), (31, 32, True), (15, 64, True)])
def test_toa_window_rules(length, window, computed):
    from tbs_model import FirstPathEstimator, capture_chips

    # Window values above 64 act as 64, and a window longer than the code wraps round the CIR
    chips = programs.ternary_code(np.random.default_rng(length), length, zeros=0.0)
    registers = programs.capture_registers(length, [programs.memory(0)], periods=2,
                                           extra={0x140: (window << 16) | 0x1800, **programs.code_memory_registers(chips)})
    config = config_from(registers)
    rng = np.random.default_rng(7)
    ontime = rng.integers(-300, 300, 2 * length) + 1j * rng.integers(-300, 300, 2 * length)
    midchip = rng.integers(-300, 300, 2 * length) + 1j * rng.integers(-300, 300, 2 * length)
    result = capture_chips(config, ontime, midchip, timestamp=128 * 1000, estimate_toa=True)
    code = result.codes[0]
    assert code.toa_computed == computed
    assert bool(result.header.flags & records.FLAG_NO_TOA) != computed
    if computed:
        estimator = FirstPathEstimator(factor=24.0, window_chips=min(window, 64), fixed_point=True)
        taps = result.taps[0]
        path = estimator.estimate(taps[0] + 1j * taps[1], taps[2] + 1j * taps[3], code.noise_mean)
        assert code.toa == 128 * 1000 + int(path.delay)
    else:
        assert code.toa == 0


@pytest.mark.parametrize("rotation", [1, 64, 200])
def test_advanced_memory_code_turns_the_cir(rotation):
    # The tracking limit test reads each slot's CIR turned back by the slot's rotation
    from tbs_model.tracking import floor_removed_taps

    code = np.asarray(programs.mseq(8).chips(255))
    placed = np.zeros(1024, dtype=int)
    placed[(780 + np.arange(255)) % 1024] = np.roll(code, -rotation)
    values = programs.code_memory_registers(placed)
    [chips] = programs.codes_of([programs.memory(780)], 255, values)
    rng = np.random.default_rng(rotation)
    bins = tuple(rng.integers(-5000, 5000, 255) for _ in range(4))
    assert np.array_equal(floor_removed_taps(bins, chips), np.roll(floor_removed_taps(bins, code), rotation))


def test_back_to_back_captures_add_up_to_one_long_capture():
    # The tracking limit test judges use case 1 on sums of consecutive records
    from dataclasses import replace

    from track_env import Drift

    drift = Drift(40.0, 250e3, length=63, periods=4, captures=8, pull_in_periods=400)
    words, _ = drift.words()
    short = drift.run_model(words)
    [long] = replace(drift, periods=32, captures=1).run_model(words).captures
    assert [capture.first_period for capture in short.captures] == [long.first_period + 4 * k for k in range(8)]
    for rail in range(4):
        assert np.array_equal(sum(capture.bins[rail] for capture in short.captures), long.bins[rail])
