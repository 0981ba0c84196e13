"""Tests of tbs_ram_1r1w against a Python model of a one-read one-write array."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from wrapper_bench import parameters, start_clock, value

FLOP_LIMIT_BITS = 4096


class RamModel:
    """Array with read-before-write on a same-address collision."""

    def __init__(self, width, depth):
        self.mask = (1 << width) - 1
        self.words = [None] * depth
        self.read_data = None

    def clock(self, write_enable, write_addr, write_data, read_enable, read_addr):
        if read_enable:
            self.read_data = self.words[read_addr]
        if write_enable:
            self.words[write_addr] = write_data & self.mask


class RamBench:
    def __init__(self, dut):
        self.dut = dut
        config = parameters()
        self.width = config["WIDTH"]
        self.depth = config["DEPTH"]
        self.model = RamModel(self.width, self.depth)
        self.reads_checked = 0
        self.collisions = 0

    async def start(self):
        await start_clock(self.dut)
        self.idle()
        await FallingEdge(self.dut.clk)

    def idle(self):
        self.dut.write_enable.value = 0
        self.dut.read_enable.value = 0
        self.dut.write_addr.value = 0
        self.dut.read_addr.value = 0
        self.dut.write_data.value = 0

    async def cycle(self, write=None, read=None):
        """Drive one cycle of traffic at a falling edge and check read_data at the next one."""
        write_enable = write is not None
        read_enable = read is not None
        write_addr, write_data = write if write_enable else (0, 0)
        read_addr = read if read_enable else 0
        self.dut.write_enable.value = int(write_enable)
        self.dut.write_addr.value = write_addr
        self.dut.write_data.value = write_data
        self.dut.read_enable.value = int(read_enable)
        self.dut.read_addr.value = read_addr
        if write_enable and read_enable and write_addr == read_addr:
            self.collisions += 1
        self.model.clock(write_enable, write_addr, write_data, read_enable, read_addr)
        await FallingEdge(self.dut.clk)
        if self.model.read_data is not None:
            observed = value(self.dut.read_data)
            assert observed == self.model.read_data, (
                f"read_data {observed:#x}, expected {self.model.read_data:#x}"
            )
            self.reads_checked += 1

    async def fill(self, rng):
        for address in range(self.depth):
            await self.cycle(write=(address, rng.getrandbits(self.width)))


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_mapping(dut):
    """Arrays over 4,096 bits are built from macros, smaller ones from flops."""
    bench = RamBench(dut)
    await bench.start()
    uses_macros = bench.width * bench.depth > FLOP_LIMIT_BITS
    if uses_macros:
        rows = -(-bench.depth // 128)
        columns = -(-bench.width // 64)
        for row in range(rows):
            for column in range(columns):
                assert dut.g_macro.g_row[row].g_column[column].u_macro is not None
    else:
        assert dut.g_flops is not None


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_sweep(dut):
    """Every word holds its own value, read upwards, downwards and in a scattered order."""
    bench = RamBench(dut)
    await bench.start()
    rng = random.Random(11)
    await bench.fill(rng)
    for address in range(bench.depth):
        await bench.cycle(read=address)
    for address in reversed(range(bench.depth)):
        await bench.cycle(read=address)
    order = list(range(bench.depth))
    rng.shuffle(order)
    for address in order:
        await bench.cycle(read=address)
    await bench.cycle()
    assert bench.reads_checked >= 3 * bench.depth


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_collision_returns_old_word(dut):
    """A read and a write of one address in one cycle return the word from before the write."""
    bench = RamBench(dut)
    await bench.start()
    rng = random.Random(23)
    await bench.fill(rng)
    for address in [0, bench.depth - 1, bench.depth // 2, min(127, bench.depth - 1)]:
        for _ in range(4):
            await bench.cycle(write=(address, rng.getrandbits(bench.width)), read=address)
    await bench.cycle(read=0)
    assert bench.collisions == 16


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_read_data_holds(dut):
    """read_data keeps the last word read while writes land on that and other words."""
    bench = RamBench(dut)
    await bench.start()
    rng = random.Random(37)
    await bench.fill(rng)
    for address in [bench.depth - 1, 0, bench.depth // 3]:
        await bench.cycle(read=address)
        for _ in range(20):
            target = address if rng.random() < 0.5 else rng.randrange(bench.depth)
            await bench.cycle(write=(target, rng.getrandbits(bench.width)))
    assert bench.reads_checked >= 60


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_random_traffic(dut):
    """Random reads and writes, a quarter of them colliding on one address."""
    bench = RamBench(dut)
    await bench.start()
    rng = random.Random(53)
    await bench.fill(rng)
    for _ in range(4000):
        write = None
        read = None
        if rng.random() < 0.7:
            write = (rng.randrange(bench.depth), rng.getrandbits(bench.width))
        if rng.random() < 0.7:
            if write is not None and rng.random() < 0.25:
                read = write[0]
            else:
                read = rng.randrange(bench.depth)
        await bench.cycle(write=write, read=read)
    assert bench.collisions > 100
    assert bench.reads_checked > 2000
