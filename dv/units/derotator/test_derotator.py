"""Tests of tbs_derotator against an independent Python implementation of the NCO and rotation.

Beats enter on ingress_derotator_beat and leave LATENCY cycles later. The tracking inputs act in
tracking mode only: a frequency correction presented with update in cycle t sets the phase step
to CARRIER_FREQ + correction for every beat entering from cycle t + 2 on, and a phase correction
presented with it is added once, to the first valid beat entering from cycle t + 2 on and so to
every later one.
"""

import math
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from front_bench import TYPES, beat_value, reset, start_clock

LATENCY = 6
CHIP_MAX = 511
MASK32 = (1 << 32) - 1

# Quarter-wave table, computed here from its definition rather than read from the RTL
TABLE = [math.floor(8192 * math.sin(math.pi / 2 * k / 1024) + 0.5) for k in range(1025)]


def clamp(value):
    return max(-CHIP_MAX, min(CHIP_MAX, value))


def sin_cos(theta, tracking):
    index = (theta & MASK32) >> 20
    quadrant, angle = index >> 10, index & 1023
    rising, falling = TABLE[angle], TABLE[1024 - angle]
    sin, cos = {
        0: (rising, falling),
        1: (falling, -rising),
        2: (-rising, -falling),
        3: (-falling, rising),
    }[quadrant]
    if tracking:
        sin = (sin * 5793 + 4096) >> 13
        cos = (cos * 5793 + 4096) >> 13
    return sin, cos


def rotate(sample, theta, tracking):
    """Rotated sample and the number of rails the clamp changed."""
    sin, cos = sin_cos(theta, tracking)
    raw_i = (sample["i"] * cos + sample["q"] * sin + 4096) >> 13
    raw_q = (sample["q"] * cos - sample["i"] * sin + 4096) >> 13
    out = {"i": clamp(raw_i), "q": clamp(raw_q)}
    return out, int(out["i"] != raw_i) + int(out["q"] != raw_q)


class DerotatorModel:
    """NCO and rotation of the specification, with the timing of the correction inputs.

    The frequency word reaches the lanes through a register, so a beat steps with the
    CARRIER_FREQ (plus correction) of the cycle before it, and the first beat after reset
    steps with zero. A correction with update in cycle t is in force from cycle t + 2.
    """

    def __init__(self):
        self.phase = 0
        self.freq = 0  # frequency word the next beat steps with
        self.correction = 0  # correction seen in the current cycle
        self.pending = 0  # phase correction not yet applied, seen in the current cycle
        self.arriving = None  # phase correction joining the pending one next cycle
        self.expected = {}  # output cycle -> beat
        self.clamps = 0

    def step(self, cycle, beat, config, update):
        tracking = config["mode"] == 1
        freq = self.freq
        pending = self.pending
        if beat["valid"]:
            base = config["carrier_phase"] if beat["run_start"] else self.phase
            lane0 = (base + pending) & MASK32
            samples = []
            clipped = beat["clip_count"]
            for lane, sample in enumerate(beat["sample"]):
                rotated, count = rotate(sample, lane0 + lane * freq, tracking)
                samples.append(rotated)
                clipped += count
                self.clamps += count
            self.phase = (lane0 + 4 * freq) & MASK32
            pending = 0
            self.expected[cycle + LATENCY] = {
                "valid": 1, "run_start": beat["run_start"], "time_stamp": beat["time_stamp"],
                "clip_count": clipped, "sample": samples,
            }

        # Registers at the end of the cycle
        self.freq = (config["carrier_freq"] + self.correction) & MASK32
        if not tracking:
            self.correction = 0
            self.pending = 0
        else:
            if self.arriving is not None:
                pending = (pending + self.arriving) & MASK32
            self.pending = pending
            if update is not None:
                self.correction = update[0] & MASK32
        self.arriving = update[1] if (tracking and update is not None) else None


