"""Compressor testbench: tap pairs in, record beats out, checked against compression_model."""

import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import compression_model as model
from tbs_structs import (CAPTURE_CFG_FIELDS, CONTEXTS, NOISE_RESULT_FIELDS, PAYLOAD_BEAT_FIELDS,
                         TAP_PAIR_FIELDS, pack, pack_array, unpack)

CLOCK_NS = 2.778
TAP_MIN, TAP_MAX = -(1 << 35), (1 << 35) - 1
# The specification's bound from a code's last tap pair to its noise mean
NOISE_LATENCY_MAX = 64


class Capture:
    """One capture as the post-correlator would send it: on-time and mid-chip taps per code."""

    def __init__(self, tag, fmt, length, codes, noise_start=0, noise_log2=4, floor=None,
                 taps=None, rng=None, spacing=model.CHIP_SPACING, midchip=None):
        self.tag, self.fmt, self.length, self.spacing = tag, fmt, length, spacing
        self.noise_start, self.noise_log2 = noise_start, noise_log2
        self.scrambled = False
        self.committed_length = length
        self.scramble_cfg = {}
        self.taps = taps or [[random_tap(rng) for _ in range(length)] for _ in range(codes)]
        self.midchip = midchip or [[random_tap(rng) if rng else (0, 0) for _ in range(length)]
                                   for _ in self.taps]
        self.floor = floor or [rng.random() < 0.5 if rng else False for _ in self.taps]
        for code_taps in self.taps + self.midchip:
            assert len(code_taps) == length
            assert all(TAP_MIN <= v <= TAP_MAX for tap in code_taps for v in tap), "tap range"

    def cfg(self):
        values = {"code_length": self.committed_length, "code_count": len(self.taps),
                  "format": self.fmt, "noise_start": self.noise_start,
                  "noise_log2": self.noise_log2, "periods": 2, "tap_spacing": self.spacing}
        values.update(self.scramble_cfg)
        return values

    def pairs(self, rng):
        """Flat tap_pair_t words in order. Taps past the code's end carry noise."""
        words = []
        for code, (taps, mid) in enumerate(zip(self.taps, self.midchip)):
            for index in range(0, self.length, 2):
                upper = index + 1 < self.length
                if upper:
                    high, mid_high = taps[index + 1], mid[index + 1]
                elif rng is not None:
                    high, mid_high = random_tap(rng), random_tap(rng)
                else:
                    high, mid_high = (0, 0), (0, 0)
                code_last = index + 2 >= self.length
                fields = {
                    "ontime0_i": taps[index][0], "ontime0_q": taps[index][1],
                    "ontime1_i": high[0], "ontime1_q": high[1],
                    "midchip0_i": mid[index][0], "midchip0_q": mid[index][1],
                    "midchip1_i": mid_high[0], "midchip1_q": mid_high[1],
                    "index": index, "upper_valid": int(upper), "code": code,
                    "code_last": int(code_last),
                    "capture_last": int(code_last and code == len(self.taps) - 1),
                    "floor_applied": int(self.floor[code]), "scrambled": int(self.scrambled),
                    "tag": self.tag,
                }
                words.append(pack(TAP_PAIR_FIELDS, fields))
        return words

    def record_taps(self, code):
        return model.record_taps(self.taps[code], self.midchip[code], self.spacing)

    def window(self):
        if self.scrambled:
            return self.scramble_cfg["scramble_noise_start"], self.scramble_cfg["scramble_noise_log2"]
        return self.noise_start, self.noise_log2

    def expected_noise(self):
        """(tag, code, integer noise mean) of every code, in order."""
        return [(self.tag, code, model.noise_mean(taps, *self.window()))
                for code, taps in enumerate(self.taps)]

    def expected_beats(self):
        beats = []
        for code, taps in enumerate(self.taps):
            if self.scrambled:
                noise, peak, match = model.scrambled_statistics(
                    taps, *self.window(), self.scramble_cfg["scramble_match_factor"])
            else:
                noise, peak = model.code_statistics(taps, self.noise_start, self.noise_log2)
                match = 0
            payload = model.code_payload(self.fmt, self.record_taps(code))
            for position, data in enumerate(payload):
                last = position == len(payload) - 1
                beats.append({
                    "data": data, "code": code, "code_last": int(last),
                    "capture_last": int(last and code == len(self.taps) - 1),
                    "floor_applied": int(self.floor[code]), "tag": self.tag,
                    "noise_mean": noise if last else 0, "peak_power": peak if last else 0,
                    "match": match if last else 0,
                })
        return beats


