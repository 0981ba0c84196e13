"""Register map of tbs_control: reset values, access, strobes, decode errors, commit checks, code
memory, interrupts and reset. Expected values come from control_spec, typed from the specification."""

import os
import random
import subprocess
import tempfile
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import control_spec as spec
from control_bench import CLOCK_PERIOD_NS, TIME_PER_CYCLE, ControlBench, Inputs, Outputs, value

LIVE = {"TIME_LO", "TIME_HI", "STATUS"}
UNMAPPED_EDGES = [0x04C, 0x068, 0x0FC, 0x13C, 0x1A8, 0x1AC, 0x1E4, 0x1FC, 0x240, 0x2FC, 0x318,
                  0x31C, 0xFFC, 0x1100, 0x1104, 0x2000, 0x8000, 0xFFFC]


def random_unmapped(rng, count):
    found = []
    while len(found) < count:
        offset = rng.randrange(0, 1 << 16) & ~3
        if not spec.is_mapped(offset):
            found.append(offset)
    return found


def rw_registers():
    return [register for register in spec.REGISTERS if register.access == "RW"]


async def check_reset_values(bench):
    """Every register reads its reset value. TIME_LO is live and is checked against the cycle count,
    and STATUS against whether the accumulator stand-in has reported ready."""
    for register in spec.REGISTERS:
        first = bench.cycle
        observed = await bench.read(register.name)
        last = bench.cycle
        if register.name == "TIME_LO":
            assert observed % TIME_PER_CYCLE == 0, f"TIME_LO {observed:#x} is not whole cycles"
            assert TIME_PER_CYCLE * first <= observed <= TIME_PER_CYCLE * last, (
                f"TIME_LO {observed} outside cycles {first}..{last}")
            continue
        expected = register.reset
        if register.name == "STATUS":
            ready_first = bench.accumulator.ready(first - 2)
            if ready_first != bench.accumulator.ready(last):
                continue
            expected = (spec.READY | spec.IDLE << 12) if ready_first else 0
        assert observed == expected, f"{register.name} reads {observed:#x} after reset, expected {expected:#x}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_values(dut):
    """Reset value of every register, before and after the buffers are clear."""
    bench = ControlBench(dut, seed=11)
    await bench.start(clear_cycles=3000)
    status = await bench.status()
    assert status == 0, f"STATUS {status:#x} during CLEAR, expected 0"
    await check_reset_values(bench)
    await bench.wait_ready()
    status = await bench.status()
    assert status == spec.READY | spec.IDLE << 12, f"STATUS {status:#x} after the clear"
    assert (await bench.read("TIME_HI")) == 0
    out = bench.trace[-1][1]
    scramble = spec.SCRAMBLE_CFG.pack(burst_periods=1, guard_periods=1, pattern_periods=2, burst_chips=255,
                                      noise_start=32, noise_log2=5, match_factor=0x1000)
    assert out.capture_cfg == spec.CAPTURE_CFG.unpack(spec.CAPTURE_CFG.pack(
        code_length=255, code_count=1, periods=1, fp_threshold=0x1800, fp_window=0x20,
        scramble=scramble)), out.capture_cfg
    slots = spec.run_slots(out.run_cfg)
    assert all(slot["kind"] == spec.UNUSED for slot in slots), slots
    assert out.run_cfg["timing_step"] == 2 << 32 and out.run_cfg["dc_shift"] == 8
    assert out.run_cfg["code_length"] == 255 and out.run_cfg["stat_log2_window"] == 10
    assert out.irq == 0 and out.enable == 0 and out.tag_valid == 1


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def register_access(dut):
    """RW registers keep their field bits, RO registers ignore writes, CTRL reads 0, statistics pass through."""
    bench = ControlBench(dut, seed=12)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(12)
    shadow = {register.name: register.reset for register in rw_registers()}
    for _ in range(3):
        for register in rw_registers():
            data = rng.getrandbits(32)
            await bench.write(register.name, data)
            shadow[register.name] = data & register.mask
        for register in rw_registers():
            observed = await bench.read(register.name)
            assert observed == shadow[register.name], (
                f"{register.name} reads {observed:#x}, expected {shadow[register.name]:#x}")

    # Shadow writes never reach the committed set
    out = bench.trace[-1][1]
    assert out.capture_cfg["periods"] == 1 and out.capture_cfg["code_count"] == 1
    assert out.run_cfg["code_length"] == 255
    assert out.run_cfg["stat_log2_window"] == shadow["STAT_WINDOW"], "STAT_WINDOW acts at once"
    assert out.dc_measure == shadow["DC_CONTROL"], "DC_CONTROL.MEASURE acts at once"
    assert out.ring["consumer"] == shadow["RING_CONSUMER"], "RING_CONSUMER acts at once"

    # Read-only registers
    before = {register.name: await bench.read(register.name) for register in spec.REGISTERS
              if register.access == "RO" and register.name not in LIVE}
    for name in before:
        await bench.write(name, rng.getrandbits(32))
    for name, old in before.items():
        assert (await bench.read(name)) == old, f"write changed read-only {name}"
    assert (await bench.read("CTRL")) == 0

    # Statistics and producer pass through
    stats = {"power": rng.getrandbits(40), "peak": rng.getrandbits(8), "clip_total": rng.getrandbits(32),
             "dc_i": rng.getrandbits(12), "dc_q": rng.getrandbits(12)}
    bench.stats = spec.INGRESS_STATS.pack(**stats)
    bench.producer = rng.getrandbits(16)
    await bench.cycles(2)
    assert (await bench.read("STAT_POWER_LO")) == stats["power"] & 0xFFFFFFFF
    assert (await bench.read("STAT_POWER_HI")) == stats["power"] >> 32
    assert (await bench.read("STAT_PEAK")) == stats["peak"]
    assert (await bench.read("CLIP_TOTAL")) == stats["clip_total"]
    assert (await bench.read("STAT_DC")) == stats["dc_i"] | stats["dc_q"] << 16
    assert (await bench.read("RING_PRODUCER")) == bench.producer


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def write_strobes(dut):
    """A write changes only the byte lanes its strobes select, on every RW register."""
    bench = ControlBench(dut, seed=13, use_master=False)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(13)
    axil = bench.cycle_axil
    for register in rw_registers():
        current = register.reset
        for strobe in [0xF, 0x0, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x6, 0x9, rng.randrange(16)]:
            data = rng.getrandbits(32)
            operation = await axil.write(register.offset, data, strobe)
            assert operation["resp"] == spec.OKAY
            lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            current = ((current & ~lanes) | (data & lanes)) & register.mask
            operation = await axil.read(register.offset)
            assert operation["rdata"] == current, (
                f"{register.name} strobe {strobe:#x}: reads {operation['rdata']:#x}, expected {current:#x}")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def decode_errors(dut):
    """Addresses outside the map answer DECERR with no side effect."""
    bench = ControlBench(dut, seed=14)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(14)
    before = {register.name: await bench.read(register.name) for register in spec.REGISTERS
              if register.name not in LIVE}
    for offset in UNMAPPED_EDGES + random_unmapped(rng, 40):
        assert not spec.is_mapped(offset)
        data = await bench.read(offset, expect=spec.DECERR)
        assert data == 0, f"DECERR read of {offset:#x} returned {data:#x}"
        await bench.write(offset, rng.getrandbits(32), expect=spec.DECERR)
    after = {register.name: await bench.read(register.name) for register in spec.REGISTERS
             if register.name not in LIVE}
    assert after == before, "a DECERR write changed a register"
    assert not bench.memory.writes, "a DECERR write reached the code memory"


def baseline_config():
    config = {register.name: register.reset for register in rw_registers()}
    config.update(CODE_LENGTH=63, CODE_COUNT=2, PERIODS=4, FORMAT=spec.RAW)
    config["SLOT0_KIND"] = spec.MSEQ
    config["SLOT0_LFSR_A"] = spec.lfsr_word(0x21, 1, 6)
    config["SLOT1_KIND"] = spec.GOLD
    config["SLOT1_LFSR_A"] = spec.lfsr_word(0x9, 1, 4)
    config["SLOT1_LFSR_B"] = spec.lfsr_word(0xC, 3, 4)
    config["RING_STRIDE"] = spec.record_bytes(63, 2, spec.RAW)
    return config


def boundary_cases():
    """Shadow changes around every commit check, each applied to the baseline."""
    cases = []
    for n in (14, 15, 16, 1023, 1024, 1025, 0, 2047):
        cases.append({"CODE_LENGTH": n, "RING_STRIDE": 0x00FFFFF0})
    for k in (0, 1, 4, 5, 7):
        cases.append({"CODE_COUNT": k, "RING_STRIDE": 0x00FFFFF0})
    for p in (0, 1, 65535, 65536, 65537, 0x1FFFF):
        cases.append({"PERIODS": p})
    for fmt in (0, 1, 2, 3):
        cases.append({"FORMAT": fmt, "RING_STRIDE": 0x00FFFFF0})
    for degree in (0, 3, 4, 10, 11, 15):
        cases.append({"SLOT0_LFSR_A": spec.lfsr_word(0x21, 1, degree)})
        cases.append({"SLOT1_LFSR_B": spec.lfsr_word(0xC, 3, degree)})
    cases.append({"SLOT1_KIND": spec.UNUSED})
    cases.append({"SLOT1_KIND": spec.UNUSED, "CODE_COUNT": 1})
    cases.append({"SLOT2_KIND": spec.UNUSED, "CODE_COUNT": 3, "RING_STRIDE": 0x00FFFFF0})
    cases.append({"SLOT1_KIND": spec.MEMORY, "SLOT1_LFSR_A": 0, "SLOT1_LFSR_B": 0})
    cases.append({"SLOT0_KIND": spec.MSEQ, "SLOT0_LFSR_B": 0})
    cases.append({"SLOT1_KIND": spec.MSEQ, "SLOT1_LFSR_B": 0})
    # Tracking mode: step exactly 2.0 and D below N. Shared-reference mode checks neither.
    for mode in (spec.SHARED_REF, spec.TRACKING):
        for step_hi, step_lo in ((2, 0), (2, 1), (1, 0xFFFFFFFF), (3, 0), (0, 0), (7, 0x80000000)):
            cases.append({"MODE": mode, "TIMING_STEP_HI": step_hi, "TIMING_STEP_LO": step_lo})
        for n, offset in ((63, 0), (63, 62), (63, 63), (63, 64), (63, 1023), (15, 14), (15, 15),
                          (1024, 1023), (255, 300)):
            cases.append({"MODE": mode, "CODE_LENGTH": n, "BIN_OFFSET": offset, "RING_STRIDE": 0x00FFFFF0})
        cases.append({"MODE": mode, "BIN_OFFSET": 63, "TIMING_STEP_LO": 1})
    # Record sizes of both spacings, at the stride that just holds them and 16 bytes below
    for n in (15, 16, 17, 127, 1024):
        for k in (1, 4):
            for fmt in (spec.RAW, spec.TAP_FLOAT, spec.BLOCK_FLOAT):
                for spacing in (spec.CHIP_SPACING, spec.HALF_CHIP_SPACING):
                    size = spec.record_bytes(n, k, fmt, spacing)
                    slots = {f"SLOT{s}_KIND": spec.MEMORY for s in range(k)}
                    shape = {"CODE_LENGTH": n, "CODE_COUNT": k, "FORMAT": fmt, "TAP_SPACING": spacing, **slots}
                    cases.append({**shape, "RING_STRIDE": size})
                    cases.append({**shape, "RING_STRIDE": size - 16})
    return cases


CAPTURE_FIELDS = {"CODE_COUNT": "code_count", "PERIODS": "periods", "FORMAT": "format",
                  "FLOOR_REMOVAL": "floor_removal"}