class DerotatorBench:
    def __init__(self, dut, seed, **config):
        self.dut = dut
        self.rng = random.Random(seed)
        self.config = {"mode": 0, "code_length": 255, "carrier_freq": 0, "carrier_phase": 0}
        self.config.update(config)
        self.model = None
        self.cycle_index = 0
        self.checked = 0

    async def start(self):
        self.dut.ingress_derotator_beat.value = 0
        self.dut.tracking_derotator_freq.value = 0
        self.dut.tracking_derotator_phase.value = 0
        self.dut.tracking_derotator_update.value = 0
        self.apply_config()
        await start_clock(self.dut)
        await self.reset()

    async def reset(self):
        await reset(self.dut)
        self.model = DerotatorModel()
        self.cycle_index = 0

    def apply_config(self):
        self.dut.control_run_cfg.value = TYPES.pack("run_cfg_t", self.config)

    def check_outputs(self):
        beat = beat_value(self.dut.derotator_resampler_beat)
        expected = self.model.expected.pop(self.cycle_index, {"valid": 0})
        assert beat["valid"] == expected["valid"], (
            f"cycle {self.cycle_index}: valid {beat['valid']}, expected {expected['valid']}")
        if beat["valid"]:
            for name in ("run_start", "time_stamp", "clip_count", "sample"):
                assert beat[name] == expected[name], (
                    f"cycle {self.cycle_index}: {name} {beat[name]}, expected {expected[name]}")
            self.checked += 1

    def random_beat(self, valid=True, run_start=False, limit=CHIP_MAX, low=None):
        low = -limit if low is None else low
        return {
            "valid": int(valid), "run_start": int(run_start),
            "time_stamp": self.rng.getrandbits(64), "clip_count": self.rng.randint(0, 8),
            "sample": [{"i": self.rng.randint(low, limit), "q": self.rng.randint(low, limit)}
                       for _ in range(4)],
        }

    async def cycle(self, beat, update=None, tracking_noise=False):
        """Check this cycle's output, then drive one input beat. update is (freq, phase)."""
        self.check_outputs()
        self.dut.ingress_derotator_beat.value = TYPES.pack("sample_beat_t", beat)
        if update is not None:
            self.dut.tracking_derotator_freq.value = update[0] & MASK32
            self.dut.tracking_derotator_phase.value = update[1] & MASK32
            self.dut.tracking_derotator_update.value = 1
        else:
            if tracking_noise:
                # Shared-reference mode must ignore the tracking inputs entirely
                noise = (self.rng.getrandbits(32), self.rng.getrandbits(32))
                strobe = self.rng.getrandbits(1)
                self.dut.tracking_derotator_freq.value = noise[0]
                self.dut.tracking_derotator_phase.value = noise[1]
                self.dut.tracking_derotator_update.value = strobe
                update = noise if strobe else None
            else:
                self.dut.tracking_derotator_update.value = 0
        self.model.step(self.cycle_index, beat, self.config, update)
        self.cycle_index += 1
        await FallingEdge(self.dut.clk)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle(self.random_beat(valid=False))

    async def change_config(self, **changes):
        """Change the run configuration during a gap, as a run restart does."""
        await self.idle(3)
        self.config.update(changes)
        self.apply_config()
        await self.idle(3)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_zero_phase_passes_samples(dut):
    """Phase 0 and zero frequency pass every sample unchanged, bit for bit, whatever the tracking
    inputs do in shared-reference mode."""
    bench = DerotatorBench(dut, 21)
    await bench.start()
    passed = 0
    for index in range(1500):
        beat = bench.random_beat(valid=bench.rng.random() < 0.85, run_start=index % 97 == 0)
        await bench.cycle(beat, tracking_noise=True)
        if beat["valid"]:
            expected = bench.model.expected[bench.cycle_index - 1 + LATENCY]
            assert expected["sample"] == beat["sample"], "the model does not pass samples at phase 0"
            passed += 1
    await bench.idle(LATENCY + 1)
    assert bench.checked == passed and passed > 1000, f"{bench.checked} beats checked of {passed}"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_random_phase_and_frequency(dut):
    """Random carrier phase and frequency words, run starts, gaps, against the Python NCO."""
    bench = DerotatorBench(dut, 22)
    await bench.start()
    for segment in range(10):
        frequency = bench.rng.getrandbits(32)
        if segment % 3 == 0:
            # A realistic carrier offset: up to 40 ppm of 8 GHz at 1.44 GS/s
            frequency = round(bench.rng.uniform(-320e3, 320e3) / 1.44e9 * 2**32) & MASK32
        await bench.change_config(carrier_freq=frequency, carrier_phase=bench.rng.getrandbits(32))
        await bench.cycle(bench.random_beat(run_start=True, low=-512))
        for _ in range(250):
            await bench.cycle(bench.random_beat(valid=bench.rng.random() < 0.9,
                                                run_start=bench.rng.random() < 0.01, low=-512))
    await bench.idle(LATENCY + 1)
    assert bench.checked > 2000, f"only {bench.checked} beats checked"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_full_scale_offset_clamps(dut):
    """Full-scale input with a carrier offset never leaves -511..511, and every clamp is counted."""
    bench = DerotatorBench(dut, 23)
    await bench.start()
    for frequency in (0x2000_0000 // 4 + 12345, 0x0100_0000, MASK32 - 0x0123_4567):
        await bench.change_config(carrier_freq=frequency, carrier_phase=0x2000_0000)
        await bench.cycle(bench.random_beat(run_start=True))
        for _ in range(400):
            beat = bench.random_beat()
            for sample in beat["sample"]:
                sample["i"] = bench.rng.choice([CHIP_MAX, -CHIP_MAX])
                sample["q"] = bench.rng.choice([CHIP_MAX, -CHIP_MAX])
            beat["clip_count"] = 0
            await bench.cycle(beat)
    await bench.idle(LATENCY + 1)
    assert bench.model.clamps > 500, f"only {bench.model.clamps} clamps exercised"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tracking_mode_corrections(dut):
    """Tracking mode scales the table by 1/sqrt(2) and applies frequency and phase corrections."""
    bench = DerotatorBench(dut, 24)
    await bench.start()
    await bench.change_config(mode=1, carrier_freq=0x0012_3456, carrier_phase=0x4000_0000)
    await bench.cycle(bench.random_beat(run_start=True, low=-512))
    for index in range(2500):
        update = None
        if bench.rng.random() < 0.05:
            update = (bench.rng.randint(-(1 << 24), 1 << 24), bench.rng.getrandbits(32))
        elif index % 500 == 250:
            # Two updates close together, and one during a gap
            update = (bench.rng.randint(-1000, 1000), bench.rng.getrandbits(32))
        await bench.cycle(bench.random_beat(valid=bench.rng.random() < 0.8,
                                            run_start=bench.rng.random() < 0.004, low=-512),
                          update=update)
    await bench.change_config(mode=0)
    await bench.cycle(bench.random_beat(run_start=True))
    for _ in range(200):
        await bench.cycle(bench.random_beat(), tracking_noise=True)
    await bench.idle(LATENCY + 1)
    assert bench.checked > 2000, f"only {bench.checked} beats checked"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic empties the pipeline and clears the phase, and a beat in the first
    cycle after reset is taken."""
    bench = DerotatorBench(dut, 25, carrier_freq=0x0765_4321, carrier_phase=0x1234_5678)
    await bench.start()
    for round_index in range(4):
        await bench.cycle(bench.random_beat(run_start=round_index % 2 == 0))
        for _ in range(50 + 17 * round_index):
            await bench.cycle(bench.random_beat(valid=bench.rng.random() < 0.9))
        await Timer(0.9, unit="ns")
        await bench.reset()
        await bench.cycle(bench.random_beat())
    await bench.idle(LATENCY + 1)