def scrambled_capture(tag, fmt, rng, spacing=model.CHIP_SPACING, noise_start=None,
                      noise_log2=None, factor=None, taps=None):
    """A scrambled capture: one code of 64 window taps whatever N is, no floor removal, and the
    statistics' window and match factor from the context's scrambler fields. The context's own
    N and periodic noise window are random, so that a design reading them fails."""
    if noise_log2 is None:
        noise_log2 = rng.randint(0, 6)
    if noise_start is None:
        noise_start = rng.randint(0, model.SCRAMBLED_TAPS - (1 << noise_log2))
    capture = Capture(tag, fmt, model.SCRAMBLED_TAPS, 1, noise_start=rng.randint(0, 40),
                      noise_log2=rng.randint(0, 9), floor=[False], rng=rng, spacing=spacing,
                      taps=taps)
    capture.scrambled = True
    capture.committed_length = rng.choice([15, 31, 100, 127, 255, 1023])
    capture.scramble_cfg = {
        "scramble_enable": 1, "scramble_noise_start": noise_start,
        "scramble_noise_log2": noise_log2,
        "scramble_match_factor": rng.randint(0, 0xFFFF) if factor is None else factor,
        "scramble_window_start": rng.randrange(1024), "scramble_counter": rng.getrandbits(128),
    }
    return capture


def random_tap(rng):
    def value():
        bits = rng.randint(0, 35)
        return max(TAP_MIN, min(TAP_MAX, rng.randint(-(1 << bits), (1 << bits) - 1)))
    return value(), value()


def boundary_values():
    """Values on both sides of every point where the exponent or the rounding changes."""
    values = {0, 1, -1, TAP_MIN, TAP_MAX, TAP_MIN + 1, TAP_MAX - 1}
    for exponent in range(26):
        scale = 1 << exponent
        half = scale // 2
        for centre in (4095 * scale + half, -4096 * scale - half, 4096 * scale, -4096 * scale,
                       4095 * scale, 2048 * scale + half, -2048 * scale - half):
            for delta in (-2, -1, 0, 1, 2):
                candidate = centre + delta
                if TAP_MIN <= candidate <= TAP_MAX:
                    values.add(candidate)
    return sorted(values)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.contexts = [{} for _ in range(CONTEXTS)]
        self.expected = []
        self.received = 0
        self.got = []
        self.idle_in = 0.0
        self.stall_out = 0.0
        self.input_blocked = 0
        self.cycle = 0
        self.first_beat_cycle = None
        self.last_beat_cycle = 0
        self.beat_gaps = 0
        self.noise_expected = []
        self.noise_received = 0
        self.code_ends = []
        self.noise_latency_max = 0
        self.noise_errors = []

    async def start(self):
        self.dut.postcorr_compressor_valid.value = 0
        self.dut.postcorr_compressor_taps.value = 0
        self.dut.readout_compressor_ready.value = 0
        self.dut.control_ctx_cfg.value = 0
        self.dut.rst_n.value = 0
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await ClockCycles(self.dut.clk, 3)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self._count())

    async def _count(self):
        """Cycle count, and the noise means the compressor sends the first-path estimator."""
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if not int(self.dut.rst_n.value) or not int(self.dut.compressor_firstpath_noise_valid.value):
                continue
            got = unpack(NOISE_RESULT_FIELDS, int(self.dut.compressor_firstpath_noise.value))
            index = self.noise_received
            self.noise_received += 1
            if index >= len(self.noise_expected):
                self.noise_errors.append(f"noise mean {got} with none expected")
                continue
            tag, code, mean = self.noise_expected[index]
            if (got["tag"], got["code"], got["mean"]) != (tag, code, mean):
                self.noise_errors.append(f"noise mean {index}: got tag {got['tag']} code "
                                         f"{got['code']} {got['mean']:#x}, want tag {tag} code "
                                         f"{code} {mean:#x}")
            if index < len(self.code_ends):
                latency = self.cycle - self.code_ends[index]
                self.noise_latency_max = max(self.noise_latency_max, latency)
                if latency > NOISE_LATENCY_MAX:
                    self.noise_errors.append(f"noise mean {index} {latency} cycles after its code")
            else:
                self.noise_errors.append(f"noise mean {index} before its code's last pair was taken")

    def forget(self):
        """Drop every expectation, as a reset does."""
        self.expected = []
        self.received = 0
        self.noise_expected = []
        self.noise_received = 0
        self.code_ends = []

    def configure(self, capture):
        self.contexts[capture.tag] = capture.cfg()
        self.dut.control_ctx_cfg.value = pack_array(CAPTURE_CFG_FIELDS, self.contexts)

    async def drive(self, words):
        """Send tap pairs with random idle cycles; returns when the last one is taken."""
        pending = list(words)
        presenting = False
        ready_seen = False
        while pending or presenting:
            await FallingEdge(self.dut.clk)
            if presenting and ready_seen:
                if unpack(TAP_PAIR_FIELDS, pending.pop(0))["code_last"]:
                    self.code_ends.append(self.cycle)
                presenting = False
            if not presenting and pending and self.rng.random() >= self.idle_in:
                self.dut.postcorr_compressor_taps.value = pending[0]
                presenting = True
            self.dut.postcorr_compressor_valid.value = int(presenting)
            ready_seen = bool(int(self.dut.compressor_postcorr_ready.value))
            if presenting and not ready_seen:
                self.input_blocked += 1
        self.dut.postcorr_compressor_valid.value = 0

    async def monitor(self, limit_cycles):
        """Take beats with random stalls and compare each with the next expected one."""
        waited = 0
        while self.received < len(self.expected):
            await FallingEdge(self.dut.clk)
            waited += 1
            assert waited < limit_cycles, (
                f"watchdog: {self.received} of {len(self.expected)} beats after {waited} cycles")
            ready = int(self.rng.random() >= self.stall_out)
            self.dut.readout_compressor_ready.value = ready
            if ready and int(self.dut.compressor_readout_valid.value):
                got = unpack(PAYLOAD_BEAT_FIELDS, int(self.dut.compressor_readout_beat.value))
                want = self.expected[self.received]
                assert got == want, self.describe(got, want)
                self.got.append(got)
                self.received += 1
                if self.first_beat_cycle is None:
                    self.first_beat_cycle = self.cycle
                elif self.cycle != self.last_beat_cycle + 1:
                    self.beat_gaps += 1
                self.last_beat_cycle = self.cycle
        await FallingEdge(self.dut.clk)
        self.dut.readout_compressor_ready.value = 1
        for _ in range(20):
            await FallingEdge(self.dut.clk)
            assert not int(self.dut.compressor_readout_valid.value), "beat after the last expected one"
        assert not self.noise_errors, "; ".join(self.noise_errors[:4])
        assert self.noise_received == len(self.noise_expected), (
            f"{self.noise_received} of {len(self.noise_expected)} noise means")

    def describe(self, got, want):
        lines = [f"beat {self.received} differs"]
        for name in want:
            if got[name] != want[name]:
                lines.append(f"  {name}: got {got[name]:#x} want {want[name]:#x}")
        return "\n".join(lines)

    async def run(self, captures, limit_cycles=None):
        words = []
        for capture in captures:
            self.configure(capture)
            words += capture.pairs(self.rng)
            self.expected += capture.expected_beats()
            self.noise_expected += capture.expected_noise()
        limit = limit_cycles or 50 * (len(self.expected) + len(words)) + 200
        driver = cocotb.start_soon(self.drive(words))
        await self.monitor(limit)
        await driver


