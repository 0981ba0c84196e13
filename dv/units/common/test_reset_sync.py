"""Tests of tbs_reset_sync: immediate assertion and release on the second rising edge."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from wrapper_bench import start_clock, value


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_release_after_two_edges(dut):
    """rst_n_sync rises on the second rising edge after rst_n rises, and not before."""
    dut.rst_n.value = 0
    await start_clock(dut)
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert value(dut.rst_n_sync) == 0
    for trial in range(4):
        await Timer(200 + 300 * trial, unit="ps")
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(0.1, unit="ns")
        assert value(dut.rst_n_sync) == 0, "released on the first edge"
        await RisingEdge(dut.clk)
        await Timer(0.1, unit="ns")
        assert value(dut.rst_n_sync) == 1, "not released on the second edge"
        for _ in range(5):
            await FallingEdge(dut.clk)
            assert value(dut.rst_n_sync) == 1

        # Assertion between edges, without waiting for the clock
        await Timer(0.4, unit="ns")
        dut.rst_n.value = 0
        await Timer(0.05, unit="ns")
        assert value(dut.rst_n_sync) == 0, "assertion waited for a clock edge"
        await FallingEdge(dut.clk)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_short_pulse(dut):
    """A reset pulse shorter than a clock period still resets and releases cleanly."""
    dut.rst_n.value = 1
    await start_clock(dut)
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(0.3, unit="ns")
    assert value(dut.rst_n_sync) == 0
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await Timer(0.1, unit="ns")
    assert value(dut.rst_n_sync) == 0
    await RisingEdge(dut.clk)
    await Timer(0.1, unit="ns")
    assert value(dut.rst_n_sync) == 1