def expected_capture_cfg(config):
    return {
        "code_count": config["CODE_COUNT"], "periods": config["PERIODS"], "format": config["FORMAT"],
        "floor_removal": config["FLOOR_REMOVAL"], "noise_start": config["NOISE_WINDOW"] & 0x3FF,
        "noise_log2": config["NOISE_WINDOW"] >> 16 & 0xF, "fp_threshold": config["FP_CONTROL"] & 0xFFFF,
        "fp_window": config["FP_CONTROL"] >> 16 & 0x7F, "tap_spacing": config["TAP_SPACING"] & 1,
    }


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def commit_checks(dut):
    """COMMIT copies a shadow set that passes every check and refuses one that fails any, whole. A
    COMMIT in a write whose RING_INIT is refused is refused with it."""
    bench = ControlBench(dut, seed=15)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(15)
    committed = {register.name: register.reset for register in rw_registers()}
    written = dict(committed)

    async def write_config(config):
        for name, data in config.items():
            if written.get(name) != data:
                await bench.write(name, data)
                written[name] = data

    cases = [{}] + boundary_cases()
    for _ in range(40):
        change = {}
        for name in rng.sample(["CODE_LENGTH", "CODE_COUNT", "PERIODS", "FORMAT", "SLOT0_KIND", "SLOT1_KIND",
                                "SLOT2_KIND", "SLOT3_KIND", "RING_STRIDE", "FLOOR_REMOVAL", "NOISE_WINDOW",
                                "FP_CONTROL", "CARRIER_FREQ", "TAP_SPACING"], 4):
            register = spec.BY_NAME[name]
            change[name] = rng.getrandbits(32) & register.mask
        change["CODE_LENGTH"] = rng.choice([14, 15, 31, 255, 1024, 1025])
        change["CODE_COUNT"] = rng.choice([0, 1, 2, 3, 4, 5])
        change["PERIODS"] = rng.choice([0, 1, 7, 65536, 65537])
        change["MODE"] = rng.choice([spec.SHARED_REF, spec.TRACKING])
        change["BIN_OFFSET"] = rng.choice([0, 14, 30, 254, 1023])
        change["TIMING_STEP_LO"] = rng.choice([0, 0, 1])
        cases.append(change)

    accepted = refused = ring_refused = whole_refused = 0
    stride_in_force = 0
    committed_record = 0
    modes = ["combined", "combined", "commit", "init_first"]
    for index, case in enumerate(cases):
        config = baseline_config()
        config.update(case)
        await write_config(config)
        irq_before = await bench.read("IRQ_STATUS")
        await bench.write("IRQ_STATUS", irq_before)
        mode = modes[index % 4] if index < 8 else rng.choice(modes)
        writes = {"combined": [spec.COMMIT | spec.RING_INIT], "commit": [spec.COMMIT],
                  "init_first": [spec.RING_INIT, spec.COMMIT]}[mode]
        commit_accepted = commit_refused = False
        for bits in writes:
            resp, accept, refuse, stride_in_force, committed_record = spec.ctrl_outcome(
                bits, config, stride_in_force, committed_record)
            await bench.write("CTRL", bits, expect=resp)
            ring_refused += resp == spec.SLVERR
            whole_refused += resp == spec.SLVERR and bool(bits & spec.COMMIT)
            commit_accepted |= accept
            commit_refused |= refuse
        status = await bench.status()
        irq = await bench.read("IRQ_STATUS")
        assert bench.trace[-1][1].ring["stride"] == stride_in_force, f"{case}: stride in force"
        if commit_accepted:
            accepted += 1
            assert not status & spec.COMMIT_ERROR, f"{case} ({mode}): valid set refused, STATUS {status:#x}"
            assert status & spec.COMMIT_PENDING, f"{case}: commit not shown as pending"
            assert not irq & spec.IRQ["COMMIT_ERROR"], f"{case}: COMMIT_ERROR interrupt on a valid set"
            committed = dict(config)
        elif commit_refused:
            refused += 1
            assert status & spec.COMMIT_ERROR, f"{case} ({mode}): invalid set accepted, STATUS {status:#x}"
            assert irq & spec.IRQ["COMMIT_ERROR"], f"{case}: no COMMIT_ERROR interrupt"
        else:
            assert not irq & spec.IRQ["COMMIT_ERROR"], f"{case}: COMMIT_ERROR with no COMMIT"
        # With no run, the committed set is in force once the chain is quiet
        await bench.cycles(40)
        out = bench.trace[-1][1]
        observed = {name: out.capture_cfg[name] for name in expected_capture_cfg(committed)}
        assert observed == expected_capture_cfg(committed), f"{case}: committed set {observed}"
        assert out.run_cfg["code_length"] == committed["CODE_LENGTH"], f"{case}: run N {out.run_cfg}"
        assert out.capture_cfg["code_length"] == committed["CODE_LENGTH"]
        assert out.run_cfg["carrier_freq"] == committed["CARRIER_FREQ"]
        assert out.run_cfg["mode"] == committed["MODE"], f"{case}: run mode {out.run_cfg}"
        assert out.run_cfg["timing_step"] == (committed["TIMING_STEP_HI"] << 32 | committed["TIMING_STEP_LO"])
        assert out.capture_cfg["bin_offset"] == committed["BIN_OFFSET"], f"{case}: D {out.capture_cfg}"
        kinds = [slot["kind"] for slot in spec.run_slots(out.run_cfg)]
        assert kinds == [committed[f"SLOT{s}_KIND"] for s in range(4)], f"{case}: slot kinds {kinds}"
    assert accepted > 20 and refused > 20, f"only {accepted} accepted and {refused} refused cases"
    assert ring_refused > 3, f"only {ring_refused} RING_INIT writes refused"
    assert whole_refused > 1, f"only {whole_refused} writes of COMMIT and RING_INIT refused whole"


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def ring_stride_checks(dut):
    """COMMIT checks the ring stride in force, not the RING_STRIDE register, and RING_INIT refuses a
    stride below the committed record with SLVERR and no effect on the ring or on the rest of CTRL.
    Beside a COMMIT it is checked against the sets committed before and after, and a COMMIT in a
    refused write is refused with it."""
    bench = ControlBench(dut, seed=23)
    await bench.start()
    await bench.wait_ready()
    pulses = []
    bench.hooks.append(lambda cycle, out, inputs: pulses.append(cycle) if out.ring_init else None)
    small = baseline_config()  # N = 63, K = 2, raw
    large = dict(small, CODE_LENGTH=255)
    small_size = spec.shadow_record_bytes(small)
    large_size = spec.shadow_record_bytes(large)
    assert small_size < large_size

    async def write_set(config):
        for name, data in config.items():
            if name != "RING_STRIDE":
                await bench.write(name, data)

    async def commit(expect_ok):
        await bench.ctrl(spec.COMMIT)
        error = bool((await bench.status()) & spec.COMMIT_ERROR)
        assert error != expect_ok, f"COMMIT {'refused' if error else 'accepted'}"

    # Before any commit the ring is not checked against the reset configuration
    await bench.write("RING_STRIDE", 16)
    await bench.ctrl(spec.RING_INIT)
    assert bench.trace[-1][1].ring["stride"] == 16 and len(pulses) == 1

    # A stride in force of 16 bytes refuses every set, whatever RING_STRIDE holds
    await write_set(small)
    await bench.write("RING_STRIDE", 0x00FFFFF0)
    await commit(False)

    # RING_INIT with the large stride, then a small RING_STRIDE that is never loaded
    await bench.ctrl(spec.RING_INIT)
    await write_set(large)
    await bench.write("RING_STRIDE", small_size)
    await commit(True)
    assert bench.trace[-1][1].ring["stride"] == 0x00FFFFF0

    # A stride below the committed record: SLVERR, no pulse, ARM in the same write ignored
    count = len(pulses)
    await bench.write("CTRL", spec.RING_INIT | spec.ARM, expect=spec.SLVERR)
    await bench.cycles(2)
    assert len(pulses) == count and bench.trace[-1][1].ring["stride"] == 0x00FFFFF0
    assert not (await bench.status()) & spec.ARMED

    # At exactly the committed record it is taken, and then the large set no longer fits ...
    await bench.write("RING_STRIDE", large_size)
    await bench.ctrl(spec.RING_INIT)
    assert bench.trace[-1][1].ring["stride"] == large_size
    await bench.write("CODE_LENGTH", 257)
    await bench.write("RING_STRIDE", 0x00FFFFF0)
    await commit(False)

    # ... while a set of the same size does
    await bench.write("CODE_LENGTH", 241)
    await commit(True)

    async def refused_whole(stride, code_length):
        await bench.cycles(40)
        assert len(pulses) == count, "a refused RING_INIT reached the readout"
        assert bench.trace[-1][1].ring["stride"] == stride, "a refused RING_INIT changed the stride"
        assert bench.trace[-1][1].run_cfg["code_length"] == code_length, "a refused COMMIT changed the set"
        assert (await bench.status()) & spec.COMMIT_ERROR, "COMMIT refused with its RING_INIT sets no STATUS error"
        irq = await bench.read("IRQ_STATUS")
        assert irq & spec.IRQ["COMMIT_ERROR"], "COMMIT refused with its RING_INIT raises no interrupt"

    # COMMIT and RING_INIT in one write cannot shrink both, because the RING_INIT is also checked
    # against the record committed before the write. The whole write is refused, COMMIT included.
    await write_set(small)
    await bench.write("RING_STRIDE", small_size)
    await bench.write("IRQ_STATUS", spec.IRQ["COMMIT_ERROR"])
    count = len(pulses)
    await bench.write("CTRL", spec.COMMIT | spec.RING_INIT, expect=spec.SLVERR)
    await refused_whole(large_size, 241)

    # Committing first and then loading the stride shrinks both
    await commit(True)
    count = len(pulses)
    await bench.ctrl(spec.RING_INIT)
    await bench.cycles(40)
    assert len(pulses) == count + 1 and bench.trace[-1][1].ring["stride"] == small_size
    assert bench.trace[-1][1].run_cfg["code_length"] == small["CODE_LENGTH"]

    # Growing both in one write is taken
    await write_set(large)
    await bench.write("RING_STRIDE", large_size)
    await bench.ctrl(spec.COMMIT | spec.RING_INIT)
    assert not (await bench.status()) & spec.COMMIT_ERROR
    assert bench.trace[-1][1].ring["stride"] == large_size

    # The raw, K = 4, half-chip set at N = 1023 is 73,824 bytes, and a per-tap float set of one code
    # in chip spacing is 4,144 bytes. A shadow set of that size whose slot 0 has LFSR degree 3
    # fails the commit. The RING_INIT beside it is refused, as the committed record is larger.
    huge = {"CODE_LENGTH": 1023, "CODE_COUNT": 4, "FORMAT": spec.RAW, "TAP_SPACING": spec.HALF_CHIP_SPACING}
    for slot in range(4):
        huge[f"SLOT{slot}_KIND"] = spec.MSEQ
        huge[f"SLOT{slot}_LFSR_A"] = spec.lfsr_word(0x204, 1, 10)
    huge_size = 73824
    tiny_size = 4144
    assert spec.record_bytes(1023, 4, spec.RAW, spec.HALF_CHIP_SPACING) == huge_size
    assert spec.record_bytes(1023, 1, spec.TAP_FLOAT) == tiny_size
    for name, data in huge.items():
        await bench.write(name, data)
    await bench.write("RING_STRIDE", huge_size)
    await bench.ctrl(spec.COMMIT | spec.RING_INIT)
    assert not (await bench.status()) & spec.COMMIT_ERROR
    assert bench.trace[-1][1].ring["stride"] == huge_size
    await bench.write("CODE_COUNT", 1)
    await bench.write("FORMAT", spec.TAP_FLOAT)
    await bench.write("TAP_SPACING", spec.CHIP_SPACING)
    await bench.write("SLOT0_LFSR_A", spec.lfsr_word(0x6, 1, 3))
    await bench.write("RING_STRIDE", tiny_size)
    await bench.write("IRQ_STATUS", spec.IRQ["COMMIT_ERROR"])
    count = len(pulses)
    await bench.write("CTRL", spec.COMMIT | spec.RING_INIT, expect=spec.SLVERR)
    await refused_whole(huge_size, 1023)
    out = bench.trace[-1][1]
    assert (out.capture_cfg["code_count"], out.capture_cfg["format"], out.capture_cfg["tap_spacing"]) == (
        4, spec.RAW, spec.HALF_CHIP_SPACING), f"committed set changed: {out.capture_cfg}"

    # The same shrink with a valid slot 0 is refused whole as well
    await bench.write("SLOT0_LFSR_A", spec.lfsr_word(0x204, 1, 10))
    await bench.write("IRQ_STATUS", spec.IRQ["COMMIT_ERROR"])
    count = len(pulses)
    await bench.write("CTRL", spec.COMMIT | spec.RING_INIT, expect=spec.SLVERR)
    await refused_whole(huge_size, 1023)

    # In two writes it is taken
    await commit(True)
    count = len(pulses)
    await bench.ctrl(spec.RING_INIT)
    await bench.cycles(40)
    assert len(pulses) == count + 1 and bench.trace[-1][1].ring["stride"] == tiny_size
    out = bench.trace[-1][1]
    assert (out.capture_cfg["code_count"], out.capture_cfg["format"]) == (1, spec.TAP_FLOAT)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def commit_meets_capture_start(dut):
    """A start in the cycle of COMMIT takes the old set, a start one cycle later the new one. P and the
    tap spacing change at every commit, and the run goes on without a restart."""
    bench = ControlBench(dut, seed=16, use_master=False)
    await bench.start()
    await bench.wait_ready()
    axil = bench.cycle_axil
    bench.resampler.auto = False
    rng = random.Random(16)

    async def write(name, data):
        operation = await axil.write(spec.addr(name), data)
        assert operation["resp"] == spec.OKAY

    config = baseline_config()
    for name in ("CODE_LENGTH", "CODE_COUNT", "PERIODS", "SLOT0_KIND", "SLOT0_LFSR_A", "SLOT1_KIND",
                 "SLOT1_LFSR_A", "SLOT1_LFSR_B", "RING_STRIDE"):
        await write(name, config[name])
    await write("RING_STRIDE", 0x00FFFFF0)
    await write("CTRL", spec.COMMIT | spec.RING_INIT)
    await write("RUN_CONTROL", spec.CONTINUOUS)
    await write("CTRL", spec.START)
    await bench.until(lambda: bench.trace[-1][1].enable, 200, "capture enable")

    running = None
    periods = 4
    run_starts = sum(moment.run_start for moment in bench.history)
    for same_cycle in (True, False, True, False):
        periods += 1
        await write("PERIODS", periods)
        await write("TAP_SPACING", periods & 1)
        await bench.cycles(3)
        operation = axil.submit("write", spec.addr("CTRL"), spec.COMMIT)
        dispatch = bench.cycle + 2
        start_cycle = dispatch if same_cycle else dispatch + 1
        previous = running
        forced = {"start": lambda out: (out.tag, rng.getrandbits(64))}
        if previous is not None:
            forced["end"] = (previous, 1)
        bench.resampler.forced[start_cycle] = forced
        await operation["event"].wait()
        assert operation["handshake"] + 1 == dispatch, "COMMIT not served in the planned cycle"
        await bench.cycles(2)
        started = [tag for cycle, tag in bench.resampler.starts if cycle == start_cycle]
        assert len(started) == 1
        running = started[0]
        out = bench.trace[-1][1]
        taken = out.ctx_cfg[running]["periods"]
        expected = periods - 1 if same_cycle else periods
        assert taken == expected, f"start {'with' if same_cycle else 'after'} COMMIT took P = {taken}, expected {expected}"
        spacing = out.ctx_cfg[running]["tap_spacing"]
        assert spacing == expected & 1, f"start {'with' if same_cycle else 'after'} COMMIT took spacing {spacing}"
        assert out.capture_cfg["tap_spacing"] == periods & 1, "committed spacing not in force"
        status = (await axil.read(spec.addr("STATUS")))["rdata"]
        assert bool(status & spec.COMMIT_PENDING) == same_cycle, (
            f"COMMIT_PENDING {bool(status & spec.COMMIT_PENDING)} after a start {'with' if same_cycle else 'after'} COMMIT")
    assert sum(moment.run_start for moment in bench.history) == run_starts, "a capture-level commit restarted the run"
    assert spec.state_of((await axil.read(spec.addr("STATUS")))["rdata"]) == spec.RUN


