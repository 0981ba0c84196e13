"""Readout at the gap-free limit with wready and B at the edges of the specification's rule."""

import math
from collections import deque

import cocotb

from record_model import BLOCK_FLOAT, CHIP, HALF_CHIP, RAW, TAP_FLOAT, gap_free_limit, record_beats
from test_readout import Bench, paced_captures

WINDOW = 256
# Cycles from the edge that takes a payload beat into the readout to the first edge at which W
# can carry it: the payload FIFO, the burst plan, the fetch register and the W queue
BEAT_TO_W = 4
FORMAT_NAMES = {RAW: "raw", TAP_FLOAT: "tap float", BLOCK_FLOAT: "block float"}


class RuleBench(Bench):
    """The common bench with payload offered at the compressor's pace and a count of the ready
    W cycles that carry nothing while a payload beat has waited BEAT_TO_W cycles or more."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.beat_interval = 1
        self.next_offer = 0
        self.waiting_beats = deque()   # (data, cycle taken) of payload beats not yet on W
        self.lost = 0
        self.lost_cycles = []
        self.w_beats = 0
        self.peak_outstanding = 0
        sample = self.slave.sample

        def sample_and_count(dut, cycle):
            if self.slave.w_ready:
                if int(dut.m_axi_wvalid.value):
                    self.w_beats += 1
                    data = int(dut.m_axi_wdata.value)
                    if self.waiting_beats and self.waiting_beats[0][0] == data:
                        self.waiting_beats.popleft()
                elif self.waiting_beats and cycle - self.waiting_beats[0][1] >= BEAT_TO_W:
                    self.lost += 1
                    self.lost_cycles.append(cycle)
            self.peak_outstanding = max(self.peak_outstanding, len(self.slave.outstanding))
            return sample(dut, cycle)

        self.slave.sample = sample_and_count

    def add(self, capture):
        capture.data_flat = [word for code in capture.data for word in code]
        super().add(capture)

    def _drive_stream(self):
        if not self.presenting and self.current is not None and self.cycle < self.next_offer:
            self.dut.compressor_readout_valid.value = 0
            return
        super()._drive_stream()

    def _sample_stream(self):
        capture, index = self.current, getattr(self, "beat_index", 0)
        super()._sample_stream()
        if capture is not None and (self.current is not capture or self.beat_index != index):
            self.next_offer = self.cycle + self.beat_interval
            if capture.fate == "allocated":
                self.waiting_beats.append((capture.data_flat[index], self.cycle))


def beat_interval(fmt, spacing):
    """Float formats in chip spacing pack two taps a cycle into a beat of four; everything else
    comes a beat a cycle."""
    return 2 if fmt != RAW and spacing == CHIP else 1


async def run_rule(dut, seed, base, fmt, length, codes, spacing, captures, b_cycles=64, low=None):
    """Captures of one shape at P_min, each lasting P_min x N / 2 cycles and offering its payload
    from its start at the compressor's pace. W is ready for ceil(256 f) cycles and refused for
    the rest of every 256, in one stretch (or `low` cycles), and every B response comes
    `b_cycles` after its burst's last W beat. Returns the bench and a log line."""
    periods, share = gap_free_limit(fmt, length, codes, spacing)
    high = math.ceil(WINDOW * share - 1e-9)
    low = WINDOW - high if low is None else low
    assert low + high >= WINDOW, f"{low} low and {high} high is less than the rule's share"
    bench = RuleBench(dut, seed)
    await bench.start()
    beats = record_beats(fmt, length, codes, spacing)
    bench.ring_init(base, 16 * beats, 100)
    phase = bench.rng.randrange(low + high)
    bench.slave.w_ready_pattern = lambda cycle: (cycle + phase) % (low + high) >= low
    # The slave counts from the cycle of the last W beat and answers on the next edge
    bench.slave.b_delay = (b_cycles - 1, b_cycles - 1)
    bench.consume_delay = (0, 0)
    bench.beat_interval = beat_interval(fmt, spacing)
    pace = periods * length // 2
    late = await paced_captures(bench, captures, pace, fmt=fmt, codes=codes, length=length, spacing=spacing)
    line = (f"{FORMAT_NAMES[fmt]}, {'half chip' if spacing else 'chip'}, N = {length}, K = {codes}: "
            f"P_min {periods}, {beats} beats in {pace} cycles, W {high} of {low + high}, B {b_cycles}; "
            f"{captures} captures, W lost {bench.lost} cycles, stream held {bench.held} "
            f"({bench.held_with_room} with room), {len(late)} late, up to {bench.peak_outstanding} "
            f"bursts outstanding")
    problems = []
    if len(bench.published) != captures:
        problems.append(f"{len(bench.published)} of {captures} published")
    if bench.lost:
        problems.append(f"W idle in {bench.lost} ready cycles with a payload beat waiting, first at "
                        f"{bench.lost_cycles[:6]}")
    if bench.held_with_room:
        problems.append(f"stream held {bench.held_with_room} cycles with room in the FIFO, first at "
                        f"{bench.held_cycles[:6]}")
    if late:
        problems.append(f"captures {late[:8]} started late, so the readout held a capture past its time")
    return line, problems


