"""Tests of tbs_resampler_slots, the slot tracker, against the slot rule in plain integers."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

STATE = [("slot", 48), ("position", 64), ("position_high_next", 32), ("previous", 48),
         ("previous_valid", 1)]


def unpack_state(value):
    fields = {}
    shift = sum(width for _, width in STATE)
    for name, width in STATE:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    return fields


def pack_state(fields):
    value = 0
    for name, width in STATE:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


class Model:
    """Slot m of the anchor at anchor + m T, position m P_S N, one step a cycle while behind."""

    def __init__(self):
        self.m = 0
        self.anchor = 0
        self.restarted = False

    def slot(self, periods):
        return self.anchor + self.m * periods


async def reset(dut):
    dut.rst_n.value = 0
    for name in ("pattern_enable", "pattern_anchor", "pattern_periods", "pattern_burst_chips",
                 "slots_restart", "slots_load", "slots_load_state", "slots_upcoming"):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    for _ in range(2):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_catch_up_and_carry(dut):
    """Catch-ups of hundreds of slots at the largest P_S N, so the position's low half carries
    into its high half every 32 steps, and steps past each slot as the run reaches it."""
    Clock(dut.clk, 2.778, unit="ns").start(start_high=False)
    await reset(dut)
    rng = random.Random(3)
    for burst_chips, periods, anchor, upcoming in (((1 << 27) - 1, 1, 0, 300),
                                                   ((1 << 27) - 5, 7, 11, 1500),
                                                   (rng.randint(1 << 20, 1 << 27), 3, 40, 900)):
        dut.pattern_enable.value = 1
        dut.pattern_anchor.value = anchor
        dut.pattern_periods.value = periods
        dut.pattern_burst_chips.value = burst_chips
        dut.slots_upcoming.value = upcoming
        dut.slots_restart.value = 1
        await FallingEdge(dut.clk)
        dut.slots_restart.value = 0
        m = 0
        steps = 0
        while True:
            await FallingEdge(dut.clk)
            state = unpack_state(int(dut.slots_state.value))
            behind = anchor + m * periods < upcoming
            if behind:
                m += 1
                steps += 1
            wanted = (anchor + m * periods, m * burst_chips)
            assert (state["slot"], state["position"]) == wanted, \
                f"step {steps}: slot and position {state['slot'], state['position']}, " \
                f"expected {wanted}"
            assert state["position_high_next"] == (state["position"] >> 32) + 1
            if m:
                assert (state["previous"], state["previous_valid"]) == \
                    (anchor + (m - 1) * periods, 1)
            if not behind:
                break
        assert steps == -(-(upcoming - anchor) // periods)
        assert m * burst_chips >= 1 << 32, "the position's high half never moved"
        # The run reaches the slot: one more step per period passed
        for _ in range(5):
            upcoming = anchor + m * periods + 1
            dut.slots_upcoming.value = upcoming
            await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            m += 1
            state = unpack_state(int(dut.slots_state.value))
            assert (state["slot"], state["position"]) == (anchor + m * periods, m * burst_chips)
            assert int(dut.slots_behind.value) == 0


@cocotb.test()
async def test_load_and_disable(dut):
    """A load takes another tracker's state whole, and a disabled pattern never steps."""
    Clock(dut.clk, 2.778, unit="ns").start(start_high=False)
    await reset(dut)
    burst_chips = (1 << 27) - 3
    periods = 2
    # Just short of a carry of the low half, so the first step after the load carries
    m = (1 << 32) // burst_chips
    loaded = {"slot": 5 + m * periods, "position": m * burst_chips,
              "position_high_next": ((m * burst_chips) >> 32) + 1,
              "previous": 5 + (m - 1) * periods, "previous_valid": 1}
    dut.pattern_enable.value = 1
    dut.pattern_anchor.value = 5
    dut.pattern_periods.value = periods
    dut.pattern_burst_chips.value = burst_chips
    dut.slots_upcoming.value = loaded["slot"]
    dut.slots_load_state.value = pack_state(loaded)
    dut.slots_load.value = 1
    await FallingEdge(dut.clk)
    dut.slots_load.value = 0
    await FallingEdge(dut.clk)
    assert unpack_state(int(dut.slots_state.value)) == loaded
    dut.slots_upcoming.value = loaded["slot"] + 1
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    state = unpack_state(int(dut.slots_state.value))
    assert state["position"] == (m + 1) * burst_chips
    assert (state["position"] >> 32) == 1 and state["position_high_next"] == 2
    dut.pattern_enable.value = 0
    dut.slots_upcoming.value = state["slot"] + 50
    for _ in range(10):
        await FallingEdge(dut.clk)
    assert unpack_state(int(dut.slots_state.value)) == state, "a disabled pattern stepped"
    assert int(dut.slots_behind.value) == 1