def test_record_sizes():
    """The record sizes the tests use reproduce the specification's examples."""
    assert spec.record_bytes(255, 1, spec.TAP_FLOAT) == 1072
    assert spec.record_bytes(255, 1, spec.TAP_FLOAT, spec.HALF_CHIP_SPACING) == 2096
    assert spec.record_bytes(1023, 4, spec.RAW) == 16 * (2 + 4 + 4 * 9 * 64)
    assert spec.record_bytes(1023, 4, spec.RAW, spec.HALF_CHIP_SPACING) == 73824


def context_record(cfg):
    return spec.record_bytes(cfg["code_length"], cfg["code_count"], cfg["format"], cfg["tap_spacing"])


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def ring_init_against_live_contexts(dut):
    """RING_INIT is refused while a live capture context holds a record above the new stride,
    although the committed set has shrunk and no record is in flight, and is taken once that context
    is freed. A stride that holds every live record is taken while captures accumulate."""
    test_record_sizes()
    bench = ControlBench(dut, seed=24)
    await bench.start()
    await bench.wait_ready()
    pulses = []
    bench.hooks.append(lambda cycle, out, inputs: pulses.append(cycle) if out.ring_init else None)
    bench.accumulator.correlate = 30
    n = 63
    large = {"CODE_COUNT": 4, "FORMAT": spec.RAW, "TAP_SPACING": spec.HALF_CHIP_SPACING}
    small = {"CODE_COUNT": 1, "FORMAT": spec.TAP_FLOAT, "TAP_SPACING": spec.CHIP_SPACING}
    large_size = spec.record_bytes(n, 4, spec.RAW, spec.HALF_CHIP_SPACING)
    small_size = spec.record_bytes(n, 1, spec.TAP_FLOAT)
    assert (large_size, small_size) == (16 * (2 + 4 + 4 * 9 * 8), 16 * (2 + 1 + 16))

    await bench.write("TAP_SPACING", spec.HALF_CHIP_SPACING)
    await bench.configure(n=n, k=4, periods=40, fmt=spec.RAW, stride=large_size)
    config = {register.name: register.reset for register in rw_registers()}
    config.update(CODE_LENGTH=n, PERIODS=40, **large, RING_STRIDE=large_size)
    for slot in range(4):
        config[f"SLOT{slot}_KIND"] = spec.MSEQ
        config[f"SLOT{slot}_LFSR_A"] = spec.lfsr_word(0x9, 1, 5)
    stride_in_force, committed_record = large_size, large_size

    async def ctrl(bits, what):
        nonlocal stride_in_force, committed_record
        live = [context_record(bench.trace[-1][1].ctx_cfg[tag]) for tag in bench.model.allocated]
        status = await bench.status()
        assert not status & spec.READOUT_BUSY, f"{what}: a record is in flight, STATUS {status:#x}"
        resp, accept, _, stride, record = spec.ctrl_outcome(bits, config, stride_in_force, committed_record, live)
        count = len(pulses)
        await bench.write("CTRL", bits, expect=resp)
        await bench.cycles(2)
        assert len(pulses) == count + (resp == spec.OKAY and bool(bits & spec.RING_INIT)), f"{what}: RING_INIT pulses"
        assert bench.trace[-1][1].ring["stride"] == stride, f"{what}: stride in force"
        stride_in_force, committed_record = stride, record
        return resp, accept

    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: bench.resampler.starts, 300, "first capture")
    await bench.cycles(3)
    first = bench.resampler.starts[0][1]
    assert context_record(bench.trace[-1][1].ctx_cfg[first]) == large_size

    # The whole stride of the live record is taken while it accumulates
    assert (await ctrl(spec.RING_INIT, "stride of the live record")) == (spec.OKAY, False)

    # A smaller set and its stride in one write: refused whole, the set stays as it was
    for name, data in small.items():
        await bench.write(name, data)
    await bench.write("RING_STRIDE", small_size)
    config.update(small, RING_STRIDE=small_size)
    assert (await ctrl(spec.COMMIT | spec.RING_INIT, "shrink in one write")) == (spec.SLVERR, False)
    status = await bench.status()
    assert not status & spec.COMMIT_PENDING and status & spec.COMMIT_ERROR, f"STATUS {status:#x}"

    # The smaller set alone is committed against the stride in force, and RING_INIT is still refused
    assert (await ctrl(spec.COMMIT, "smaller set")) == (spec.OKAY, True)
    assert (await ctrl(spec.RING_INIT, "smaller stride, large capture live")) == (spec.SLVERR, False)

    # Once the large capture's context is freed and its record published, the next capture, which
    # took the smaller set, no longer holds the stride
    await bench.until(lambda: any(tag == first for _, tag in bench.readout.published), 1500,
                      "first record published")
    await bench.cycles(3)
    assert first not in bench.model.allocated
    live = [context_record(bench.trace[-1][1].ctx_cfg[tag]) for tag in bench.model.allocated]
    assert live and max(live) == small_size, f"live records {live}"
    assert (await ctrl(spec.RING_INIT, "smaller stride, large capture freed")) == (spec.OKAY, False)
    await bench.ctrl(spec.ABORT)
    await bench.cycles(100)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def ring_init_meets_capture_start(dut):
    """A write of COMMIT and RING_INIT that shrinks both is refused whole, COMMIT included, wherever a
    capture starts around it, because its RING_INIT is checked against the set committed before the
    write, which a start in the write's cycle takes. A write that shrinks the set and keeps a stride
    that holds both is taken, and a start in its cycle takes the old set, one a cycle later the new."""
    bench = ControlBench(dut, seed=25, use_master=False)
    await bench.start()
    await bench.wait_ready()
    axil = bench.cycle_axil
    bench.resampler.auto = False
    rng = random.Random(25)
    pulses = []
    bench.hooks.append(lambda cycle, out, inputs: pulses.append(cycle) if out.ring_init else None)

    async def write(name, data, expect=spec.OKAY):
        operation = await axil.write(spec.addr(name), data)
        assert operation["resp"] == expect, f"write {name}: response {operation['resp']}"

    async def read(name):
        return (await axil.read(spec.addr(name)))["rdata"]

    n = 31
    large = {"CODE_COUNT": 2, "FORMAT": spec.RAW, "TAP_SPACING": spec.HALF_CHIP_SPACING}
    small = {"CODE_COUNT": 2, "FORMAT": spec.RAW, "TAP_SPACING": spec.CHIP_SPACING}
    large_size = spec.record_bytes(n, 2, spec.RAW, spec.HALF_CHIP_SPACING)
    small_size = spec.record_bytes(n, 2, spec.RAW)
    config = {register.name: register.reset for register in rw_registers()}
    config.update(CODE_LENGTH=n, PERIODS=2)
    for slot in range(2):
        config[f"SLOT{slot}_KIND"] = spec.MSEQ
        config[f"SLOT{slot}_LFSR_A"] = spec.lfsr_word(0x9, 1, 5)
    for name in ("CODE_LENGTH", "PERIODS", "SLOT0_KIND", "SLOT0_LFSR_A", "SLOT1_KIND", "SLOT1_LFSR_A"):
        await write(name, config[name])
    await write("RING_STRIDE", large_size)
    await write("CTRL", spec.COMMIT | spec.RING_INIT)
    await write("RUN_CONTROL", spec.CONTINUOUS)
    await write("CTRL", spec.START)
    await bench.until(lambda: bench.trace[-1][1].enable, 200, "capture enable")

    cases = [(offset, small_size) for offset in (-4, -3, -2, -1, 0, 1, 2)] + [(0, large_size), (1, large_size)]
    refused = taken = 0
    for offset, new_stride in cases:
        # Large set committed and in force, with its stride
        config.update(large, RING_STRIDE=large_size)
        for name in large:
            await write(name, config[name])
        await write("RING_STRIDE", large_size)
        await write("CTRL", spec.COMMIT | spec.RING_INIT)
        await bench.cycles(4)
        assert bench.trace[-1][1].capture_cfg["tap_spacing"] == spec.HALF_CHIP_SPACING
        config.update(small, RING_STRIDE=new_stride)
        for name in small:
            await write(name, config[name])
        await write("RING_STRIDE", new_stride)
        await write("IRQ_STATUS", spec.IRQ["COMMIT_ERROR"])

        # A capture starts `offset` cycles from the write's cycle
        dispatch = bench.cycle + 12
        start_cycle = dispatch + offset
        bench.resampler.forced[start_cycle] = {"start": lambda out: (out.tag, rng.getrandbits(64))}
        live = [large_size] if offset <= 0 else []
        resp, accept, refuse, stride, _ = spec.ctrl_outcome(spec.COMMIT | spec.RING_INIT, config, large_size,
                                                            large_size, live)
        what = f"offset {offset}, stride {new_stride}"
        count = len(pulses)
        await bench.write_at("CTRL", spec.COMMIT | spec.RING_INIT, dispatch, expect=resp)
        await bench.until(lambda: bench.cycle > max(start_cycle, dispatch) + 3, 20, "start and write")
        out = bench.trace[-1][1]
        tag = [t for c, t in bench.resampler.starts if c == start_cycle][0]
        taken_size = context_record(out.ctx_cfg[tag])
        expected = small_size if accept and offset > 0 else large_size
        assert taken_size == expected, f"{what}: capture took {taken_size}, expected {expected}"
        assert out.ring["stride"] == stride, f"{what}: stride in force {out.ring['stride']}"
        assert len(pulses) == count + (resp == spec.OKAY), f"{what}: RING_INIT pulses"
        status = await read("STATUS")
        irq = await read("IRQ_STATUS")
        assert bool(status & spec.COMMIT_ERROR) == refuse, f"{what}: STATUS {status:#x}"
        assert bool(irq & spec.IRQ["COMMIT_ERROR"]) == refuse, f"{what}: IRQ_STATUS {irq:#x}"
        refused += resp == spec.SLVERR
        taken += accept

        # End the capture and let its record go
        bench.resampler.forced[bench.cycle + 3] = {"end": (tag, 2)}
        await bench.until(lambda: not bench.model.allocated and not bench.readout.unpublished
                          and not bench.readout.queue, 400, "record published")
        await bench.cycles(4)
    assert (refused, taken) == (7, 2), f"{refused} writes refused and {taken} taken"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def trigger_start_meets_combined_write(dut):
    """An armed trigger starts capture 0 in the cycle of a write of COMMIT and RING_INIT that would
    shrink the 73,824-byte set and its stride to 4,144 bytes. Capture 0 takes the set committed
    before the write, and the whole write is refused, so the stride still holds that record."""
    bench = ControlBench(dut, seed=26, use_master=False)
    await bench.start()
    await bench.wait_ready()
    axil = bench.cycle_axil
    bench.resampler.auto = False
    rng = random.Random(26)
    pulses = []
    bench.hooks.append(lambda cycle, out, inputs: pulses.append(cycle) if out.ring_init else None)

    async def write(name, data, expect=spec.OKAY):
        operation = await axil.write(spec.addr(name), data)
        assert operation["resp"] == expect, f"write {name}: response {operation['resp']}"

    async def read(name):
        return (await axil.read(spec.addr(name)))["rdata"]

    large_size, small_size = 73824, 4144
    assert spec.record_bytes(1023, 4, spec.RAW, spec.HALF_CHIP_SPACING) == large_size
    assert spec.record_bytes(1023, 1, spec.TAP_FLOAT) == small_size
    config = {register.name: register.reset for register in rw_registers()}
    config.update(CODE_LENGTH=1023, CODE_COUNT=4, PERIODS=2, FORMAT=spec.RAW, TAP_SPACING=spec.HALF_CHIP_SPACING,
                  RING_STRIDE=large_size)
    for slot in range(4):
        config[f"SLOT{slot}_KIND"] = spec.MSEQ
        config[f"SLOT{slot}_LFSR_A"] = spec.lfsr_word(0x204, 1 + slot, 10)
    for name in ("CODE_LENGTH", "CODE_COUNT", "PERIODS", "FORMAT", "TAP_SPACING", "RING_STRIDE",
                 *(f"SLOT{slot}_{field}" for slot in range(4) for field in ("KIND", "LFSR_A"))):
        await write(name, config[name])
    await write("CTRL", spec.COMMIT | spec.RING_INIT)
    await write("RUN_CONTROL", spec.SINGLE)
    await write("CTRL", spec.ARM)
    assert (await read("STATUS")) & spec.ARMED

    config.update(CODE_COUNT=1, FORMAT=spec.TAP_FLOAT, TAP_SPACING=spec.CHIP_SPACING, RING_STRIDE=small_size)
    for name in ("CODE_COUNT", "FORMAT", "TAP_SPACING", "RING_STRIDE"):
        await write(name, config[name])
    await write("IRQ_STATUS", spec.IRQ["COMMIT_ERROR"])
    await bench.cycles(40)

    # Trigger, then capture 0 reported in the cycle the write is served
    await FallingEdge(dut.clk)
    dut.trigger_in.value = 1
    await bench.until(lambda: bench.trace[-1][1].enable, 100, "capture enable after the trigger")
    dut.trigger_in.value = 0
    dispatch = bench.cycle + 12
    bench.resampler.forced[dispatch] = {"start": lambda out: (out.tag, rng.getrandbits(64))}
    resp, accept, refuse, stride, _ = spec.ctrl_outcome(spec.COMMIT | spec.RING_INIT, config, large_size,
                                                        large_size, [large_size])
    assert (resp, accept, refuse, stride) == (spec.SLVERR, False, True, large_size)
    count = len(pulses)
    await bench.write_at("CTRL", spec.COMMIT | spec.RING_INIT, dispatch, expect=resp)
    await bench.cycles(4)
    out = bench.trace[-1][1]
    tags = [t for c, t in bench.resampler.starts if c == dispatch]
    assert len(tags) == 1, "capture 0 did not start in the cycle of the write"
    assert context_record(out.ctx_cfg[tags[0]]) == large_size, f"capture 0 took {out.ctx_cfg[tags[0]]}"
    assert out.ring["stride"] == large_size, f"stride in force {out.ring['stride']}"
    assert len(pulses) == count, "the refused RING_INIT reached the readout"
    assert (await read("STATUS")) & spec.COMMIT_ERROR, "COMMIT beside a refused RING_INIT sets no error"
    assert (await read("IRQ_STATUS")) & spec.IRQ["COMMIT_ERROR"]
    await bench.cycles(40)
    out = bench.trace[-1][1]
    assert (out.capture_cfg["code_count"], out.capture_cfg["format"]) == (4, spec.RAW), "committed set changed"
    await write("CTRL", spec.ABORT)
    await bench.cycles(100)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def code_memory(dut):
    """Code-memory window: writes, strobed writes, reads, and SLVERR while a capture may use a memory slot."""
    bench = ControlBench(dut, seed=17)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(17)
    model = [0] * spec.CODE_MEM_WORDS

    async def mem_write(word, data, first=0, last=3, expect=spec.OKAY):
        offset = spec.CODE_MEM_BASE + 4 * word
        if (first, last) == (0, 3):
            await bench.write(offset, data, expect=expect)
        else:
            await bench.write_lanes(offset, data, first, last, expect=expect)
        if expect == spec.OKAY:
            lanes = sum(0xFF << (8 * lane) for lane in range(first, last + 1))
            model[word] = (model[word] & ~lanes) | (data & lanes)

    async def check_all():
        for word in range(spec.CODE_MEM_WORDS):
            observed = await bench.read(spec.CODE_MEM_BASE + 4 * word)
            assert observed == model[word], f"code word {word} reads {observed:#x}, expected {model[word]:#x}"
        assert bench.memory.words == model, "code memory differs from the writes that were accepted"

    # Idle: every word, whole and strobed
    for word in range(spec.CODE_MEM_WORDS):
        await mem_write(word, rng.getrandbits(32))
    for _ in range(40):
        first = rng.randrange(4)
        await mem_write(rng.randrange(64), rng.getrandbits(32), first, rng.randrange(first, 4))
    await check_all()

    # Reads and writes at once, on different words
    async def writer():
        for _ in range(30):
            first = rng.randrange(4)
            await mem_write(rng.randrange(32), rng.getrandbits(32), first, rng.randrange(first, 4))

    async def reader():
        for _ in range(30):
            word = 32 + rng.randrange(32)
            observed = await bench.read(spec.CODE_MEM_BASE + 4 * word)
            assert observed == model[word]

    tasks = [cocotb.start_soon(writer()), cocotb.start_soon(reader())]
    for task in tasks:
        await task
    await check_all()

    # A memory slot among 0..K-1 and a run active: refused
    bench.accumulator.correlate = 30
    memory_slot = (spec.MEMORY, 0, 0, 5)
    mseq = (spec.MSEQ, spec.lfsr_word(0x9, 1, 4), 0, 0)
    await bench.configure(n=31, k=2, periods=2, slots=[mseq, memory_slot])
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: bench.resampler.starts, 400, "first capture")
    for _ in range(6):
        first = rng.randrange(4)
        await mem_write(rng.randrange(64), rng.getrandbits(32), first, rng.randrange(first, 4),
                        expect=spec.SLVERR)
    await check_all()

    # Run over, but a context with the memory slot still live: refused until it is released
    bench.readout.stalled = True
    await bench.ctrl(spec.STOP)
    await bench.until(lambda: bench.trace[-1][1].enable == 0, 100, "enable low")
    await bench.cycles(150)
    assert await bench.state() == spec.IDLE
    assert (await bench.status()) & spec.READOUT_BUSY
    await mem_write(3, 0x12345678, expect=spec.SLVERR)
    bench.readout.stalled = False
    await bench.until(lambda: not bench.model.allocated, 400, "contexts released")
    await bench.cycles(3)
    await mem_write(3, 0x12345678)

    # Memory slot outside 0..K-1: allowed during a run
    await bench.configure(n=31, k=1, periods=2, slots=[mseq, memory_slot])
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(bench.resampler.starts) > 2, 600, "captures of the second run")
    assert await bench.state() == spec.RUN
    await mem_write(7, 0xCAFEF00D)
    await mem_write(8, 0x0BADBEEF, 1, 2)
    await bench.ctrl(spec.ABORT)
    await bench.cycles(60)
    await check_all()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def interrupts(dut):
    """Every source sets its IRQ_STATUS bit, W1C clears it, an event in the clearing cycle wins, and irq
    follows IRQ_STATUS & IRQ_ENABLE in every cycle."""
    bench = ControlBench(dut, seed=18, use_master=False)
    await bench.start()
    await bench.wait_ready()
    axil = bench.cycle_axil
    rng = random.Random(18)
    pulses = {}  # cycle -> set of bit names

    source_inputs = {"RECORD": "published", "DISCARD": "discarded", "BUS_ERROR": "bus_error", "FATAL": "fatal"}

    def drive_events(cycle, out, inputs):
        for name in pulses.pop(cycle, ()):
            if name in source_inputs:
                setattr(inputs, source_inputs[name], 1)
            elif name == "SLIP":
                inputs.slip = (rng.randrange(8), rng.randrange(1 << 17), rng.randrange(1024))

    # Sources that need no run: readout flags and slips
    bench.hooks.append(drive_events)
    bench.check_model = False
    expected_status = 0
    for name in ("RECORD", "DISCARD", "BUS_ERROR", "FATAL", "SLIP"):
        pulses[bench.cycle + 2] = {name}
        await bench.cycles(4)
        expected_status |= spec.IRQ[name]
        observed = (await axil.read(spec.addr("IRQ_STATUS")))["rdata"]
        assert observed == expected_status, f"{name}: IRQ_STATUS {observed:#x}, expected {expected_status:#x}"
    assert bench.trace[-1][1].irq == 0, "irq high with IRQ_ENABLE zero"

    # COMMIT_ERROR from a refused commit
    await axil.write(spec.addr("CODE_LENGTH"), 3)
    await axil.write(spec.addr("CTRL"), spec.COMMIT)
    expected_status |= spec.IRQ["COMMIT_ERROR"]
    # RUN_DONE from an empty counted run, TRIGGER from the pin
    await axil.write(spec.addr("RUN_CONTROL"), spec.COUNTED)
    await axil.write(spec.addr("CAPTURE_COUNT"), 0)
    await axil.write(spec.addr("CTRL"), spec.START)
    expected_status |= spec.IRQ["RUN_DONE"]
    dut.trigger_in.value = 1
    await bench.cycles(5)
    dut.trigger_in.value = 0
    expected_status |= spec.IRQ["TRIGGER"]
    observed = (await axil.read(spec.addr("IRQ_STATUS")))["rdata"]
    assert observed == expected_status, f"IRQ_STATUS {observed:#x}, expected {expected_status:#x}"
    assert not observed & spec.IRQ["LOCK_LOST"]

    # W1C, one bit at a time
    for bit in range(10):
        await axil.write(spec.addr("IRQ_STATUS"), 1 << bit)
        expected_status &= ~(1 << bit)
        observed = (await axil.read(spec.addr("IRQ_STATUS")))["rdata"]
        assert observed == expected_status, f"clear bit {bit}: IRQ_STATUS {observed:#x}"
    assert expected_status == 0

    # Clearing write against an event one cycle before, in the same cycle and one cycle after
    for offset, survives in ((-1, False), (0, True), (1, True)):
        pulses[bench.cycle + 1] = {"RECORD"}
        await bench.cycles(3)
        operation = axil.submit("write", spec.addr("IRQ_STATUS"), spec.IRQ["RECORD"])
        dispatch = bench.cycle + 2
        pulses[dispatch + offset] = {"RECORD"}
        await operation["event"].wait()
        assert operation["handshake"] + 1 == dispatch
        await bench.cycles(2)
        observed = (await axil.read(spec.addr("IRQ_STATUS")))["rdata"]
        assert bool(observed & spec.IRQ["RECORD"]) == survives, (
            f"event {offset:+d} cycles from the clearing write: IRQ_STATUS {observed:#x}")
        await axil.write(spec.addr("IRQ_STATUS"), spec.IRQ["RECORD"])

    # Random race: events, clears and enables against a cycle model of the level
    status_model = (await axil.read(spec.addr("IRQ_STATUS")))["rdata"]
    enable_model = 0
    writes = {}  # dispatch cycle -> (offset, data)
    failures = []

    def level_check(cycle, out, inputs):
        nonlocal status_model, enable_model
        expected = int(bool(status_model & enable_model))
        if out.irq != expected:
            failures.append((cycle, out.irq, expected))
        events = 0
        for name in pulses.get(cycle, ()):
            events |= spec.IRQ[name]
        write = writes.pop(cycle, None)
        clear = 0
        if write and write[0] == spec.addr("IRQ_STATUS"):
            clear = write[1] & 0x3FF
        status_model = (status_model & ~clear) | events
        if write and write[0] == spec.addr("IRQ_ENABLE"):
            enable_model = write[1] & 0x3FF

    bench.hooks.insert(0, level_check)
    names = ["RECORD", "DISCARD", "BUS_ERROR", "FATAL", "SLIP"]
    for _ in range(60):
        target = rng.choice([spec.addr("IRQ_STATUS"), spec.addr("IRQ_ENABLE")])
        data = rng.getrandbits(10)
        for delta in range(1, 6):
            if rng.random() < 0.5:
                pulses.setdefault(bench.cycle + delta, set()).add(rng.choice(names))
        operation = axil.submit("write", target, data)
        planned = bench.cycle + 2
        writes[planned] = (target, data)
        await operation["event"].wait()
        assert operation["handshake"] + 1 == planned, "write not served in the planned cycle"
    await bench.cycles(8)
    assert not failures, f"irq level differs from the model: {failures[:5]}"
    observed = (await axil.read(spec.addr("IRQ_STATUS")))["rdata"]
    assert observed == status_model, f"IRQ_STATUS {observed:#x}, model {status_model:#x}"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset during a run and bus traffic returns every register to its reset value, and no port
    accepts a transfer while reset is low."""
    bench = ControlBench(dut, seed=19)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(19)
    bench.resampler.event_rate = 0.2
    await bench.configure(n=31, k=1, periods=1)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.write("IRQ_ENABLE", 0x3FF)
    await bench.write("DC_CONTROL", 1)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(bench.resampler.starts) > 3, 600, "captures")
    stop = False

    async def traffic():
        while not stop:
            register = rng.choice(rw_registers())
            if rng.random() < 0.5:
                await bench.axil.write(register.offset, rng.getrandbits(32).to_bytes(4, "little"))
            else:
                await bench.axil.read(register.offset, 4)

    tasks = [cocotb.start_soon(traffic()) for _ in range(2)]
    await bench.cycles(rng.randrange(5, 15))
    violations = []

    async def watch_reset():
        while True:
            await FallingEdge(dut.clk)
            if value(dut.rst_n) == 0:
                quiet = {name: value(getattr(dut, name)) for name in (
                    "s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                    "irq", "control_resampler_capture_enable", "control_ingress_run_start",
                    "control_codegen_mem_write", "control_codegen_mem_read", "control_readout_ring_init",
                    "control_ingress_dc_measure", "control_resampler_abort")}
                if any(quiet.values()):
                    violations.append(quiet)

    watcher = cocotb.start_soon(watch_reset())
    stop = True
    await bench.reset(cycles=4)
    for task in tasks:
        await task
    watcher.cancel()
    assert not violations, f"ports active during reset: {violations[:3]}"
    await check_reset_values(bench)
    out = bench.trace[-1][1]
    assert out.tag_valid and out.enable == 0 and out.dc_measure == 0
    assert not any(bench.model.allocated)
    await bench.wait_ready()
    assert await bench.state() == spec.IDLE


@cocotb.test(timeout_time=500, timeout_unit="us")
async def access_after_reset(dut):
    """A write and a read held valid through reset are taken at the end of the first cycle after it."""
    bench = ControlBench(dut, seed=20, use_master=False)
    await bench.start()
    await bench.cycles(5)
    bench.master_in_use = True  # the bus is driven by hand below
    for round_index, after_rise in enumerate((True, False)):
        enable = 0x155 + round_index
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        bench.in_reset = True
        dut.s_axil_awvalid.value = 1
        dut.s_axil_awaddr.value = spec.addr("IRQ_ENABLE")
        dut.s_axil_wvalid.value = 1
        dut.s_axil_wdata.value = enable
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_arvalid.value = 1
        dut.s_axil_araddr.value = spec.addr("ID")
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
            assert value(dut.s_axil_awready) == 0 and value(dut.s_axil_arready) == 0
            assert value(dut.s_axil_wready) == 0
        # Release just after a rising edge, as the reset synchronizer does, or at a falling edge
        if after_rise:
            await RisingEdge(dut.clk)
            await Timer(0.1, unit="ns")
            dut.rst_n.value = 1
            bench._release_reset(first_cycle=-1)
            await FallingEdge(dut.clk)
        else:
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            bench._release_reset()
            await Timer(0.1, unit="ns")
        assert value(dut.s_axil_awready) == 1, "awready low in the first cycle after reset"
        assert value(dut.s_axil_wready) == 1, "wready low in the first cycle after reset"
        assert value(dut.s_axil_arready) == 1, "arready low in the first cycle after reset"
        await RisingEdge(dut.clk)
        await Timer(0.1, unit="ns")
        assert value(dut.s_axil_awready) == 0, "write not taken at the end of the first cycle"
        assert value(dut.s_axil_arready) == 0, "read not taken at the end of the first cycle"
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_arvalid.value = 0
        bvalid = rvalid = False
        for _ in range(6):
            await FallingEdge(dut.clk)
            if value(dut.s_axil_bvalid):
                assert value(dut.s_axil_bresp) == spec.OKAY
                bvalid = True
            if value(dut.s_axil_rvalid):
                assert value(dut.s_axil_rresp) == spec.OKAY
                assert value(dut.s_axil_rdata) == spec.ID_VALUE
                rvalid = True
        assert bvalid and rvalid, "no response to the accesses taken after reset"
    bench.master_in_use = False
    operation = await bench.cycle_axil.read(spec.addr("IRQ_ENABLE"))
    assert operation["rdata"] == 0x156, f"IRQ_ENABLE {operation['rdata']:#x} after the second reset"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def time_counter_wrap(dut):
    """The timestamp counts 128 a cycle across the carry out of each 16-bit segment of its cycle
    count and across 2^64, TIME_LO latches TIME_HI, and a trigger just after a carry is still taken
    back to its pin cycle."""
    bench = ControlBench(dut, seed=21, use_master=False)
    await bench.start()
    bench.check_time = False
    axil = bench.cycle_axil
    cycle_bits = 57
    times = {}
    bench.hooks.append(lambda cycle, out, inputs: times.__setitem__(cycle, out.time))
    # The cycle count is loaded just as reset ends, which is the one moment its checkers allow a
    # jump. Its segment flops follow the loaded value one cycle later, so every load leaves at least
    # five cycles before the next carry.
    for segments, upper, pin_offset in ((1, 5, 4), (4, 0, 5), (2, 77, 6), (3, 9, 3), (1, 0x1FF, 7)):
        low_bits = 16 * segments
        start = (upper << low_bits | ((1 << low_bits) - 6)) % (1 << cycle_bits)

        def load(start=start):
            dut.u_time.u_cycles.count_q.value = start

        await bench.reset(on_release=load)
        base = bench.cycle
        expected = start << 7
        # Raise the trigger in the cycle whose low half is low_last - 5 + pin_offset
        await bench.until(lambda: bench.cycle >= base + pin_offset - 1, 20, "trigger cycle")
        await RisingEdge(dut.clk)
        await Timer(500, unit="ps")
        dut.trigger_in.value = 1
        pin_cycle = bench.cycle + 1
        operation = axil.submit("read", spec.addr("TIME_LO"))
        await operation["event"].wait()
        dut.trigger_in.value = 0
        await bench.cycles(12)
        for cycle in range(base + 1, bench.cycle + 1):
            want = (expected + TIME_PER_CYCLE * (cycle - base)) % (1 << 64)
            assert times[cycle] == want, f"cycle {cycle}: time {times[cycle]:#x}, expected {want:#x}"
        read_cycle = operation["handshake"] + 1
        high_word = await axil.read_ok(spec.addr("TIME_HI"))
        assert operation["rdata"] == times[read_cycle] & 0xFFFFFFFF
        assert high_word == times[read_cycle] >> 32, f"TIME_HI {high_word:#x} not latched with TIME_LO"
        trigger_low = await axil.read_ok(spec.addr("TRIGGER_TIME_LO"))
        trigger = await axil.read_ok(spec.addr("TRIGGER_TIME_HI")) << 32 | trigger_low
        assert trigger == times[pin_cycle], f"TRIGGER_TIME {trigger:#x}, pin cycle time {times[pin_cycle]:#x}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def read_pairs_across_update(dut):
    """A 64-bit or 40-bit value read low word first is never torn: the value changes between the two
    reads, and the high word still belongs to the low word's value."""
    bench = ControlBench(dut, seed=25, use_master=False)
    await bench.start()
    await bench.wait_ready()
    axil = bench.cycle_axil
    rng = random.Random(25)

    # STAT_POWER: a new window snapshot lands between the reads
    for _ in range(4):
        old = rng.getrandbits(40)
        new = (old + rng.randrange(1, 255) * (1 << 32)) % (1 << 40)
        bench.stats = spec.INGRESS_STATS.pack(power=old)
        await bench.cycles(2)
        low_word = await axil.read_ok("STAT_POWER_LO")
        bench.stats = spec.INGRESS_STATS.pack(power=new)
        await bench.cycles(2)
        high_word = await axil.read_ok("STAT_POWER_HI")
        assert high_word << 32 | low_word == old, (
            f"STAT_POWER read as {high_word:#x}:{low_word:#010x} across an update from {old:#x} to {new:#x}")

    # TRIGGER_TIME: a second edge after the carry into the high half lands between the reads
    bench.check_time = False
    times = {}
    bench.hooks.append(lambda cycle, out, inputs: times.__setitem__(cycle, out.time))
    # The cycle count is loaded as reset ends, 31 cycles before a carry into bit 32 of the count,
    # which changes the high word of the time
    def load():
        dut.u_time.u_cycles.count_q.value = 0x1234 << 32 | ((1 << 32) - 31)

    async def edge():
        await RisingEdge(dut.clk)
        await Timer(500, unit="ps")
        dut.trigger_in.value = 1
        pin_cycle = bench.cycle + 1
        await bench.cycles(4)
        dut.trigger_in.value = 0
        await bench.cycles(4)
        return pin_cycle

    await bench.reset(on_release=load)
    first = await edge()
    low_word = await axil.read_ok("TRIGGER_TIME_LO")
    await bench.until(lambda: bench.cycle > first + 40, 60, "carry into the high half")
    second = await edge()
    assert times[second] >> 32 != times[first] >> 32, "stimulus problem: both edges share a high word"
    high_word = await axil.read_ok("TRIGGER_TIME_HI")
    assert high_word << 32 | low_word == times[first], (
        f"TRIGGER_TIME read as {high_word:#x}:{low_word:#010x}, first edge at {times[first]:#x}, "
        f"second at {times[second]:#x}")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def code_memory_armed(dut):
    """While a trigger is armed and a memory slot is among the committed slots 0..K-1, code-memory
    writes get SLVERR, so a trigger cannot start a run in the middle of a code rewrite."""
    bench = ControlBench(dut, seed=22, use_master=False)
    await bench.start()
    await bench.wait_ready()
    axil = bench.cycle_axil
    bench.memory.max_latency = 0
    memory_first = (1, [spec.MEMORY, spec.UNUSED, spec.UNUSED, spec.UNUSED])
    memory_outside = (1, [spec.MSEQ, spec.MEMORY, spec.UNUSED, spec.UNUSED])
    for name, data in (("CODE_LENGTH", 31), ("CODE_COUNT", 1), ("PERIODS", 2), ("SLOT0_KIND", spec.MEMORY),
                       ("RING_STRIDE", 0x10000), ("RUN_CONTROL", spec.SINGLE)):
        await axil.write_ok(name, data)
    await axil.write_ok("CTRL", spec.COMMIT | spec.RING_INIT)
    address = spec.CODE_MEM_BASE + 4 * 5
    words = {5: 0}

    async def write_word(data, strobe, committed, run_active, armed):
        expect = spec.code_memory_write_response(committed, committed, run_active, armed, memory_live=False)
        operation = axil.submit("write", address, data, strobe)
        await operation["event"].wait()
        assert operation["resp"] == expect, f"response {operation['resp']}, rule gives {expect}"
        if expect == spec.OKAY:
            lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            words[5] = (words[5] & ~lanes) | (data & lanes)
        assert bench.memory.words[5] == words[5], f"word 5 holds {bench.memory.words[5]:#x}"

    # Not armed: taken
    await write_word(0x11223344, 0xF, memory_first, False, False)

    # Armed with the memory slot committed: whole and strobed writes refused
    await axil.write_ok("CTRL", spec.ARM)
    await write_word(0x55667788, 0x3, memory_first, False, True)
    await write_word(0x55667788, 0xF, memory_first, False, True)

    # The trigger fires: the run starts on the unchanged code, and writes stay refused
    await bench.cycles(3)
    dut.trigger_in.value = 1
    await bench.cycles(1)
    dut.trigger_in.value = 0
    await bench.until(lambda: bench.resampler.starts, 400, "triggered capture")
    assert not (await axil.read_ok("STATUS")) & spec.ARMED
    await write_word(0x99AABBCC, 0xF, memory_first, True, False)
    for _ in range(100):
        if spec.state_of(await axil.read_ok("STATUS")) == spec.IDLE and not bench.model.allocated:
            break
        await bench.cycles(20)
    assert spec.state_of(await axil.read_ok("STATUS")) == spec.IDLE and not bench.model.allocated
    await write_word(0x99AABBCC, 0xF, memory_first, False, False)

    # Armed with the memory slot outside 0..K-1: taken
    await axil.write_ok("SLOT0_KIND", spec.MSEQ)
    await axil.write_ok("SLOT0_LFSR_A", spec.lfsr_word(0x9, 1, 4))
    await axil.write_ok("SLOT1_KIND", spec.MEMORY)
    await axil.write_ok("CTRL", spec.COMMIT | spec.ARM)
    await write_word(0x0F0F0F0F, 0xF, memory_outside, False, True)

    # Memory slot committed again, then DISARM: taken
    await axil.write_ok("SLOT0_KIND", spec.MEMORY)
    await axil.write_ok("CTRL", spec.COMMIT)
    await write_word(0x12345678, 0xC, memory_first, False, True)
    await axil.write_ok("CTRL", spec.DISARM)
    await write_word(0x12345678, 0xC, memory_first, False, False)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def code_memory_in_force(dut):
    """A commit that drops a memory slot does not free the code memory while the captures or the
    run set in force still use the slot: K = 2 to K = 1 in mid-run with slot 1 a memory code, and a
    tracking run whose slot 0 changes from memory to an m-sequence by a run-level commit."""
    bench = ControlBench(dut, seed=23)
    await bench.start()
    await bench.wait_ready()
    mseq = (spec.MSEQ, spec.lfsr_word(0x9, 1, 4), 0, 0)
    memory_slot = (spec.MEMORY, 0, 0, 5)

    def kinds(slots):
        return [slot[0] for slot in slots] + [spec.UNUSED] * (4 - len(slots))

    async def mem_write(word, data, committed, in_force, memory_live):
        status = await bench.status()
        armed = bool(status & spec.ARMED)
        run_active = spec.state_of(status) not in (spec.CLEAR, spec.IDLE)
        expect = spec.code_memory_write_response(committed, in_force, run_active, armed, memory_live)
        before = bench.memory.words[word]
        await bench.write(spec.CODE_MEM_BASE + 4 * word, data, expect=expect)
        assert bench.memory.words[word] == (data if expect == spec.OKAY else before)
        return expect

    # K = 2 with slot 1 a memory code, then K = 1 committed in mid-run. The readout is held, so the
    # captures started with K = 2 stay live.
    slots = [mseq, memory_slot]
    await bench.configure(n=31, k=2, periods=2, slots=slots)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(bench.resampler.starts) >= 2, 400, "two captures with K = 2")
    bench.readout.stalled = True
    await bench.write("CODE_COUNT", 1)
    await bench.ctrl(spec.COMMIT)
    committed = (1, kinds(slots))
    in_force = (1, kinds(slots))
    old_tags = {tag for _, tag in bench.resampler.starts}
    live = any(tag in bench.model.allocated for tag in old_tags)
    assert live, "no capture of K = 2 is live after the commit"
    assert await mem_write(9, 0xA5A5A5A5, committed, in_force, live) == spec.SLVERR
    assert await bench.state() == spec.RUN

    # Run stopped, the old captures still live: refused
    await bench.ctrl(spec.STOP)
    await bench.until(lambda: bench.trace[-1][1].enable == 0, 200, "enable low")
    await bench.cycles(150)
    live = any(tag in bench.model.allocated for tag in old_tags)
    assert await bench.state() == spec.IDLE and live
    assert await mem_write(9, 0xA5A5A5A5, committed, in_force, live) == spec.SLVERR

    # Released: taken
    bench.readout.stalled = False
    await bench.until(lambda: not bench.model.allocated, 1000, "contexts released")
    await bench.cycles(3)
    assert await mem_write(9, 0xA5A5A5A5, committed, in_force, False) == spec.OKAY

    # Tracking run on a memory slot 0, held in ACQUIRE with no lock
    bench.acquisition_lock = 0
    await bench.configure(n=31, k=1, periods=2, slots=[memory_slot], mode=spec.TRACKING)
    committed = in_force = (1, kinds([memory_slot]))
    await bench.ctrl(spec.START)
    await bench.until(lambda: bench.trace[-1][1].acq_enable, 400, "acquisition enable")
    assert await bench.state() == spec.ACQUIRE
    assert await mem_write(10, 0x5A5A5A5A, committed, in_force, False) == spec.SLVERR

    # Slot 0 to an m-sequence by a run-level commit. No clean buffer holds the restart in PENDING,
    # so the run set in force keeps the memory slot until the run is loaded again.
    bench.accumulator.held_clean = True
    await bench.write("SLOT0_KIND", mseq[0])
    await bench.write("SLOT0_LFSR_A", mseq[1])
    await bench.ctrl(spec.COMMIT)
    committed = (1, kinds([mseq]))
    assert await mem_write(10, 0x5A5A5A5A, committed, in_force, False) == spec.SLVERR
    await bench.cycles(100)
    assert await bench.state() == spec.PENDING
    assert await mem_write(10, 0x5A5A5A5A, committed, in_force, False) == spec.SLVERR

    # The run restarts with the new set: taken during acquisition
    bench.accumulator.held_clean = None
    await bench.until(lambda: bench.trace[-1][1].acq_enable, 400, "acquisition enable after the restart")
    await bench.cycles(3)
    in_force = committed
    assert await bench.state() == spec.ACQUIRE
    assert await mem_write(10, 0x5A5A5A5A, committed, in_force, False) == spec.OKAY
    await bench.ctrl(spec.ABORT)
    await bench.cycles(60)