async def expect_rule(dut, *args, **kwargs):
    line, problems = await run_rule(dut, *args, **kwargs)
    dut._log.info(line)
    assert not problems, "; ".join(problems)


def rule_shapes(spacing):
    """Every N of 15 to 34 with K, format and record size taking turns, where a bus can carry
    the record at P_min (f at most 1)."""
    shapes = []
    formats = (RAW, TAP_FLOAT, BLOCK_FLOAT)
    for index, length in enumerate(range(15, 35)):
        for step in range(2):
            codes = 1 + (index + 2 * step) % 4
            fmt = formats[(index + step) % 3]
            _, share = gap_free_limit(fmt, length, codes, spacing)
            if share > 1:
                fmt = TAP_FLOAT
            shapes.append((fmt, length, codes))
    return shapes


async def sweep(dut, spacing, seed_base):
    lines = []
    failures = []
    shapes = rule_shapes(spacing)
    for number, (fmt, length, codes) in enumerate(shapes):
        periods, _ = gap_free_limit(fmt, length, codes, spacing)
        pace = periods * length // 2
        captures = max(8, 3000 // pace)
        b_cycles = 64 if number % 2 == 0 else 4
        line, problems = await run_rule(dut, seed_base + number, 0x20_0000_0000 + (number << 28), fmt, length,
                                        codes, spacing, captures, b_cycles=b_cycles)
        dut._log.info(line)
        lines.append(line)
        if problems:
            failures.append(f"{line}: {'; '.join(problems)}")
    assert not failures, f"{len(failures)} of {len(shapes)} shapes failed: " + " | ".join(failures[:4])


@cocotb.test()
async def rule_raw_15_four_codes(dut):
    """Raw N = 15, K = 4 at P = 8: W low 76 and high 180 cycles, B 64 cycles after the last beat."""
    await expect_rule(dut, 3101, 0x21_0000_0000, RAW, 15, 4, CHIP, 400, b_cycles=64)


@cocotb.test()
async def rule_raw_15_four_codes_b32(dut):
    """The same with B 32 cycles after the last beat."""
    await expect_rule(dut, 3102, 0x22_0000_0000, RAW, 15, 4, CHIP, 400, b_cycles=32)


@cocotb.test()
async def rule_block_float_16_one_code(dut):
    """Block float N = 16, K = 1 at P = 2: W low 144 and high 112 cycles, B 4 cycles after."""
    await expect_rule(dut, 3103, 0x23_0000_0000, BLOCK_FLOAT, 16, 1, CHIP, 375, b_cycles=4)


@cocotb.test()
async def rule_block_float_16_one_code_b64(dut):
    """The same with B 64 cycles after the last beat, where the short bursts need the most IDs."""
    await expect_rule(dut, 3104, 0x24_0000_0000, BLOCK_FLOAT, 16, 1, CHIP, 375, b_cycles=64)


@cocotb.test()
async def rule_sweep_chip(dut):
    """N = 15 to 34, K = 1 to 4, raw, per-tap and block float in chip spacing, B at 64 or 4."""
    await sweep(dut, CHIP, 3200)


@cocotb.test()
async def rule_sweep_half_chip(dut):
    """The same shapes in half-chip spacing, at their own P_min and share."""
    await sweep(dut, HALF_CHIP, 3300)
