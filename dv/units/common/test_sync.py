"""Tests of tbs_sync: reset value and a latency of exactly two edges."""

import collections
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from wrapper_bench import parameters, start_clock, value

LATENCY = 2


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_value(dut):
    """In reset the output holds RESET_VALUE whatever the input does."""
    config = parameters()
    rng = random.Random(211)
    dut.async_data.value = 0
    dut.rst_n.value = 0
    await start_clock(dut)
    for _ in range(8):
        dut.async_data.value = rng.getrandbits(config["WIDTH"])
        await FallingEdge(dut.clk)
        assert value(dut.sync_data) == config["RESET_VALUE"]


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_latency(dut):
    """Every input value shows at the output exactly two rising edges after it was set."""
    config = parameters()
    rng = random.Random(223)
    dut.async_data.value = config["RESET_VALUE"]
    dut.rst_n.value = 0
    await start_clock(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    history = collections.deque([config["RESET_VALUE"]] * LATENCY, maxlen=LATENCY)
    for _ in range(500):
        data = rng.getrandbits(config["WIDTH"])
        dut.async_data.value = data
        await FallingEdge(dut.clk)
        history.append(data)
        assert value(dut.sync_data) == history[0]


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """A reset between edges forces RESET_VALUE at once."""
    config = parameters()
    rng = random.Random(227)
    dut.rst_n.value = 0
    dut.async_data.value = 0
    await start_clock(dut)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(10):
        dut.async_data.value = rng.getrandbits(config["WIDTH"])
        await FallingEdge(dut.clk)
    dut.async_data.value = ~config["RESET_VALUE"] & ((1 << config["WIDTH"]) - 1)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert value(dut.sync_data) != config["RESET_VALUE"]
    await Timer(0.3, unit="ns")
    dut.rst_n.value = 0
    await Timer(0.1, unit="ns")
    assert value(dut.sync_data) == config["RESET_VALUE"]