def header_checks():
    """C declarations that fail to compile if tbs_regs.h differs from the specification."""
    checks = []

    def equal(expression, expected):
        checks.append((expression, expected))

    for register in spec.REGISTERS:
        if register.name.startswith("SLOT"):
            continue
        equal(f"TBS_REG_{register.name}", register.offset)
    for slot in range(4):
        for suffix, delta in (("KIND", 0), ("LFSR_A", 4), ("LFSR_B", 8), ("MEM_BASE", 12)):
            equal(f"TBS_REG_SLOT_{suffix}({slot})", 0x200 + 16 * slot + delta)
    equal("TBS_REG_CODE_MEM(0)", 0x1000)
    equal("TBS_REG_CODE_MEM(63)", 0x10FC)
    equal("TBS_CODE_MEM_WORDS", 64)
    equal("TBS_BLOCK_ID", spec.ID_VALUE)
    equal("TBS_BLOCK_VERSION", spec.VERSION_VALUE)
    equal("(TBS_BLOCK_VERSION & TBS_VERSION_MAJOR_MASK) >> TBS_VERSION_MAJOR_SHIFT", spec.VERSION_MAJOR)
    equal("(TBS_BLOCK_VERSION & TBS_VERSION_MINOR_MASK) >> TBS_VERSION_MINOR_SHIFT", spec.VERSION_MINOR)
    equal("TBS_VERSION_MAJOR_MASK", 0xFFFF << 16)
    equal("TBS_VERSION_MINOR_MASK", 0xFFFF)
    for bit, name in enumerate(["START", "STOP", "ABORT", "COMMIT", "ARM", "DISARM", "RING_INIT"]):
        equal(f"TBS_CTRL_{name}", 1 << bit)
    for bit, name in enumerate(["READY", "COMMIT_PENDING", "COMMIT_ERROR", "ARMED", "RING_HALTED",
                                "READOUT_BUSY", "CODE_LOCK", "CARRIER_LOCK", "CORRELATING"]):
        equal(f"TBS_STATUS_{name}", 1 << bit)
    equal("TBS_STATUS_STATE_MASK", 0x7 << 12)
    equal("TBS_STATUS_STATE_SHIFT", 12)
    for code, name in enumerate(["CLEAR", "IDLE", "PENDING", "ACQUIRE", "PULL_IN", "RUN", "STOPPING", "RESTART"]):
        equal(f"TBS_STATE_{name}", code)
    for name, mask in spec.IRQ.items():
        equal(f"TBS_IRQ_{name}", mask)
    for bit, name in enumerate(spec.FLAGS):
        equal(f"TBS_FLAG_{name}", 1 << bit)
    for code, name in enumerate(["RAW", "TAP_FLOAT", "BLOCK_FLOAT"]):
        equal(f"TBS_FORMAT_{name}", code)
    for code, name in enumerate(["MSEQ", "GOLD", "MEMORY", "UNUSED"]):
        equal(f"TBS_SLOT_{name}", code)
    for code, name in enumerate(["SINGLE", "COUNTED", "CONTINUOUS"]):
        equal(f"TBS_RUN_{name}", code)
    masks = {
        "TBS_RUN_KIND_MASK": 0x3, "TBS_SLIP_LAST_BIN_MASK": 0x3FF, "TBS_SLIP_LAST_PERIOD_MASK": 0x1FFFF << 10,
        "TBS_CODE_LENGTH_MASK": 0x7FF, "TBS_CODE_COUNT_MASK": 0x7, "TBS_PERIODS_MASK": 0x1FFFF,
        "TBS_FORMAT_MASK": 0x3, "TBS_FLOOR_REMOVAL_MASK": 0xF, "TBS_BIN_OFFSET_MASK": 0x3FF,
        "TBS_NOISE_START_MASK": 0x3FF, "TBS_NOISE_LOG2_MASK": 0xF << 16, "TBS_TIMING_STEP_HI_MASK": 0x7,
        "TBS_DC_SHIFT_MASK": 0xF, "TBS_DC_OFFSET_I_MASK": 0xFFF, "TBS_DC_OFFSET_Q_MASK": 0xFFF << 16,
        "TBS_FP_THRESHOLD_MASK": 0xFFFF, "TBS_FP_WINDOW_MASK": 0x7F << 16, "TBS_ACQ_SEGMENTS_MASK": 0xF,
        "TBS_ACQ_LOCK_COUNT_MASK": 0xFF, "TBS_ACQ_LOSS_COUNT_MASK": 0xFF00, "TBS_ACQ_NOISE_SHIFT_MASK": 0xF0000,
        "TBS_TRACK_LOG2_PERIODS_MASK": 0xF, "TBS_TRACK_FLL_ENABLE": 0x10, "TBS_GAIN_PROPORTIONAL_MASK": 0x1F,
        "TBS_GAIN_INTEGRAL_MASK": 0x1F00, "TBS_FLL_SHIFT_MASK": 0x1F, "TBS_LOCK_CARRIER_MASK": 0xFFFF,
        "TBS_LOCK_CODE_MASK": 0xFFFF0000, "TBS_LOCK_CODE_SHIFT": 16, "TBS_ACQ_STATE_MASK": 0x3,
        "TBS_ACQ_RUN_COUNT_MASK": 0xFF00, "TBS_ACQ_RUN_COUNT_SHIFT": 8, "TBS_ACQ_PHASE_MASK": 0x7FF,
        "TBS_ACQ_DETECTIONS_MASK": 0xFFFF, "TBS_ACQ_MISSES_MASK": 0xFFFF0000, "TBS_ACQ_MISSES_SHIFT": 16,
        "TBS_ACQ_IDLE": 0, "TBS_ACQ_SEARCH": 1, "TBS_ACQ_VERIFY": 2, "TBS_ACQ_LOCKED": 3,
        "TBS_TRACK_STAGE_MASK": 0x3, "TBS_TRACK_OFF": 0, "TBS_TRACK_FLL": 1, "TBS_TRACK_PULL": 2,
        "TBS_TRACK_LOCKED": 3, "TBS_TRACK_CARRIER_LOCK": 1 << 2, "TBS_TRACK_CODE_LOCK": 1 << 3,
        "TBS_TRACK_PHASE_ERROR_MASK": 0xFFFF, "TBS_TRACK_CODE_ERROR_MASK": 0xFFFF0000,
        "TBS_TRACK_CODE_ERROR_SHIFT": 16,
        "TBS_SLOT_KIND_MASK": 0x3, "TBS_LFSR_TAPS_MASK": 0x3FF, "TBS_LFSR_SEED_MASK": 0x3FF << 10,
        "TBS_LFSR_DEGREE_MASK": 0xF << 24, "TBS_SLOT_MEM_BASE_MASK": 0x3FF, "TBS_RING_BASE_LO_MASK": 0xFFFFFFF0,
        "TBS_RING_BASE_HI_MASK": 0xFF, "TBS_RING_STRIDE_MASK": 0x00FFFFF0, "TBS_RING_COUNT_MASK": 0xFFFF,
        "TBS_STAT_DC_I_MASK": 0xFFF, "TBS_STAT_DC_Q_MASK": 0xFFF << 16, "TBS_STAT_WINDOW_MASK": 0x1F,
        "TBS_DC_CONTROL_MEASURE": 1, "TBS_MODE_TRACKING": 1, "TBS_MODE_SHARED_REF": 0,
        "TBS_CODE_CHIP_PLUS": 0x1, "TBS_CODE_CHIP_MINUS": 0x3, "TBS_CODE_CHIP_ZERO": 0x0,
        "TBS_LFSR_SEED_SHIFT": 10, "TBS_LFSR_DEGREE_SHIFT": 24, "TBS_NOISE_LOG2_SHIFT": 16,
        "TBS_FP_WINDOW_SHIFT": 16, "TBS_SLIP_LAST_PERIOD_SHIFT": 10, "TBS_GAIN_INTEGRAL_SHIFT": 8,
        "TBS_TAP_SPACING_MASK": 0x1, "TBS_TAP_SPACING_CHIP": 0, "TBS_TAP_SPACING_HALF": 1,
        "TBS_SCR_ENABLE": 1, "TBS_SCR_PERIODIC_MASK": 0xFF << 8, "TBS_SCR_PERIODIC_SHIFT": 8,
        "TBS_SCR_BURST_MASK": 0x1FFFF, "TBS_SCR_BURST_MIN": 1, "TBS_SCR_BURST_MAX": 65536,
        "TBS_SCR_WINDOW_START_MASK": 0x3FF, "TBS_SCR_NOISE_START_MASK": 0x3F << 16,
        "TBS_SCR_NOISE_START_SHIFT": 16, "TBS_SCR_NOISE_LOG2_MASK": 0x7 << 24, "TBS_SCR_NOISE_LOG2_SHIFT": 24,
        "TBS_SCR_WINDOW_TAPS": spec.WINDOW_TAPS, "TBS_SCR_MATCH_MASK": 0xFFFF, "TBS_SCR_ANCHOR_HI_MASK": 0xFFFF,
        "TBS_SCR_HOLD_CYCLES": spec.SCRAMBLE_HOLD_CYCLES, "TBS_SCR_KEY_WORDS": 4, "TBS_SCR_BYTE_SHIFT(0u)": 24,
        "TBS_SCR_BYTE_SHIFT(3u)": 0, "TBS_REG_SCR_KEY(3u)": 0x1BC, "TBS_REG_SCR_COUNTER(1u)": 0x1C4,
        "TBS_RUN_PERIOD_HI_MASK": 0xFFFF, "TBS_MISS_RUN_LENGTH_MASK": 0xFFFF,
        "TBS_MISS_RUN_COUNT_MASK": 0xFFFF0000, "TBS_MISS_RUN_COUNT_SHIFT": 16,
    }
    for name, mask in masks.items():
        equal(name, mask)
    # Header words: beat b bits [h:l] sit in word 4b + l/32
    header = {
        "TBS_HDR_SEQUENCE_WORD": 0, "TBS_HDR_N_WORD": 1, "TBS_HDR_N_MASK": 0x7FF, "TBS_HDR_K_WORD": 1,
        "TBS_HDR_K_MASK": 0x7 << 16, "TBS_HDR_K_SHIFT": 16, "TBS_HDR_FORMAT_WORD": 1,
        "TBS_HDR_FORMAT_MASK": 0x3 << 20, "TBS_HDR_FORMAT_SHIFT": 20, "TBS_HDR_MODE_WORD": 1,
        "TBS_HDR_MODE_MASK": 1 << 24, "TBS_HDR_MODE_SHIFT": 24, "TBS_HDR_SPACING_WORD": 1,
        "TBS_HDR_SPACING_MASK": 1 << 25, "TBS_HDR_SPACING_SHIFT": 25, "TBS_HDR_PERIODS_WORD": 2,
        "TBS_HDR_PERIODS_MASK": 0x1FFFF, "TBS_HDR_FLAGS_WORD": 3, "TBS_HDR_FLAGS_MASK": 0x1FF,
        "TBS_HDR_MISSED_WORD": 2, "TBS_HDR_MISSED_MASK": 0x7FFF << 17, "TBS_HDR_MISSED_SHIFT": 17,
        "TBS_HDR_DROPPED_WORD": 3, "TBS_HDR_DROPPED_MASK": 0xFFFF0000, "TBS_HDR_DROPPED_SHIFT": 16,
        "TBS_HDR_TIMESTAMP_LO_WORD": 4, "TBS_HDR_TIMESTAMP_HI_WORD": 5, "TBS_HDR_SLIPS_WORD": 6,
        "TBS_HDR_SLIPS_MASK": 0xFFFF, "TBS_HDR_DISCARDED_WORD": 6, "TBS_HDR_DISCARDED_MASK": 0xFFFF0000,
        "TBS_HDR_DISCARDED_SHIFT": 16, "TBS_HDR_CLIPS_WORD": 7,
    }
    for k in range(4):
        header[f"TBS_HDR_TOA_LO_WORD({k})"] = 4 * (2 + k)
        header[f"TBS_HDR_TOA_HI_WORD({k})"] = 4 * (2 + k) + 1
        header[f"TBS_HDR_NOISE_MEAN_WORD({k})"] = 4 * (2 + k) + 2
        header[f"TBS_HDR_PEAK_POWER_WORD({k})"] = 4 * (2 + k) + 3
    # Scrambled record: beat 0 bits 58, 59 and 111:105, the counter block in beat 2, the code in beat 3
    header.update({
        "TBS_HDR_KIND_WORD": 58 // 32, "TBS_HDR_KIND_MASK": 1 << (58 % 32), "TBS_HDR_KIND_SHIFT": 58 % 32,
        "TBS_HDR_KIND_SCRAMBLED": spec.SCRAMBLED, "TBS_HDR_MATCH_WORD": 59 // 32,
        "TBS_HDR_MATCH_MASK": 1 << (59 % 32), "TBS_HDR_KS_BIT_WORD": 105 // 32, "TBS_HDR_KS_BIT_SHIFT": 105 % 32,
        "TBS_HDR_KS_BIT_MASK": 0x7F << (105 % 32), "TBS_HDR_KS_BLOCK_WORD(0u)": 8, "TBS_HDR_KS_BLOCK_WORD(3u)": 11,
        "TBS_HDR_SCR_TOA_LO_WORD": 12, "TBS_HDR_SCR_TOA_HI_WORD": 13, "TBS_HDR_SCR_NOISE_MEAN_WORD": 14,
        "TBS_HDR_SCR_PEAK_POWER_WORD": 15,
    })
    for name, word in header.items():
        equal(name, word)
    for n in (15, 16, 17, 255, 1023, 1024):
        for spacing in (spec.CHIP_SPACING, spec.HALF_CHIP_SPACING):
            taps = f"TBS_CODE_TAPS({n}u, {spacing}u)"
            for name, fmt in (("RAW", spec.RAW), ("TAP_FLOAT", spec.TAP_FLOAT), ("BLOCK_FLOAT", spec.BLOCK_FLOAT)):
                equal(f"TBS_{name}_BEATS({taps})", spec.payload_beats(n * (1 + spacing), fmt))
    equal("TBS_HEADER_BEATS(4u)", 6)
    for spacing in (spec.CHIP_SPACING, spec.HALF_CHIP_SPACING):
        for name, fmt in (("RAW", spec.RAW), ("TAP_FLOAT", spec.TAP_FLOAT), ("BLOCK_FLOAT", spec.BLOCK_FLOAT)):
            equal(f"16u * (TBS_SCR_HEADER_BEATS + TBS_{name}_BEATS(TBS_SCR_TAPS({spacing}u)))",
                  spec.scrambled_record_bytes(fmt, spacing))
    equal("TBS_BEAT_BYTES", 16)
    # Payload layouts
    payload = {
        "TBS_RAW_GROUP_TAPS": 16, "TBS_RAW_GROUP_BEATS": 9, "TBS_RAW_GROUP_WORDS": 36, "TBS_RAW_VALUE_BITS": 36,
        "TBS_RAW_TAP_BITS": 72, "TBS_RAW_TAP_I_BIT(15u)": 1080, "TBS_RAW_TAP_Q_BIT(15u)": 1116,
        "TBS_TAP_FLOAT_PER_BEAT": 4, "TBS_TAP_FLOAT_MI_MASK": 0x1FFF, "TBS_TAP_FLOAT_MQ_MASK": 0x1FFF << 13,
        "TBS_TAP_FLOAT_MQ_SHIFT": 13, "TBS_TAP_FLOAT_EXP_MASK": 0x1F << 26, "TBS_TAP_FLOAT_EXP_SHIFT": 26,
        "TBS_MANTISSA_BITS": 13, "TBS_EXPONENT_BITS": 5, "TBS_BLOCK_GROUP_TAPS": 16, "TBS_BLOCK_GROUP_BEATS": 4,
        "TBS_BLOCK_GROUP_WORDS": 16, "TBS_BLOCK_TAP_BITS": 26, "TBS_BLOCK_TAP_MI_BIT(15u)": 390,
        "TBS_BLOCK_TAP_MQ_BIT(15u)": 403, "TBS_BLOCK_EXP_BIT": 416, "TBS_BLOCK_EXP_WORD": 13,
        "TBS_BLOCK_EXP_MASK": 0x1F,
    }
    for name, number in payload.items():
        equal(name, number)
    return checks


