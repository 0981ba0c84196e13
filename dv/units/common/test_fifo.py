"""Tests of tbs_fifo against a Python queue."""

import collections
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from wrapper_bench import parameters, reset, start_clock, value

# A stored word must reach pop_valid within this many cycles
OFFER_LATENCY = 2


class FifoBench:
    def __init__(self, dut, seed):
        self.dut = dut
        config = parameters()
        self.width = config["WIDTH"]
        self.depth = config["DEPTH"]
        self.rng = random.Random(seed)
        self.queue = collections.deque()
        self.waiting = 0
        self.pushed = 0
        self.popped = 0
        self.stalled_pushes = 0

    async def start(self):
        self.dut.push_valid.value = 0
        self.dut.push_data.value = 0
        self.dut.pop_ready.value = 0
        await start_clock(self.dut)
        await reset(self.dut)
        await FallingEdge(self.dut.clk)

    def clear(self):
        self.queue.clear()
        self.waiting = 0

    async def cycle(self, push, pop):
        """Check the outputs, then drive one cycle; push and pop are what the bench offers."""
        pop_valid = value(self.dut.pop_valid)
        push_ready = value(self.dut.push_ready)
        count = value(self.dut.count)
        assert count == len(self.queue), f"count {count}, model holds {len(self.queue)}"
        assert push_ready == int(count < self.depth), f"push_ready {push_ready} at count {count}"
        if pop_valid:
            assert self.queue, "pop_valid on an empty FIFO"
            observed = value(self.dut.pop_data)
            assert observed == self.queue[0], f"pop_data {observed:#x}, expected {self.queue[0]:#x}"
        self.waiting = self.waiting + 1 if (self.queue and not pop_valid) else 0
        assert self.waiting <= OFFER_LATENCY, f"word stored {self.waiting} cycles and not offered"

        data = self.rng.getrandbits(self.width)
        self.dut.push_valid.value = int(push)
        self.dut.push_data.value = data
        self.dut.pop_ready.value = int(pop)
        if pop and pop_valid:
            self.queue.popleft()
            self.popped += 1
        if push and push_ready:
            self.queue.append(data)
            self.pushed += 1
        elif push:
            self.stalled_pushes += 1
        await FallingEdge(self.dut.clk)

    async def drain(self):
        for _ in range(self.depth + 2 * OFFER_LATENCY):
            await self.cycle(push=False, pop=True)
        assert not self.queue, f"{len(self.queue)} words left after draining"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_full_rate(dut):
    """Pushing and popping every cycle moves one word a cycle with no bubble."""
    bench = FifoBench(dut, seed=101)
    await bench.start()
    words = 8 * bench.depth
    offered = []
    for _ in range(words):
        offered.append(value(dut.pop_valid))
        await bench.cycle(push=True, pop=True)
    await bench.drain()
    assert bench.popped == words
    first = offered.index(1)
    assert first <= OFFER_LATENCY - 1, f"first word offered after {first} cycles"
    assert all(offered[first:]), "pop_valid dropped while pushing and popping every cycle"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_fill_and_drain(dut):
    """The FIFO takes exactly DEPTH words, refuses the next and hands them back in order."""
    bench = FifoBench(dut, seed=103)
    await bench.start()
    for _ in range(bench.depth + 5):
        await bench.cycle(push=True, pop=False)
    assert bench.pushed == bench.depth
    assert bench.stalled_pushes == 5
    await bench.cycle(push=True, pop=True)
    await bench.cycle(push=True, pop=False)
    await bench.drain()
    assert bench.popped == bench.pushed


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_random_backpressure(dut):
    """Random push and pop rates, from a starved consumer to a starved producer."""
    bench = FifoBench(dut, seed=107)
    await bench.start()
    for push_rate, pop_rate in [(0.9, 0.3), (0.3, 0.9), (0.5, 0.5), (1.0, 0.8), (0.8, 1.0)]:
        for _ in range(600):
            await bench.cycle(push=bench.rng.random() < push_rate, pop=bench.rng.random() < pop_rate)
    await bench.drain()
    assert bench.pushed > 1500
    assert bench.stalled_pushes > 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic empties the FIFO, and no push is taken during reset or in the
    first cycle after it."""
    bench = FifoBench(dut, seed=109)
    await bench.start()
    for _ in range(bench.depth // 2 + 3):
        await bench.cycle(push=True, pop=bench.rng.random() < 0.3)
    assert bench.queue

    await Timer(0.5, unit="ns")
    dut.rst_n.value = 0
    dut.push_valid.value = 1
    dut.pop_ready.value = 1
    await Timer(0.1, unit="ns")
    assert value(dut.push_ready) == 0
    assert value(dut.pop_valid) == 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert value(dut.push_ready) == 0
        assert value(dut.pop_valid) == 0
        assert value(dut.count) == 0
    bench.clear()
    dut.rst_n.value = 1

    # First cycle after reset: the push is held off, then taken on the next cycle
    dut.push_data.value = 0x5A & ((1 << bench.width) - 1)
    assert value(dut.push_ready) == 0
    assert value(dut.pop_valid) == 0
    await FallingEdge(dut.clk)
    assert value(dut.count) == 0, "a push was taken in the first cycle after reset"
    assert value(dut.push_ready) == 1
    for _ in range(2 * bench.depth):
        await bench.cycle(push=bench.rng.random() < 0.7, pop=bench.rng.random() < 0.7)
    assert bench.pushed > bench.depth
    await bench.drain()
    await ClockCycles(dut.clk, 2)
