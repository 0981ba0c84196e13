"""Clock, reset and parameter helpers for the shared wrapper tests."""

import json
import os

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

CLOCK_PERIOD_NS = 2.778


def parameters():
    """Parameters the runner built the toplevel with."""
    return {key: int(value) for key, value in json.loads(os.environ.get("TBS_PARAMETERS", "{}")).items()}


async def start_clock(dut):
    clock = Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns", period_high=CLOCK_PERIOD_NS / 2)
    clock.start(start_high=False)
    await Timer(1, unit="ns")


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def value(handle):
    """Integer value of a signal, failing the test on any unknown bit."""
    signal = handle.value
    assert signal.is_resolvable, f"{handle._name} is unknown: {signal}"
    return int(signal)