def packed_payloads(rng):
    """One raw group, one per-tap float beat and one block-float group packed as the specification
    lays them out, with the values packed, as 32-bit little-endian words."""
    def words(number, count):
        return [(number >> (32 * index)) & 0xFFFFFFFF for index in range(count)]

    def signed(bits):
        return rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1))

    raw = [(signed(36), signed(36)) for _ in range(16)]
    raw[0] = (-(1 << 35), (1 << 35) - 1)
    raw[15] = (-1, -(1 << 35))
    group = 0
    for index, (i, q) in enumerate(raw):
        group |= (i & ((1 << 36) - 1)) << (72 * index) | (q & ((1 << 36) - 1)) << (72 * index + 36)
    floats = [(signed(13), signed(13), rng.randrange(32)) for _ in range(4)]
    floats[3] = (-4096, 4095, 31)
    beat = [(i & 0x1FFF) | (q & 0x1FFF) << 13 | e << 26 for i, q, e in floats]
    block = [(signed(13), signed(13)) for _ in range(16)]
    block[15] = (-4096, -1)
    exponent = rng.randrange(1, 32)
    block_group = exponent << 416
    for index, (i, q) in enumerate(block):
        block_group |= (i & 0x1FFF) << (26 * index) | (q & 0x1FFF) << (26 * index + 13)
    return (words(group, 36), raw), (beat, floats), (words(block_group, 16), block, exponent)