def check_half_ulp(captures):
    """The decoded floats of the model lie within half an ulp of every tap."""
    for capture in captures:
        if capture.fmt == model.RAW:
            continue
        for code in range(len(capture.taps)):
            taps = capture.record_taps(code)
            for group in range(0, len(taps), 16):
                block = taps[group:group + 16]
                for i_value, q_value in block:
                    values = [v for tap in block for v in tap] if capture.fmt == model.BLOCK_FLOAT \
                        else [i_value, q_value]
                    exponent = model.exponent_of(values)
                    for v in (i_value, q_value):
                        error = abs(model.rne(v, exponent) * (1 << exponent) - v)
                        assert 2 * error <= (1 << exponent), (v, exponent)


def decode_and_check(beats, captures):
    """Decode the DUT's own float words and check each against its tap to half an ulp."""
    def mant(bits):
        return bits - 0x2000 if bits & 0x1000 else bits
    index = 0
    checked = 0
    for capture in captures:
        for code in range(len(capture.taps)):
            taps = capture.record_taps(code)
            count = model.beats_per_code(capture.fmt, len(taps))
            code_beats = beats[index:index + count]
            index += count
            if capture.fmt == model.RAW:
                continue
            for position, (i_value, q_value) in enumerate(taps):
                if capture.fmt == model.TAP_FLOAT:
                    word = (code_beats[position // 4]["data"] >> (32 * (position % 4))) & 0xFFFFFFFF
                    dec_i, dec_q, exponent = model.decode_float_word(word)
                else:
                    group = 0
                    for beat_number, beat in enumerate(code_beats[4 * (position // 16):4 * (position // 16) + 4]):
                        group |= beat["data"] << (128 * beat_number)
                    slot = position % 16
                    exponent = (group >> 416) & 0x1F
                    dec_i = mant((group >> (26 * slot)) & 0x1FFF) << exponent
                    dec_q = mant((group >> (26 * slot + 13)) & 0x1FFF) << exponent
                assert 2 * abs(dec_i - i_value) <= (1 << exponent), (i_value, dec_i, exponent)
                assert 2 * abs(dec_q - q_value) <= (1 << exponent), (q_value, dec_q, exponent)
                checked += 1
    return checked


CHIP, HALF = model.CHIP_SPACING, model.HALF_SPACING
FORMATS = (model.RAW, model.TAP_FLOAT, model.BLOCK_FLOAT)


def carry_blocks():
    """Half-chip blocks in which one tap rounds up across an exponent step (the carry cases of
    the design review's finding 9), at every position of the block, the other taps small."""
    ontime, midchip = [], []
    for exponent in range(1, 24):
        scale = 1 << exponent
        big = 4095 * scale + scale // 2 + (1 if exponent > 1 else 0)
        small = 21 * max(1, scale // 4)
        for position in range(16):
            block = [(small, -small + 1), (3, -small)] * 8
            block[position] = (big, small) if position % 3 else (-small, max(TAP_MIN, -big - scale))
            ontime += block[0::2]
            midchip += block[1::2]
    return ontime, midchip


@cocotb.test()
async def directed_carry_boundaries(dut):
    """Every exponent step and rounding tie in all three formats and both spacings, including
    I = 16382, Q = 21 as an on-time and as a mid-chip tap."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = bench.rng
    values = boundary_values()
    taps = [(16382, 21), (21, 16382), (-8193, 0), (0, -8193), (-16386, 5), (8191, -8192)]
    for value in values:
        taps.append((value, rng.choice(values)))
        taps.append((rng.randint(-5, 5), value))
    # The mid-chip taps are the same values in another order, so every value meets other
    # neighbours in a half-chip block
    midchip = taps[3:] + taps[:3]
    check_half_ulp([Capture(0, model.TAP_FLOAT, len(taps), 1, taps=[taps])])
    # The model itself: e = 3 with I = 2048 and Q = 3, and -8193 fits at e = 1 through the tie
    assert model.decode_float_word(model.float_word(16382, 21)) == (16384, 24, 3)
    assert model.decode_float_word(model.float_word(-8193, 0)) == (-8192, 0, 1)
    carry_ontime, carry_midchip = carry_blocks()
    # A twice-rounded block would decode the small taps wrongly: 21 at e = 3 is 24, not 16
    assert model.rne(21, 3) == 3 and model.rne(model.rne(21, 2), 1) == 2
    captures = []
    tag = 0
    for spacing in (CHIP, HALF):
        for fmt in (model.TAP_FLOAT, model.BLOCK_FLOAT, model.RAW):
            sources = [(taps, midchip)]
            if spacing == HALF:
                sources.append((carry_ontime, carry_midchip))
            for on_source, mid_source in sources:
                for start in range(0, len(on_source), 255):
                    chunk = on_source[start:start + 255]
                    mid_chunk = mid_source[start:start + 255]
                    if len(chunk) < 15:
                        chunk += [(0, 0)] * (15 - len(chunk))
                        mid_chunk += [(0, 0)] * (15 - len(mid_chunk))
                    captures.append(Capture(tag, fmt, len(chunk), 1, noise_start=0, noise_log2=8,
                                            taps=[chunk], midchip=[mid_chunk],
                                            floor=[tag % 2 == 0], spacing=spacing))
                    tag = (tag + 1) % CONTEXTS
    check_half_ulp(captures)
    bench.stall_out = 0.2
    bench.idle_in = 0.1
    for capture in captures:
        await bench.run([capture])
    checked = decode_and_check(bench.got, captures)
    assert checked > 0
    dut._log.info(f"{len(taps)} boundary taps and {len(carry_ontime)} carry-block taps in "
                  f"{len(captures)} captures, {bench.received} beats, {checked} float taps "
                  f"decoded within half an ulp")


@cocotb.test()
async def random_floats_bit_exact(dut):
    """Random taps over every magnitude, per-tap and block float, both spacings, random N and K."""
    bench = Bench(dut, 23)
    await bench.start()
    rng = bench.rng
    bench.stall_out = 0.3
    bench.idle_in = 0.2
    captures = []
    for number in range(24):
        fmt = model.TAP_FLOAT if number % 2 == 0 else model.BLOCK_FLOAT
        spacing = HALF if number % 4 >= 2 else CHIP
        length = rng.choice([15, 16, 17, 31, 32, 33, 63, 127, 128, rng.randint(15, 255)])
        codes = rng.randint(1, 4)
        captures.append(Capture(number % CONTEXTS, fmt, length, codes,
                                noise_start=rng.randint(0, length), noise_log2=rng.randint(0, 9),
                                rng=rng, spacing=spacing))
    check_half_ulp(captures)
    for group in range(0, len(captures), 4):
        await bench.run(captures[group:group + 4])
    checked = decode_and_check(bench.got, captures)
    dut._log.info(f"{len(captures)} captures, {bench.received} beats, {checked} taps decoded")


@cocotb.test()
async def raw_packing(dut):
    """Raw groups of 16 taps in 9 beats in both spacings, padded last group, odd N with
    upper_valid low."""
    bench = Bench(dut, 37)
    await bench.start()
    rng = bench.rng
    bench.stall_out = 0.25
    bench.idle_in = 0.1
    captures = []
    for spacing in (CHIP, HALF):
        for length in [15, 16, 17, 18, 31, 33, 47, 100, 129, 255]:
            captures.append(Capture(len(captures) % CONTEXTS, model.RAW, length,
                                    rng.randint(1, 3), noise_start=rng.randint(0, 20),
                                    noise_log2=rng.randint(0, 6), rng=rng, spacing=spacing))
    for group in range(0, len(captures), 4):
        await bench.run(captures[group:group + 4])
    dut._log.info(f"{len(captures)} captures, {bench.received} beats")


@cocotb.test()
async def half_chip_partial_blocks(dut):
    """Every last-block length that odd N gives in half-chip spacing (2, 6, 10 and 14 taps),
    in all formats, with noise in the absent taps of the last pair."""
    bench = Bench(dut, 43)
    await bench.start()
    rng = bench.rng
    bench.stall_out = 0.2
    bench.idle_in = 0.1
    lengths = [15, 17, 19, 21, 23, 25, 31, 127, 1023]
    assert {(2 * n) % 16 for n in lengths} == {2, 6, 10, 14}
    for length in lengths:
        captures = []
        for fmt in FORMATS:
            codes = 1 if length > 200 else rng.randint(1, 4)
            captures.append(Capture(len(captures), fmt, length, codes,
                                    noise_start=rng.randint(0, 10), noise_log2=rng.randint(0, 10),
                                    rng=rng, spacing=HALF))
        check_half_ulp(captures)
        start = len(bench.got)
        await bench.run(captures)
        checked = decode_and_check(bench.got[start:], captures)
        dut._log.info(f"N = {length}: last block {(2 * length) % 16} taps, {checked} float "
                      f"taps decoded")


@cocotb.test()
async def mixed_formats_back_to_back(dut):
    """Captures of different formats and tags follow each other with no gap."""
    bench = Bench(dut, 41)
    await bench.start()
    rng = bench.rng
    captures = []
    for number in range(12):
        captures.append(Capture(number % CONTEXTS, rng.choice(FORMATS), rng.randint(15, 70),
                                rng.randint(1, 2), noise_start=rng.randint(0, 10),
                                noise_log2=rng.randint(0, 5), rng=rng,
                                spacing=rng.choice([CHIP, HALF])))
    # Eight contexts at a time: the second call reuses four tags once their captures are drained
    await bench.run(captures[:8])
    await bench.run(captures[8:])
    bench.stall_out = 0.5
    bench.idle_in = 0.3
    await bench.run([Capture(tag, rng.choice(FORMATS), rng.randint(15, 40), 2, rng=rng,
                             spacing=rng.choice([CHIP, HALF])) for tag in rng.sample(range(8), 3)])


@cocotb.test()
async def spacing_changes_between_captures(dut):
    """Back-to-back captures of different contexts whose spacing alternates, every format
    pairing, first with no stall and then under backpressure, then the tags reused with the
    other spacing."""
    bench = Bench(dut, 47)
    await bench.start()
    rng = bench.rng
    for stall_out, idle_in in ((0.0, 0.0), (0.4, 0.2)):
        bench.stall_out, bench.idle_in = stall_out, idle_in
        for first_spacing in (CHIP, HALF):
            captures = []
            for tag in range(CONTEXTS):
                spacing = first_spacing if tag % 2 == 0 else 1 - first_spacing
                fmt = FORMATS[(tag + first_spacing) % 3]
                length = rng.choice([15, 16, 17, 31, 33, rng.randint(15, 64)])
                captures.append(Capture(tag, fmt, length, rng.randint(1, 3),
                                        noise_start=rng.randint(0, 8),
                                        noise_log2=rng.randint(0, 5), rng=rng, spacing=spacing))
            await bench.run(captures)
    dut._log.info(f"{bench.received} beats, input held {bench.input_blocked} cycles")


@cocotb.test()
async def half_chip_backpressure(dut):
    """Half-chip captures of every format under heavy readout stalls and input gaps."""
    bench = Bench(dut, 59)
    await bench.start()
    rng = bench.rng
    for stall_out, idle_in in ((0.7, 0.0), (0.5, 0.5), (0.9, 0.1)):
        bench.stall_out, bench.idle_in = stall_out, idle_in
        captures = [Capture(tag, FORMATS[tag % 3], rng.randint(15, 90), rng.randint(1, 4),
                            noise_start=rng.randint(0, 8), noise_log2=rng.randint(0, 6),
                            rng=rng, spacing=HALF) for tag in range(6)]
        await bench.run(captures)
    dut._log.info(f"{bench.received} beats")


@cocotb.test()
async def statistics_same_in_both_spacings(dut):
    """The same on-time taps in chip and half-chip spacing give the same noise means, peaks and
    noise results, whatever the mid-chip taps hold."""
    bench = Bench(dut, 61)
    await bench.start()
    rng = bench.rng
    bench.stall_out = 0.2
    results = {}
    for spacing in (CHIP, HALF):
        local = random.Random(5)
        captures = []
        for tag, fmt in enumerate(FORMATS):
            capture = Capture(tag, fmt, 63, 3, noise_start=4, noise_log2=5, rng=local,
                              spacing=spacing)
            # Mid-chip taps far larger than the on-time ones, so any leak shows in the peak
            capture.midchip = [[(TAP_MAX - rng.randint(0, 9), TAP_MIN + rng.randint(0, 9))
                                for _ in range(63)] for _ in capture.taps]
            captures.append(capture)
        start, noise_start = len(bench.got), bench.noise_received
        await bench.run(captures)
        results[spacing] = (
            [(beat["tag"], beat["code"], beat["noise_mean"], beat["peak_power"])
             for beat in bench.got[start:] if beat["code_last"]],
            bench.noise_received - noise_start)
    assert results[CHIP] == results[HALF], "statistics differ between the spacings"
    assert results[CHIP][1] == 9


@cocotb.test()
async def throughput(dut):
    """With a ready readout, float formats take a pair every cycle in both spacings, and raw
    sends a beat every cycle, holding the taps back in half-chip spacing."""
    bench = Bench(dut, 53)
    await bench.start()
    rng = bench.rng
    for spacing in (CHIP, HALF):
        for fmt in (model.TAP_FLOAT, model.BLOCK_FLOAT, model.RAW):
            capture = Capture(fmt, fmt, 255, 4, rng=rng, spacing=spacing)
            bench.input_blocked = 0
            bench.first_beat_cycle = None
            bench.beat_gaps = 0
            start = bench.cycle
            await bench.run([capture])
            elapsed = bench.last_beat_cycle - start
            span = bench.last_beat_cycle - bench.first_beat_cycle + 1
            pairs = 4 * 128
            beats = len(capture.expected_beats())
            dut._log.info(f"spacing {spacing} format {fmt}: {pairs} pairs, {beats} beats in "
                          f"{elapsed} cycles, first to last beat {span} cycles, input held "
                          f"{bench.input_blocked} cycles")
            if fmt == model.RAW:
                assert bench.beat_gaps == 0 and span == beats, (
                    f"raw sent {beats} beats over {span} cycles with {bench.beat_gaps} gaps")
                if spacing == HALF:
                    assert bench.input_blocked > 0, "raw half-chip output never held the taps"
            else:
                assert bench.input_blocked == 0, f"input held {bench.input_blocked} cycles"
                assert elapsed <= pairs + 32, f"{elapsed} cycles for {pairs} pairs"
    # The shortest codes back to back, where a code's last pair reaches the packer soonest after
    # its statistics are queued
    for spacing in (CHIP, HALF):
        for fmt in (model.TAP_FLOAT, model.BLOCK_FLOAT):
            captures = [Capture(4 + number, fmt, 15, 4, rng=rng, spacing=spacing)
                        for number in range(4)]
            bench.input_blocked = 0
            start = bench.cycle
            await bench.run(captures)
            elapsed = bench.last_beat_cycle - start
            pairs = 4 * 4 * 8
            dut._log.info(f"spacing {spacing} format {fmt}, N = 15: {pairs} pairs in {elapsed} "
                          f"cycles, input held {bench.input_blocked} cycles, noise means after at "
                          f"most {bench.noise_latency_max} cycles")
            assert bench.input_blocked == 0, f"input held {bench.input_blocked} cycles"
            assert elapsed <= pairs + 32, f"{elapsed} cycles for {pairs} pairs"
    # Raw half-chip captures of short odd codes back to back, padded groups included
    captures = [Capture(number, model.RAW, length, 4, rng=rng, spacing=HALF)
                for number, length in enumerate([15, 17, 19, 21])]
    bench.first_beat_cycle = None
    bench.beat_gaps = 0
    await bench.run(captures)
    beats = sum(len(capture.expected_beats()) for capture in captures)
    span = bench.last_beat_cycle - bench.first_beat_cycle + 1
    dut._log.info(f"raw half-chip N = 15 to 21: {beats} beats over {span} cycles")
    assert bench.beat_gaps == 0 and span == beats, (
        f"raw sent {beats} beats over {span} cycles with {bench.beat_gaps} gaps")


@cocotb.test()
async def statistics_windows(dut):
    """Noise windows at the edges of the code, full-scale powers, zero codes."""
    bench = Bench(dut, 67)
    await bench.start()
    rng = bench.rng
    full = [(TAP_MIN, TAP_MIN)] * 20
    cases = [
        Capture(0, model.TAP_FLOAT, 20, 1, noise_start=0, noise_log2=0, taps=[full]),
        Capture(1, model.BLOCK_FLOAT, 20, 1, noise_start=5, noise_log2=15, taps=[full],
                spacing=HALF),
        Capture(2, model.RAW, 33, 1, noise_start=40, noise_log2=3, rng=rng),
        Capture(3, model.TAP_FLOAT, 33, 2, noise_start=32, noise_log2=4, rng=rng, spacing=HALF),
        Capture(4, model.BLOCK_FLOAT, 15, 1, noise_start=0, noise_log2=4,
                taps=[[(0, 0)] * 15]),
        Capture(5, model.TAP_FLOAT, 64, 1, noise_start=1, noise_log2=5,
                taps=[[(TAP_MAX, TAP_MIN)] * 64]),
        Capture(6, model.RAW, 255, 1, noise_start=200, noise_log2=7, rng=rng, spacing=HALF),
    ]
    bench.stall_out = 0.2
    await bench.run(cases)


async def reset_during(bench, capture, cycles):
    """Send a capture with a ready readout and reset the compressor after some cycles."""
    dut = bench.dut
    rng = bench.rng
    bench.forget()
    bench.configure(capture)
    bench.noise_expected = capture.expected_noise()
    driver = cocotb.start_soon(bench.drive(capture.pairs(rng)))
    dut.readout_compressor_ready.value = 1
    await ClockCycles(dut.clk, cycles)
    driver.cancel()
    assert bench.noise_received > 0, "no noise mean before the reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.postcorr_compressor_valid.value = 0
    await Timer(1, unit="ns")
    assert not int(dut.compressor_readout_valid.value), "valid during reset"
    assert not int(dut.compressor_postcorr_ready.value), "ready during reset"
    assert not int(dut.compressor_firstpath_noise_valid.value), "noise mean during reset"
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.forget()


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset while pairs and beats are in flight, in either spacing, then a capture offered
    in the first cycle after it."""
    bench = Bench(dut, 79)
    await bench.start()
    rng = bench.rng
    await reset_during(bench, Capture(2, model.BLOCK_FLOAT, 200, 4, rng=rng), 150)
    bench.stall_out = 0.1
    await bench.run([Capture(5, model.TAP_FLOAT, 33, 2, rng=rng)])
    await bench.run([Capture(6, model.RAW, 40, 1, rng=rng)])
    # Raw half-chip output holds the taps back, so the reset meets a full pipeline
    bench.stall_out = 0.0
    await reset_during(bench, Capture(3, model.RAW, 200, 4, rng=rng, spacing=HALF), 400)
    bench.stall_out = 0.1
    await bench.run([Capture(3, model.BLOCK_FLOAT, 31, 2, rng=rng, spacing=HALF)])
    await reset_during(bench, Capture(1, model.BLOCK_FLOAT, 120, 4, rng=rng, spacing=HALF), 100)
    await bench.run([Capture(1, model.RAW, 17, 3, rng=rng, spacing=HALF),
                     Capture(4, model.TAP_FLOAT, 17, 1, rng=rng)])


# Scrambled captures

FORMATS = (model.RAW, model.TAP_FLOAT, model.BLOCK_FLOAT)


@cocotb.test()
async def scrambled_formats(dut):
    """Scrambled captures in every format and spacing between periodic captures of other N:
    payload, statistics over the scrambler's noise window, match flag and noise means bit-exact
    against the model, with random windows and factors and backpressure on both sides."""
    bench = Bench(dut, 83)
    await bench.start()
    rng = bench.rng
    bench.stall_out = 0.3
    bench.idle_in = 0.2
    matches = []
    float_captures = []
    for fmt in FORMATS:
        for spacing in (CHIP, HALF):
            captures = []
            for tag in range(4):
                if tag % 2:
                    # Factors from 1/256 to 256 around the peak-to-mean ratios of random taps
                    capture = scrambled_capture(tag, fmt, rng, spacing=spacing,
                                                factor=rng.choice([rng.randint(0, 0xFFFF),
                                                                   rng.randint(1, 4096)]))
                    expected = capture.expected_beats()[-1]["match"]
                    matches.append(expected)
                else:
                    length = rng.choice([15, 31, 63, 64, 65, 127])
                    capture = Capture(tag, fmt, length, rng.randint(1, 2),
                                      noise_start=rng.randint(0, length),
                                      noise_log2=rng.randint(0, 6), rng=rng, spacing=spacing)
                captures.append(capture)
            await bench.run(captures)
            if fmt != model.RAW:
                float_captures += captures
            dut._log.info(f"format {fmt}, spacing {spacing}: {len(captures)} captures, "
                          f"{bench.received} beats so far")
    check_half_ulp(float_captures)
    assert 0 in matches and 1 in matches, f"match flags seen: {matches}"
    dut._log.info(f"{len(matches)} scrambled captures, {sum(matches)} matched")


def sum_of_squares(total, parts, cap, rng):
    """Split total into `parts` squares of at most cap each, greedily; None if it does not go."""
    values = []
    remaining = total
    for _ in range(parts):
        root = math.isqrt(min(remaining, cap))
        values.append(root * rng.choice((1, -1)))
        remaining -= root * root
    return values if remaining == 0 else None


def threshold_taps(rng, factor, noise_start, noise_log2, offset):
    """64 on-time taps whose peak power P and integer noise mean M give
    256 P - factor M == offset exactly. The peak lies outside the noise window, the window's
    taps carry at most 2M each and the other taps far less, so P stays the largest power."""
    count = 1 << noise_log2
    # 256 P = offset (mod factor) reduces to P = target (mod modulus), and P = i^2 + q^2 is met
    # by looking up a q for a random i in a table of squares
    common = math.gcd(256, factor)
    assert offset % common == 0
    modulus = factor // common
    target = (offset // common) * pow(256 // common, -1, modulus) % modulus if modulus > 1 else 0
    roots = {}
    for root in range(modulus):
        roots.setdefault(root * root % modulus, root)
    while True:
        peak_i = rng.randint(1 << 24, 1 << 31)
        residue = (target - peak_i * peak_i) % modulus
        if residue not in roots:
            continue
        peak_q = roots[residue] + modulus * rng.randint(0, (1 << 20) // modulus)
        peak = (peak_i, peak_q)
        power = peak_i * peak_i + peak_q * peak_q
        assert (256 * power - offset) % factor == 0
        mean = (256 * power - offset) // factor
        window_sum = mean * count + rng.randrange(count)
        values = sum_of_squares(window_sum, 2 * count, mean, rng)
        if values is None or mean == 0:
            continue
        outside = [position for position in range(model.SCRAMBLED_TAPS)
                   if not noise_start <= position < noise_start + count]
        peak_position = rng.choice(outside)
        small = max(1, math.isqrt(mean) // 4)
        taps = []
        for position in range(model.SCRAMBLED_TAPS):
            if position == peak_position:
                taps.append(peak)
            elif noise_start <= position < noise_start + count:
                index = 2 * (position - noise_start)
                taps.append((values[index], values[index + 1]))
            else:
                taps.append((rng.randint(-small, small), rng.randint(-small, small)))
        assert model.noise_mean(taps, noise_start, noise_log2) == mean
        assert max(i * i + q * q for i, q in taps) == power
        return taps


@cocotb.test()
async def scrambled_match_threshold(dut):
    """The match flag exactly at its threshold: peak x 256 equal to the factor times the noise
    mean sets it, one below clears it and one above sets it, in every format and spacing and at
    the smallest and largest factors the construction allows."""
    bench = Bench(dut, 89)
    await bench.start()
    rng = bench.rng
    bench.stall_out = 0.2
    cases = 0
    for fmt in FORMATS:
        for spacing in (CHIP, HALF):
            captures = []
            for tag, offset in enumerate((0, -1, 1, 0)):
                factor = rng.choice([1024, 0xFFFF, rng.randint(1024, 0xFFFF)])
                if offset % 2:
                    # 256 P - offset is odd, so only an odd factor can divide it
                    factor |= 1
                noise_log2 = rng.randint(3, 5)
                noise_start = rng.randint(0, model.SCRAMBLED_TAPS - (1 << noise_log2))
                taps = threshold_taps(rng, factor, noise_start, noise_log2, offset)
                capture = scrambled_capture(tag, fmt, rng, spacing=spacing,
                                            noise_start=noise_start, noise_log2=noise_log2,
                                            factor=factor, taps=[taps])
                want = 0 if offset < 0 else 1
                assert model.match_flag(taps, noise_start, noise_log2, factor) == want
                assert capture.expected_beats()[-1]["match"] == want
                captures.append(capture)
                cases += 1
            await bench.run(captures)
    dut._log.info(f"{cases} threshold cases, equal, one below and one above")


@cocotb.test()
async def scrambled_reset(dut):
    """A reset in the middle of a scrambled capture, then a scrambled capture offered in the
    first cycle after it."""
    bench = Bench(dut, 97)
    await bench.start()
    rng = bench.rng
    await reset_during(bench, scrambled_capture(2, model.RAW, rng, spacing=HALF), 75)
    bench.stall_out = 0.1
    await bench.run([scrambled_capture(3, model.BLOCK_FLOAT, rng, spacing=HALF),
                     scrambled_capture(4, model.TAP_FLOAT, rng)])


@cocotb.test()
async def scrambled_windows(dut):
    """Scrambled noise windows at the edges of the 64 taps: all of them, the first tap alone,
    the last tap alone and the upper half, with full-scale and zero taps."""
    bench = Bench(dut, 101)
    await bench.start()
    rng = bench.rng
    bench.stall_out = 0.2
    full = [(TAP_MIN, TAP_MIN)] * model.SCRAMBLED_TAPS
    cases = [
        scrambled_capture(0, model.TAP_FLOAT, rng, noise_start=0, noise_log2=6, taps=[full]),
        scrambled_capture(1, model.RAW, rng, noise_start=0, noise_log2=0, spacing=HALF),
        scrambled_capture(2, model.BLOCK_FLOAT, rng, noise_start=63, noise_log2=0),
        scrambled_capture(3, model.TAP_FLOAT, rng, noise_start=32, noise_log2=5, spacing=HALF),
        scrambled_capture(4, model.BLOCK_FLOAT, rng, noise_start=0, noise_log2=6, factor=0,
                          taps=[[(0, 0)] * model.SCRAMBLED_TAPS]),
        scrambled_capture(5, model.RAW, rng, noise_start=16, noise_log2=4, factor=0xFFFF,
                          taps=[[(TAP_MAX, TAP_MIN)] * model.SCRAMBLED_TAPS]),
    ]
    await bench.run(cases)
