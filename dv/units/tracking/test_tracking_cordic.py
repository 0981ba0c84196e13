"""Tests of the tracking unit's CORDIC on its own against the model's cordic()."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from tbs_model.loops import cordic

CLOCK_PERIOD_NS = 2.778
LATENCY = 17
TAGS = 4


def vectors():
    rng = random.Random(21)
    extremes = (-32768, -32767, -16384, -1, 0, 1, 16383, 32767)
    cases = [(x, y) for x in extremes for y in extremes]
    # Axes, diagonals and every octant at several radii
    for radius in (1, 3, 100, 5000, 16383, 16384, 32767):
        for x, y in ((1, 0), (0, 1), (-1, 0), (0, -1), (1, 1), (-1, 1), (-1, -1), (1, -1)):
            cases.append((max(-32768, min(32767, x * radius)), max(-32768, min(32767, y * radius))))
    for octant in range(8):
        for _ in range(40):
            a, b = rng.randint(0, 16384), rng.randint(0, 16384)
            small, large = min(a, b), max(a, b)
            x, y = (large, small) if octant % 2 == 0 else (small, large)
            if octant in (2, 3, 4, 5):
                x = -x
            if octant >= 4:
                y = -y
            cases.append((x, y))
    cases += [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(500)]
    return cases


@cocotb.test()
async def test_cordic_vectors(dut):
    """One vector a cycle, with gaps, and every result in order against the model."""
    rng = random.Random(22)
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
    dut.flush.value = 0
    dut.cordic_in_valid.value = 0
    dut.cordic_in_tag.value = 0
    dut.cordic_in_vector.value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    pending = list(vectors())
    sent = []
    seen = []
    idle = 0
    while pending or idle < LATENCY + 4:
        await FallingEdge(dut.clk)
        if pending and rng.random() < 0.85:
            x, y = pending.pop(0)
            dut.cordic_in_valid.value = 1
            dut.cordic_in_tag.value = len(sent) % TAGS
            dut.cordic_in_vector.value = ((y & 0xFFFF) << 16) | (x & 0xFFFF)
            sent.append((x, y))
            idle = 0
        else:
            dut.cordic_in_valid.value = 0
            idle += 1
        await ReadOnly()
        if int(dut.cordic_out_valid.value):
            angle = int(dut.cordic_out_angle.value)
            angle = angle - 65536 if angle >= 32768 else angle
            seen.append((int(dut.cordic_out_tag.value), angle, int(dut.cordic_out_magnitude.value)))

    assert len(seen) == len(sent), f"{len(seen)} results for {len(sent)} vectors"
    for index, ((x, y), (tag, angle, magnitude)) in enumerate(zip(sent, seen)):
        want_angle, want_magnitude = cordic(x, y)
        assert tag == index % TAGS, f"vector {index}: tag {tag}"
        assert (angle, magnitude) == (want_angle, want_magnitude), \
            f"vector {index} ({x}, {y}): got {(angle, magnitude)}, expected {(want_angle, want_magnitude)}"