def decode_program(payloads):
    (raw_words, _), (beat, _), (block_words, _, _) = payloads

    def table(name, items):
        return f"static const uint32_t {name}[{len(items)}] = {{{', '.join(f'0x{w:08X}u' for w in items)}}};"

    return "\n".join([
        "#include <stdio.h>",
        '#include "tbs_regs.h"',
        table("raw", raw_words), table("beat", beat), table("block", block_words),
        "int main(void)",
        "{",
        "    unsigned i;",
        "    for (i = 0; i < TBS_RAW_GROUP_TAPS; i++)",
        '        printf("%lld %lld\\n", (long long)tbs_raw_tap_i(raw, i), (long long)tbs_raw_tap_q(raw, i));',
        "    for (i = 0; i < TBS_TAP_FLOAT_PER_BEAT; i++)",
        '        printf("%d %d %u\\n", (int)tbs_tap_float_mi(beat[i]), (int)tbs_tap_float_mq(beat[i]),',
        "               tbs_tap_float_exponent(beat[i]));",
        "    for (i = 0; i < TBS_BLOCK_GROUP_TAPS; i++)",
        '        printf("%d %d\\n", (int)tbs_block_tap_mi(block, i), (int)tbs_block_tap_mq(block, i));',
        '    printf("%u\\n", tbs_block_exponent(block));',
        "    return 0;",
        "}",
    ]) + "\n"


