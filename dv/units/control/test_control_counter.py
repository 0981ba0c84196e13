"""Segmented event counter of the control unit, alone: exact in every cycle through every carry
between its 16-bit segments and through its wrap. Expected values are a Python count of the steps
driven."""

import json
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

SEGMENT_W = 16


def parameters():
    return {key: int(value) for key, value in json.loads(os.environ.get("TBS_PARAMETERS", "{}")).items()}


class CounterBench:
    def __init__(self, dut):
        self.dut = dut
        found = parameters()
        self.width = found.get("WIDTH", 32)
        self.step_w = found.get("STEP_W", 1)
        self.modulus = 1 << self.width
        self.largest = (1 << self.step_w) - 1
        self.count = 0
        self.carries = set()

    async def start(self):
        Clock(self.dut.clk, 2.778, unit="ns").start()
        self.dut.rst_n.value = 0
        self.dut.count_step.value = 0
        await ClockCycles(self.dut.clk, 3)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.count = 0

    async def reset_to(self, value):
        """Reset, and load the count as reset ends. Loading is a testbench shortcut to a carry that
        would otherwise take up to 2^57 events. The count's flag and increment flops follow the
        loaded value one cycle later, so the value must leave at least one step of every size before
        the next carry, which every caller keeps."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.dut.count_step.value = 0
        await ClockCycles(self.dut.clk, 2)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.dut.count_q.value = value
        self.count = value

    async def drive(self, steps):
        """Drive one step a cycle and check the count in every cycle, including the cycle of each
        carry and the one after it."""
        for step in steps:
            await FallingEdge(self.dut.clk)
            self.check()
            before = self.count
            self.dut.count_step.value = step
            self.count = (self.count + step) % self.modulus
            for bit in range(SEGMENT_W, self.width, SEGMENT_W):
                if (before >> bit) != (self.count >> bit):
                    self.carries.add(bit)
            if self.count < before:
                self.carries.add(self.width)
        await FallingEdge(self.dut.clk)
        self.dut.count_step.value = 0
        self.check()

    def check(self):
        observed = int(self.dut.count_value.value)
        assert observed == self.count, f"count {observed:#x}, expected {self.count:#x}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def through_first_carry(dut):
    """From reset, random steps with few idle cycles until the count has passed 2^16 and some more,
    with no loading."""
    bench = CounterBench(dut)
    await bench.start()
    rng = random.Random(61)
    target = (1 << SEGMENT_W) + 300
    while bench.count < target:
        await bench.drive([rng.choice([bench.largest] * 6 + list(range(bench.largest + 1)))
                           for _ in range(1000)])
    assert SEGMENT_W in bench.carries, "the count never carried out of its lowest segment"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def carries_and_wrap(dut):
    """Loaded just below every segment boundary and below the wrap, then stepped across with the
    largest step back to back, with single steps, and with random steps and gaps."""
    bench = CounterBench(dut)
    await bench.start()
    rng = random.Random(62)
    boundaries = list(range(SEGMENT_W, bench.width, SEGMENT_W)) + [bench.width]
    patterns = {
        "largest": lambda: [bench.largest] * 12,
        "single": lambda: [1] * 40,
        "random": lambda: [rng.randrange(bench.largest + 1) for _ in range(60)],
    }
    for boundary in boundaries:
        for name, pattern in patterns.items():
            # Upper bits random, so the carry lands on varied upper segments
            upper = rng.getrandbits(max(bench.width - boundary, 0))
            below = (upper << boundary | ((1 << boundary) - 4 * bench.largest - 2)) % bench.modulus
            bench.carries.clear()
            await bench.reset_to(below)
            await bench.drive(pattern())
            assert boundary in bench.carries, f"{name} steps from {below:#x} did not carry at bit {boundary}"
    # The all-ones count wraps to zero, and the count after the wrap keeps counting
    await bench.reset_to(bench.modulus - 3 * bench.largest - 2)
    await bench.drive([bench.largest] * 8 + [1] * 8)
    assert bench.width in bench.carries, "no wrap"