@cocotb.test(timeout_time=10, timeout_unit="us")
async def register_header(dut):
    """sw/include/tbs_regs.h compiles as C99 with warnings as errors and matches the specification."""
    root = Path(os.environ.get("TBS_REPO_ROOT", Path(__file__).resolve().parents[3]))
    header = root / "sw" / "include" / "tbs_regs.h"
    assert header.is_file(), f"{header} is missing"
    checks = header_checks()
    lines = ['#include "tbs_regs.h"']
    for index, (expression, expected) in enumerate(checks):
        lines.append(f"typedef char tbs_check_{index}[(({expression}) == {expected}u) ? 1 : -1];")
    with tempfile.TemporaryDirectory() as folder:
        for name, text in (("plain.c", lines[0]), ("checks.c", "\n".join(lines))):
            source = Path(folder) / name
            source.write_text(text + "\n")
            result = subprocess.run(
                ["gcc", "-std=c99", "-Wall", "-Werror", "-fsyntax-only", f"-I{header.parent}", str(source)],
                capture_output=True, text=True)
            assert result.returncode == 0, f"{name} of the header does not compile:\n{result.stderr[:3000]}"
        # The payload helpers decode groups packed here from the specification's layouts
        payloads = packed_payloads(random.Random(24))
        source = Path(folder) / "decode.c"
        program = Path(folder) / "decode"
        source.write_text(decode_program(payloads))
        result = subprocess.run(
            ["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", f"-I{header.parent}", "-o", str(program), str(source)],
            capture_output=True, text=True)
        assert result.returncode == 0, f"decode.c does not compile:\n{result.stderr[:3000]}"
        decoded = subprocess.run([str(program)], capture_output=True, text=True, check=True).stdout.split("\n")
        (_, raw), (_, floats), (_, block, exponent) = payloads
        expected = [f"{i} {q}" for i, q in raw] + [f"{i} {q} {e}" for i, q, e in floats] + \
            [f"{i} {q}" for i, q in block] + [str(exponent)]
        assert decoded[:len(expected)] == expected, "payload helpers decode differently from the layouts"
    assert len(checks) > 200, f"only {len(checks)} header checks"
    await Timer(1, unit="ns")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def loop_status_registers(dut):
    """ACQ_STATUS .. TRACK_ERRORS show the acquisition and tracking status fields as the register table
    lays them out, and STATUS carries the acquisition lock and the carrier lock."""
    bench = ControlBench(dut, seed=26)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(26)
    extremes = [{name: 0 for name, _ in spec.ACQ_STATUS.fields}, {name: (1 << width) - 1 for name, width in
                                                                   spec.ACQ_STATUS.fields}]
    track_extremes = [{name: 0 for name, _ in spec.TRACK_STATUS.fields},
                      {name: (1 << width) - 1 for name, width in spec.TRACK_STATUS.fields}]
    draws = list(zip(extremes, track_extremes))
    for _ in range(8):
        draws.append(({name: rng.getrandbits(width) for name, width in spec.ACQ_STATUS.fields},
                      {name: rng.getrandbits(width) for name, width in spec.TRACK_STATUS.fields}))
    for acq, track in draws:
        bench.acq_status = spec.ACQ_STATUS.pack(**acq)
        bench.track_status = spec.TRACK_STATUS.pack(**track)
        await bench.cycles(2)
        for name, expected in spec.status_registers(acq, track).items():
            observed = await bench.read(name)
            assert observed == expected, f"{name} reads {observed:#x}, expected {expected:#x} for {acq} {track}"

    for acquisition, carrier, code in ((1, 0, 0), (0, 1, 0), (0, 0, 1), (1, 1, 1), (0, 0, 0)):
        bench.acquisition_lock, bench.carrier_lock, bench.code_lock = acquisition, carrier, code
        await bench.cycles(2)
        status = await bench.status()
        assert bool(status & spec.CODE_LOCK) == bool(acquisition), f"STATUS {status:#x}"
        assert bool(status & spec.CARRIER_LOCK) == bool(carrier), f"STATUS {status:#x}"
        assert spec.state_of(status) == spec.IDLE, "a lock flag moved the sequencer out of IDLE"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def loop_settings(dut):
    """control_loop_cfg carries the committed acquisition and loop registers from reset on, ignores shadow
    writes, and follows a commit only when the run is loaded: at once in IDLE, at the restart in a run."""
    bench = ControlBench(dut, seed=27)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(27)
    registers = {name: spec.BY_NAME[name].reset for name in spec.LOOP_REGISTERS}
    assert bench.trace[-1][1].loop_cfg == spec.loop_settings(registers), "loop settings after reset"
    bench.accumulator.correlate = 10
    await bench.configure(n=31, k=1, periods=2, stride=0x10000)

    for _ in range(4):
        committed = dict(registers)
        for name in spec.LOOP_REGISTERS:
            registers[name] = rng.getrandbits(32) & spec.BY_NAME[name].mask
            await bench.write(name, registers[name])
        await bench.cycles(3)
        assert bench.trace[-1][1].loop_cfg == spec.loop_settings(committed), "a shadow write reached the loops"
        await bench.ctrl(spec.COMMIT)
        await bench.cycles(3)
        assert bench.trace[-1][1].loop_cfg == spec.loop_settings(registers), "commit in IDLE not loaded"

    # In a run the new settings wait for the restart
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(bench.resampler.starts) >= 2, 300, "captures")
    committed = dict(registers)
    seen = []
    bench.hooks.append(lambda cycle, out, inputs: seen.append((cycle, out.loop_cfg, out.run_start)))
    for name in spec.LOOP_REGISTERS:
        registers[name] = rng.getrandbits(32) & spec.BY_NAME[name].mask
        await bench.write(name, registers[name])
    await bench.ctrl(spec.COMMIT)
    assert await bench.state() == spec.RESTART
    await bench.until(lambda: any(run_start for _, _, run_start in seen), 400, "restart")
    await bench.cycles(2)
    restart = next(cycle for cycle, _, run_start in seen if run_start)
    for cycle, loop, _ in seen:
        expected = spec.loop_settings(registers if cycle >= restart else committed)
        assert loop == expected, f"cycle {cycle}: loop settings {loop}, restart in cycle {restart}"
    await bench.ctrl(spec.ABORT)
