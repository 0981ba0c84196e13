"""Scrambler registers of tbs_control: the write-only key, the commit checks and derived pattern fields,
the hold after a scrambler commit, ring strides with a scrambled record, scrambled contexts, the live
correlator's drops and the miss-run reports. Expected values come from control_spec, typed from the
specification, and from plain integer arithmetic here."""

import random

import cocotb

import control_spec as spec
from control_bench import ControlBench
from test_control_registers import baseline_config, rw_registers
from test_control_sequencer import accepted_tags, lock_up, tracking_bench, tracking_start, wait_idle, \
    wait_released

SCRAMBLER_REGISTERS = ["SCR_CONTROL", "SCR_BURST", "SCR_WINDOW", "SCR_MATCH", "SCR_ANCHOR_LO", "SCR_ANCHOR_HI",
                       *[f"SCR_COUNTER{word}" for word in range(4)]]


def key_value(words):
    """The 128-bit key: SCR_KEY0 holds bytes 0..3, byte 0 most significant."""
    return sum(word << (96 - 32 * index) for index, word in enumerate(words))


def window_word(start, noise_start=32, noise_log2=5):
    return start | noise_start << 16 | noise_log2 << 24


def scramble_of(out):
    return spec.SCRAMBLE_CFG.unpack(out.capture_cfg["scramble"])


def expected_scramble(config):
    """The scrambler set in force after a commit of config: its fields and derived fields."""
    fields = spec.scramble_fields(config)
    fields.update(spec.derived_pattern(config["CODE_LENGTH"], config["PERIODS"], fields))
    return fields


async def write_all(bench, config, written):
    for name, data in config.items():
        if written.get(name) != data:
            await bench.write(name, data)
            written[name] = data


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def key_write_only(dut):
    """The key registers take writes byte lane by byte lane and read 0. After a commit the key reaches
    control_keystream_key and no register, status or configuration output holds any word of it."""
    bench = ControlBench(dut, seed=201)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(201)
    words = [rng.getrandbits(32) | 0x01010101 for _ in range(4)]
    for index, word in enumerate(words):
        await bench.write(f"SCR_KEY{index}", word)
        assert await bench.read(f"SCR_KEY{index}") == 0, f"SCR_KEY{index} reads back"
    # One byte lane of word 2 only: the other bytes of the key word stay
    lane_byte = 0x5A
    await bench.write_lanes("SCR_KEY2", lane_byte << 8, 1, 1)
    words[2] = (words[2] & ~0xFF00) | lane_byte << 8
    assert await bench.read("SCR_KEY2") == 0
    key = key_value(words)
    assert bench.trace[-1][1].key == 0, "key reached the keystream before a commit"

    await bench.configure(n=31, k=1, periods=2, stride=0x10000)
    status = await bench.status()
    assert status & spec.COMMIT_PENDING
    out = bench.trace[-1][1]
    assert out.key == key, f"keystream key {out.key:#034x}, expected {key:#034x}"

    # No register shows a key word, before or after the hold
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 10)
    for register in spec.REGISTERS:
        data = await bench.read(register.name)
        assert data not in words, f"{register.name} reads {data:#x}, a word of the key"
    out = bench.trace[-1][1]
    for name in ("capture_cfg", "ctx_cfg", "ctx_status", "scramble_next"):
        packed = str(getattr(out, name))
        for word in words:
            assert str(word) not in packed, f"{name} holds key word {word:#x}"
    assert out.key == key


def check_cases():
    """Shadow changes around every scrambler commit check, applied to the baseline."""
    cases = []
    for burst in (0, 1, 2, 65535, 65536, 65537, 0x1FFFF):
        cases.append({"SCR_BURST": burst, "SCR_CONTROL": 1 | 1 << 8})
        cases.append({"SCR_BURST": burst, "SCR_CONTROL": 0})
    for noise_start, noise_log2 in ((32, 5), (33, 5), (0, 6), (1, 6), (63, 0), (0, 7), (60, 2), (61, 2),
                                    (48, 4), (49, 4)):
        cases.append({"SCR_WINDOW": window_word(100, noise_start, noise_log2), "SCR_CONTROL": 1 | 2 << 8})
    for mode in (spec.SHARED_REF, spec.TRACKING):
        for control in (0, 1, 1 | 1 << 8, 0 | 0 << 8, 1 | 255 << 8):
            cases.append({"MODE": mode, "SCR_CONTROL": control})
    # The largest pattern: T = 255 * 65,536 + 65,536 + ceil(1087 / 15)
    cases.append({"CODE_LENGTH": 15, "PERIODS": 65536, "SCR_BURST": 65536, "SCR_CONTROL": 1 | 255 << 8,
                  "SCR_WINDOW": window_word(1023), "RING_STRIDE": 0x00FFFFF0})
    for n in (15, 16, 31, 63, 64, 65, 255, 1023, 1024):
        for start in (0, 1, n - 64 if n > 64 else 2, 1023):
            cases.append({"CODE_LENGTH": n, "SCR_WINDOW": window_word(start), "SCR_CONTROL": 1 | 3 << 8,
                          "SCR_BURST": 1 + start % 5, "RING_STRIDE": 0x00FFFFF0})
    return cases


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def scramble_commit_checks(dut):
    """COMMIT refuses a scrambler set outside its bounds and accepts every other. An accepted set is in
    force after the hold with G = ceil((D0 + 64) / N), T = A * P + P_S + G and P_S * N burst chips, and
    control_scramble_next shows it during the hold."""
    bench = ControlBench(dut, seed=202)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(202)
    written = {register.name: register.reset for register in rw_registers()}
    committed = dict(written)
    stride_in_force = 0
    cases = check_cases()
    for _ in range(30):
        cases.append({
            "CODE_LENGTH": rng.randrange(15, 1025), "PERIODS": rng.randrange(1, 65537),
            "SCR_CONTROL": rng.getrandbits(1) | rng.getrandbits(8) << 8, "SCR_BURST": rng.randrange(1, 65537),
            "SCR_WINDOW": window_word(rng.randrange(1024), rng.randrange(48), rng.randrange(5)),
            "SCR_MATCH": rng.getrandbits(16), "SCR_ANCHOR_LO": rng.getrandbits(32),
            "SCR_ANCHOR_HI": rng.getrandbits(16), "SCR_COUNTER0": rng.getrandbits(32),
            "SCR_COUNTER3": rng.getrandbits(32), "RING_STRIDE": 0x00FFFFF0, "MODE": rng.getrandbits(1),
        })
    accepted = refused = 0
    for case in cases:
        config = baseline_config()
        config.update(case)
        config["RING_STRIDE"] = 0x00FFFFF0
        await write_all(bench, config, written)
        bits = spec.COMMIT | spec.RING_INIT
        resp, accept, refuse, stride_in_force, _ = spec.ctrl_outcome(bits, config, stride_in_force, 0)
        hold = accept and (spec.scramble_fields(config) != spec.scramble_fields(committed) or (
            spec.scramble_fields(config)["enable"] and config["CODE_LENGTH"] != committed["CODE_LENGTH"]))
        await bench.write("CTRL", bits, expect=resp)
        status = await bench.status()
        if accept:
            accepted += 1
            assert not status & spec.COMMIT_ERROR, f"{case}: valid set refused, STATUS {status:#x}"
            committed = dict(config)
        else:
            refused += 1
            assert refuse and status & spec.COMMIT_ERROR, f"{case}: invalid set accepted, STATUS {status:#x}"
        expected = expected_scramble(committed)
        if hold:
            await bench.cycles(12)
            out = bench.trace[-1][1]
            assert out.scramble_next == {**out.scramble_next, **expected}, (
                f"{case}: scramble_next {out.scramble_next} during the hold, expected {expected}")
            assert (await bench.status()) & spec.COMMIT_PENDING, f"{case}: no COMMIT_PENDING during the hold"
        await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 4)
        out = bench.trace[-1][1]
        in_force = scramble_of(out)
        if expected["enable"]:
            assert in_force == {**in_force, **expected}, f"{case}: scrambler set in force {in_force}, expected {expected}"
        else:
            fields = spec.scramble_fields(committed)
            assert in_force == {**in_force, **fields}, f"{case}: scrambler set in force {in_force}, expected {fields}"
        assert out.scramble_next["counter"] == expected["counter"]
    assert accepted > 30 and refused > 10, f"only {accepted} accepted and {refused} refused cases"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def derived_field_examples(dut):
    """The reference arithmetic against worked examples: the largest pattern, and G at the window edges."""
    largest = spec.derived_pattern(15, 65536, {"window_start": 1023, "periodic_count": 255, "burst_periods": 65536})
    assert largest == {"guard_periods": 73, "pattern_periods": 255 * 65536 + 65536 + 73, "burst_chips": 65536 * 15}
    assert largest["pattern_periods"] <= (1 << 26) - 1
    assert spec.derived_pattern(255, 4, {"window_start": 0, "periodic_count": 1, "burst_periods": 1})["guard_periods"] == 1
    assert spec.derived_pattern(64, 4, {"window_start": 0, "periodic_count": 1, "burst_periods": 1})["guard_periods"] == 1
    assert spec.derived_pattern(63, 4, {"window_start": 0, "periodic_count": 1, "burst_periods": 1})["guard_periods"] == 2
    assert spec.derived_pattern(255, 4, {"window_start": 32, "periodic_count": 1, "burst_periods": 1})["guard_periods"] == 1
    assert spec.scrambled_record_bytes(spec.RAW) == 640 and spec.scrambled_record_bytes(spec.RAW, 1) == 1216
    assert spec.scrambled_record_bytes(spec.TAP_FLOAT) == 320 and spec.scrambled_record_bytes(spec.BLOCK_FLOAT, 1) == 576
    assert spec.record_bytes(31, 1, spec.TAP_FLOAT) == 176


async def cycle_write(bench, name, data, expect=spec.OKAY):
    operation = await bench.cycle_axil.write(spec.addr(name), data)
    assert operation["resp"] == expect, f"write {name}: response {operation['resp']}"
    return operation


async def commit_baseline(bench, scramble_control=None):
    """Commit the baseline codes, SCR_CONTROL if given and the widest ring stride, with RING_INIT.
    Returns the baseline configuration."""
    config = baseline_config()
    for name in ("CODE_LENGTH", "CODE_COUNT", "PERIODS", "SLOT0_KIND", "SLOT0_LFSR_A", "SLOT1_KIND",
                 "SLOT1_LFSR_A", "SLOT1_LFSR_B"):
        await cycle_write(bench, name, config[name])
    if scramble_control is not None:
        await cycle_write(bench, "SCR_CONTROL", scramble_control)
    await cycle_write(bench, "RING_STRIDE", 0x00FFFFF0)
    await cycle_write(bench, "CTRL", spec.COMMIT | spec.RING_INIT)
    return config


async def write_then_commit(bench, name, data):
    """Write one register, then COMMIT in the third cycle after it, the shortest spacing of the bus
    front end. Returns the cycle that serves the COMMIT and its response."""
    write = bench.cycle_axil.submit("write", spec.addr(name), data)
    served = bench.cycle + 2
    await write["event"].wait()
    assert write["handshake"] + 1 == served and write["resp"] == spec.OKAY, f"write {name} not served as planned"
    commit = bench.cycle_axil.submit("write", spec.addr("CTRL"), spec.COMMIT)
    commit_served = bench.cycle + 2
    await commit["event"].wait()
    assert commit["handshake"] + 1 == commit_served, "COMMIT not served in the planned cycle"
    assert commit_served == served + 3, f"COMMIT served {commit_served - served} cycles after the write"
    return commit_served, commit["resp"]


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def derived_fields_at_shortest_spacing(dut):
    """A COMMIT three cycles after a write of N, P, A, P_S or D0, the closest the bus allows. A commit
    that changes the scrambler set has G, T and P_S * N of the new set in control_scramble_next during
    its hold and in force after it. A commit that changes only P puts the new T in force at once."""
    bench = ControlBench(dut, seed=207, use_master=False)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(207)
    committed = {register.name: register.reset for register in rw_registers()}
    committed.update(await commit_baseline(bench, scramble_control=1 | 2 << 8))
    committed["SCR_CONTROL"] = 1 | 2 << 8
    committed["RING_STRIDE"] = 0x00FFFFF0
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 12)
    choices = {
        "PERIODS": lambda: rng.randrange(1, 65537),
        "CODE_LENGTH": lambda: rng.randrange(15, 1025),
        "SCR_CONTROL": lambda: 1 | rng.randrange(256) << 8,
        "SCR_BURST": lambda: rng.randrange(1, 65537),
        "SCR_WINDOW": lambda: window_word(rng.randrange(1024)),
    }
    changed = {name: 0 for name in choices}
    for _ in range(40):
        name = rng.choice(sorted(choices))
        config = dict(committed)
        config[name] = choices[name]()
        if config[name] == committed[name]:
            continue
        hold = spec.scramble_fields(config) != spec.scramble_fields(committed) or \
            config["CODE_LENGTH"] != committed["CODE_LENGTH"]
        resp, accept, _, _, _ = spec.ctrl_outcome(spec.COMMIT, config, 0x00FFFFF0, 0)
        assert accept, f"{name} = {config[name]}: the reference refuses the commit"
        _, commit_resp = await write_then_commit(bench, name, config[name])
        assert commit_resp == resp
        committed = config
        changed[name] += 1
        expected = expected_scramble(committed)
        where = f"{name} = {config[name]} with a COMMIT three cycles later"
        if hold:
            await bench.cycles(12)
            out = bench.trace[-1][1]
            assert out.scramble_next == {**out.scramble_next, **expected}, (
                f"{where}: scramble_next {out.scramble_next} during the hold, expected {expected}")
            await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 4)
        else:
            await bench.cycles(2)
        in_force = scramble_of(bench.trace[-1][1])
        assert in_force == {**in_force, **expected}, f"{where}: scrambler set in force {in_force}, expected {expected}"
    assert all(count >= 3 for count in changed.values()), f"too few changes of some registers: {changed}"


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def hold_meets_capture_start(dut):
    """A capture start 0 to 100 cycles after a commit that changes the scrambler and P: a start up to 96
    cycles after the COMMIT cycle takes the whole previous set (counter, pattern and P), a later one the
    new set. COMMIT_PENDING stays through the hold whatever starts, control_scramble_load pulses once in
    the cycle after the COMMIT, and the key and scramble_next show the new set from then on."""
    bench = ControlBench(dut, seed=203, use_master=False)
    await bench.start()
    await bench.wait_ready()
    bench.resampler.auto = False
    rng = random.Random(203)
    trace = []
    bench.hooks.append(lambda cycle, out, inputs: trace.append(
        (cycle, out.scramble_load, out.key, out.scramble_next["counter"], scramble_of(out)["counter"],
         out.capture_cfg["periods"])))

    config = await commit_baseline(bench, scramble_control=1 | 2 << 8)
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 5)
    await cycle_write(bench, "RUN_CONTROL", spec.CONTINUOUS)
    await cycle_write(bench, "CTRL", spec.START)
    await bench.until(lambda: bench.trace[-1][1].enable, 300, "capture enable")

    counter = 0
    periods = config["PERIODS"]
    key_words = [0] * 4
    running = None
    delays = list(range(0, 101))
    rng.shuffle(delays)
    for delay in delays:
        old_counter, old_periods = counter, periods
        counter = rng.getrandbits(128)
        periods = rng.randrange(1, 200)
        key_words[delay % 4] = rng.getrandbits(32)
        for word in range(4):
            await cycle_write(bench, f"SCR_COUNTER{word}", counter >> (96 - 32 * word) & 0xFFFFFFFF)
        await cycle_write(bench, f"SCR_KEY{delay % 4}", key_words[delay % 4])
        await cycle_write(bench, "PERIODS", periods)
        await bench.cycles(3)
        operation = bench.cycle_axil.submit("write", spec.addr("CTRL"), spec.COMMIT)
        dispatch = bench.cycle + 2
        start_cycle = dispatch + delay
        position = rng.getrandbits(64)
        forced = {"start": lambda out, position=position: (out.tag, rng.getrandbits(64), spec.SCRAMBLED, position)}
        if running is not None:
            forced["end"] = (running, 1)
        bench.resampler.forced[start_cycle] = forced
        await operation["event"].wait()
        assert operation["handshake"] + 1 == dispatch, "COMMIT not served in the planned cycle"
        assert operation["resp"] == spec.OKAY
        await bench.until(lambda: bench.cycle >= start_cycle + 3, delay + 10, "forced start")
        started = [tag for cycle, tag in bench.resampler.starts if cycle == start_cycle]
        assert len(started) == 1, f"delay {delay}: starts {bench.resampler.starts[-3:]}"
        running = started[0]
        out = bench.trace[-1][1]
        taken = spec.SCRAMBLE_CFG.unpack(out.ctx_cfg[running]["scramble"])
        old = delay <= spec.SCRAMBLE_HOLD_CYCLES
        want_counter, want_periods = (old_counter, old_periods) if old else (counter, periods)
        assert taken["counter"] == want_counter, (
            f"start {delay} cycles after COMMIT took counter {taken['counter']:#x}, expected the "
            f"{'old' if old else 'new'} {want_counter:#x}")
        assert out.ctx_cfg[running]["periods"] == want_periods, (
            f"start {delay} cycles after COMMIT took P {out.ctx_cfg[running]['periods']}, expected {want_periods}")
        block = out.ctx_status[running]["ks_block"]
        assert block == (want_counter + (position >> 7)) % (1 << 128), f"delay {delay}: block {block:#x}"
        assert out.ctx_status[running]["ks_bit"] == position % 128
        assert out.ctx_status[running]["kind"] == spec.SCRAMBLED
        read = await bench.cycle_axil.read(spec.addr("STATUS"))
        status = read["rdata"]
        if read["handshake"] + 1 <= dispatch + spec.SCRAMBLE_HOLD_CYCLES - 2:
            assert status & spec.COMMIT_PENDING, f"delay {delay}: COMMIT_PENDING clear during the hold"
        if not old:
            assert not status & spec.COMMIT_PENDING, f"delay {delay}: COMMIT_PENDING after a start took the new set"
        await bench.until(lambda: bench.cycle >= dispatch + spec.SCRAMBLE_HOLD_CYCLES + 4, 200, "hold end")

        # Pulses and levels around the commit
        window = {cycle: item for cycle, *item in trace if dispatch - 2 <= cycle <= dispatch + spec.SCRAMBLE_HOLD_CYCLES + 3}
        loads = [cycle for cycle, item in window.items() if item[0]]
        assert loads == [dispatch + 1], f"delay {delay}: load pulses in cycles {loads}, COMMIT in {dispatch}"
        key = key_value(key_words)
        for cycle, (_, seen_key, next_counter, force_counter, force_periods) in window.items():
            after = cycle > dispatch
            assert next_counter == (counter if after else old_counter), f"cycle {cycle}: scramble_next counter"
            if after:
                assert seen_key == key, f"cycle {cycle}: keystream key is not the pending one"
            in_force = cycle > dispatch + spec.SCRAMBLE_HOLD_CYCLES
            assert force_counter == (counter if in_force else old_counter), (
                f"cycle {cycle}: counter in force, COMMIT in {dispatch}")
            assert force_periods == (periods if in_force else old_periods), f"cycle {cycle}: P in force"
        trace.clear()
    await cycle_write(bench, "CTRL", spec.ABORT)
    await bench.cycles(60)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def hold_end_meets_decided_epoch(dut):
    """Capture starts in the four cycles after the hold ends, when the numberer may still have decided
    them under the set before the switch. A start that carries the old epoch takes that whole set
    (every capture field, the counter behind ks_block, P and the window) and leaves COMMIT_PENDING set;
    one that carries the new epoch takes the whole new set and clears it."""
    bench = ControlBench(dut, seed=207, use_master=False)
    await bench.start()
    await bench.wait_ready()
    bench.resampler.auto = False
    rng = random.Random(207)
    in_force = {}
    bench.hooks.append(lambda cycle, out, inputs: in_force.__setitem__(cycle, out.capture_cfg))

    config = await commit_baseline(bench, scramble_control=1 | 2 << 8)
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 5)
    await cycle_write(bench, "RUN_CONTROL", spec.CONTINUOUS)
    await cycle_write(bench, "CTRL", spec.START)
    await bench.until(lambda: bench.trace[-1][1].enable, 300, "capture enable")

    counter = 0
    periods = config["PERIODS"]
    running = None
    cases = [(after, old) for after in range(4) for old in (True, False)]
    for after, old in cases:
        old_counter, old_periods = counter, periods
        counter = rng.getrandbits(128)
        periods = rng.randrange(1, 200)
        window = rng.randrange(0, 200)
        for word in range(4):
            await cycle_write(bench, f"SCR_COUNTER{word}", counter >> (96 - 32 * word) & 0xFFFFFFFF)
        await cycle_write(bench, "SCR_WINDOW", window_word(window))
        await cycle_write(bench, "PERIODS", periods)
        await bench.cycles(3)
        operation = bench.cycle_axil.submit("write", spec.addr("CTRL"), spec.COMMIT)
        dispatch = bench.cycle + 2
        switch = dispatch + spec.SCRAMBLE_HOLD_CYCLES + 1
        start_cycle = switch + after
        old_epoch = spec.SCRAMBLE_CFG.field(bench.trace[-1][1].capture_cfg["scramble"], "epoch")
        epoch = old_epoch if old else 1 - old_epoch
        position = rng.getrandbits(64)
        forced = {"start": lambda out, position=position, epoch=epoch:
                  (out.tag, rng.getrandbits(64), spec.SCRAMBLED, position, epoch)}
        if running is not None:
            forced["end"] = (running, 1)
        bench.resampler.forced[start_cycle] = forced
        await operation["event"].wait()
        assert operation["handshake"] + 1 == dispatch, "COMMIT not served in the planned cycle"
        assert operation["resp"] == spec.OKAY
        await bench.until(lambda: bench.cycle >= start_cycle + 3, spec.SCRAMBLE_HOLD_CYCLES + 20,
                          "forced start")
        started = [tag for cycle, tag in bench.resampler.starts if cycle == start_cycle]
        assert len(started) == 1, f"{after} cycles after the switch: starts {bench.resampler.starts[-3:]}"
        running = started[0]
        case = f"start {after} cycles after the switch with the {'old' if old else 'new'} epoch"

        # The sets either side of the switch, each whole
        before, behind = in_force[switch - 1], in_force[switch]
        assert spec.SCRAMBLE_CFG.field(before["scramble"], "epoch") == old_epoch
        assert spec.SCRAMBLE_CFG.field(behind["scramble"], "epoch") == 1 - old_epoch
        assert (spec.SCRAMBLE_CFG.field(before["scramble"], "counter"), before["periods"]) == \
            (old_counter, old_periods), f"{case}: set before the switch"
        assert (spec.SCRAMBLE_CFG.field(behind["scramble"], "counter"), behind["periods"]) == \
            (counter, periods), f"{case}: set after the switch"
        want = before if old else behind
        out = bench.trace[-1][1]
        taken = out.ctx_cfg[running]
        assert taken == want, f"{case}: context {taken}, expected {want}"
        want_counter = old_counter if old else counter
        block = out.ctx_status[running]["ks_block"]
        assert block == (want_counter + (position >> 7)) % (1 << 128), f"{case}: block {block:#x}"
        assert out.ctx_status[running]["ks_bit"] == position % 128
        status = (await bench.cycle_axil.read(spec.addr("STATUS")))["rdata"] & spec.COMMIT_PENDING
        assert bool(status) == old, f"{case}: COMMIT_PENDING {bool(status)}"
    await cycle_write(bench, "CTRL", spec.ABORT)
    await bench.cycles(60)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def commit_during_hold(dut):
    """A commit that changes only P during a hold joins the held set: it is not in force before the
    hold ends. A second scrambler commit restarts the hold."""
    bench = ControlBench(dut, seed=204, use_master=False)
    await bench.start()
    await bench.wait_ready()
    config = await commit_baseline(bench)
    await bench.cycles(10)

    await cycle_write(bench, "SCR_MATCH", 0x2345)
    first = await cycle_write(bench, "CTRL", spec.COMMIT)
    first_commit = first["handshake"] + 1
    await cycle_write(bench, "PERIODS", 9)
    second = await cycle_write(bench, "CTRL", spec.COMMIT)
    assert second["handshake"] + 1 < first_commit + spec.SCRAMBLE_HOLD_CYCLES
    await bench.until(lambda: bench.cycle >= first_commit + spec.SCRAMBLE_HOLD_CYCLES, 200, "first hold")
    assert bench.trace[-1][1].capture_cfg["periods"] == config["PERIODS"], "P in force during the hold"
    await bench.cycles(2)
    out = bench.trace[-1][1]
    assert out.capture_cfg["periods"] == 9 and scramble_of(out)["match_factor"] == 0x2345

    # Two scrambler commits in one hold: the pending set's epoch is the other one than the set in
    # force after each of them, and the set in force takes it when the restarted hold ends
    force_epoch = scramble_of(bench.trace[-1][1])["epoch"]
    await cycle_write(bench, "SCR_MATCH", 0x3456)
    third = await cycle_write(bench, "CTRL", spec.COMMIT)
    await bench.cycles(50)
    assert bench.trace[-1][1].scramble_next["epoch"] == 1 - force_epoch, "pending epoch after a commit"
    await cycle_write(bench, "SCR_MATCH", 0x4567)
    fourth = await cycle_write(bench, "CTRL", spec.COMMIT)
    fourth_commit = fourth["handshake"] + 1
    await bench.cycles(3)
    assert bench.trace[-1][1].scramble_next["epoch"] == 1 - force_epoch, \
        "a second commit in one hold moved the pending epoch onto the set in force's"
    assert scramble_of(bench.trace[-1][1])["epoch"] == force_epoch
    await bench.until(lambda: bench.cycle >= third["handshake"] + 1 + spec.SCRAMBLE_HOLD_CYCLES + 2, 200, "hold")
    assert scramble_of(bench.trace[-1][1])["match_factor"] == 0x2345, "a restarted hold ended early"
    assert (await bench.cycle_axil.read(spec.addr("STATUS")))["rdata"] & spec.COMMIT_PENDING
    await bench.until(lambda: bench.cycle >= fourth_commit + spec.SCRAMBLE_HOLD_CYCLES + 1, 200, "second hold")
    assert scramble_of(bench.trace[-1][1])["match_factor"] == 0x4567
    assert scramble_of(bench.trace[-1][1])["epoch"] == 1 - force_epoch


@cocotb.test(timeout_time=5000, timeout_unit="us")
async def scrambled_ring_stride(dut):
    """N = 31, K = 1, per-tap float, A = 1: the periodic record is 176 bytes and the scrambled one 320, so
    a commit of the pattern against a 176-byte stride is refused and RING_INIT below 320 is refused while
    the pattern is committed or a scrambled context is live, also after the pattern has been switched off."""
    bench = ControlBench(dut, seed=205)
    await bench.start()
    await bench.wait_ready()
    bench.accumulator.correlate = 200
    periodic = spec.record_bytes(31, 1, spec.TAP_FLOAT)
    scrambled = spec.scrambled_record_bytes(spec.TAP_FLOAT)
    assert (periodic, scrambled) == (176, 320)
    pulses = []
    bench.hooks.append(lambda cycle, out, inputs: pulses.append(cycle) if out.ring_init else None)

    await bench.configure(n=31, k=1, periods=40, fmt=spec.TAP_FLOAT, stride=periodic)
    await bench.write("SCR_CONTROL", 1 | 1 << 8)
    await bench.ctrl(spec.COMMIT)
    status = await bench.status()
    assert status & spec.COMMIT_ERROR, f"pattern committed against a {periodic}-byte stride, STATUS {status:#x}"
    await bench.write("RING_STRIDE", periodic)
    await bench.write("CTRL", spec.COMMIT | spec.RING_INIT, expect=spec.SLVERR)
    await bench.write("RING_STRIDE", scrambled - 16)
    await bench.write("CTRL", spec.COMMIT | spec.RING_INIT, expect=spec.SLVERR)
    assert bench.trace[-1][1].ring["stride"] == periodic
    await bench.write("RING_STRIDE", scrambled)
    await bench.write("CTRL", spec.COMMIT | spec.RING_INIT)
    status = await bench.status()
    assert not status & spec.COMMIT_ERROR and bench.trace[-1][1].ring["stride"] == scrambled
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 4)
    await bench.write("RING_STRIDE", periodic)
    await bench.write("CTRL", spec.RING_INIT, expect=spec.SLVERR)

    # A scrambled capture starts, then the pattern is switched off
    bench.resampler.plan = lambda index: (spec.SCRAMBLED, 4096 * index) if index == 0 else (spec.PERIODIC, 0)
    await bench.write("RUN_CONTROL", spec.SINGLE)
    await bench.ctrl(spec.START)
    await bench.until(lambda: bench.resampler.starts, 300, "scrambled capture")
    await bench.cycles(3)
    tag = bench.resampler.starts[0][1]
    assert bench.trace[-1][1].ctx_status[tag]["kind"] == spec.SCRAMBLED
    await bench.write("SCR_CONTROL", 0)
    await bench.ctrl(spec.COMMIT)
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 4)
    assert not scramble_of(bench.trace[-1][1])["enable"]
    assert tag in bench.model.allocated and not bench.model.allocated[tag]["ended"], (
        "the scrambled capture ended before the check")
    count = len(pulses)
    await bench.write("CTRL", spec.RING_INIT, expect=spec.SLVERR)
    assert len(pulses) == count
    await wait_idle(bench)
    await wait_released(bench)
    await bench.write("CTRL", spec.RING_INIT)
    await bench.cycles(2)
    assert bench.trace[-1][1].ring["stride"] == periodic


@cocotb.test(timeout_time=5000, timeout_unit="us")
async def scrambled_captures_and_drops(dut):
    """A run whose pattern alternates periodic and scrambled captures: scrambled captures take no
    buffer, their contexts carry kind and keystream position, and the live correlator's drop of one
    counts in CAPTURES_DROPPED, IRQ_STATUS.DROP and a later record and frees its context."""
    bench = ControlBench(dut, seed=206)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(206)
    counter = rng.getrandbits(128)
    for word in range(4):
        await bench.write(f"SCR_COUNTER{word}", counter >> (96 - 32 * word) & 0xFFFFFFFF)
    await bench.write("SCR_CONTROL", 1 | 1 << 8)
    await bench.configure(n=31, k=1, periods=2, stride=0x10000)
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 4)
    positions = {}

    def plan(index):
        if index % 2 == 0:
            return spec.PERIODIC, 0
        return spec.SCRAMBLED, positions.setdefault(index, rng.getrandbits(64))
    bench.resampler.plan = plan

    # The live correlator drops the scrambled captures started 4th and 8th, the first a few cycles
    # after its end and the second before it
    drop_targets = {3, 7}
    seen = set()
    doomed = set()

    def drop_hook(cycle, out, inputs):
        if inputs.start is not None and len(bench.resampler.starts) - 1 in drop_targets:
            index = len(bench.resampler.starts) - 1
            seen.add(index)
            bench.accumulator.live_drops.add(inputs.start[0])
            if index == 3:
                doomed.add(inputs.start[0])
            else:
                bench.resampler.forced[cycle + 5] = {"live_dropped": inputs.start[0]}
        if inputs.end is not None and inputs.end[0] in doomed:
            doomed.discard(inputs.end[0])
            bench.resampler.forced[cycle + 3] = {"live_dropped": inputs.end[0]}
    bench.hooks.append(drop_hook)
    copies = {}

    def copy_hook(cycle, out, inputs):
        if inputs.release is not None:
            copies[inputs.release, cycle] = out.ctx_status[inputs.release]["dropped_before"]
    bench.hooks.append(copy_hook)
    await bench.write("RUN_CONTROL", spec.COUNTED)
    await bench.write("CAPTURE_COUNT", 10)
    await bench.ctrl(spec.START)
    await wait_idle(bench, 5000)
    await wait_released(bench)

    starts = bench.resampler.starts
    assert seen == drop_targets and not doomed, f"drops applied to {seen}"
    assert bench.model.dropped == 2
    assert len(accepted_tags(bench)) == len(starts) == 12, f"{len(starts)} captures for 10 delivered and 2 dropped"
    assert await bench.read("CAPTURES_DROPPED") == 2
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["DROP"]
    assert not bench.accumulator.dropped, "a scrambled capture reached the accumulator stand-in"
    buffer_starts = len([1 for index in range(len(starts)) if index % 2 == 0])
    assert len(bench.accumulator.correlated) == buffer_starts, "scrambled captures took accumulator buffers"
    assert await bench.read("RECORDS_PUBLISHED") == 10

    # Each drop is counted in the record of the capture started next, the first one through the
    # context of a capture that had already started when the drop came
    released = sorted(copies.items(), key=lambda item: item[0][1])
    counts = {}
    for (tag, cycle), count in released:
        index = max(i for i, (start, start_tag) in enumerate(starts) if start_tag == tag and start < cycle)
        counts[index] = count
    assert counts == {index: int(index in (4, 8)) for index in range(12) if index not in drop_targets}, counts


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def scrambled_start_needs(dut):
    """A run whose first capture is scrambled starts without a clean buffer once the keystream is ready,
    and a run whose first capture is periodic still waits for a clean buffer. No run starts in a hold."""
    bench = ControlBench(dut, seed=207)
    await bench.start()
    await bench.wait_ready()
    await bench.write("SCR_CONTROL", 1 | 1 << 8)
    await bench.configure(n=31, k=1, periods=2, stride=0x10000)
    bench.resampler.plan = lambda index: (spec.SCRAMBLED, 0)
    bench.keystream_ready = 0
    bench.accumulator.held_clean = True
    await bench.write("RUN_CONTROL", spec.SINGLE)
    await bench.ctrl(spec.START)
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 40)
    assert await bench.state() == spec.PENDING, "run started with the keystream not ready"
    bench.keystream_ready = 1
    await bench.until(lambda: bench.history[-1].run_start, 80, "run start with the keystream ready")
    await wait_idle(bench)
    await wait_released(bench)
    assert len(bench.resampler.starts) == 1 and not bench.accumulator.correlated

    bench.resampler.plan = lambda index: (spec.PERIODIC, 0)
    first = bench.cycle
    await bench.ctrl(spec.START)
    await bench.cycles(80)
    assert await bench.state() == spec.PENDING, "periodic capture started with no clean buffer"
    bench.accumulator.held_clean = None
    await bench.until(lambda: any(m.run_start for m in bench.history if m.cycle > first), 80, "run start")
    await wait_idle(bench)
    await wait_released(bench)

    # A start written during a hold waits for its end
    await bench.write("SCR_MATCH", 0x1234)
    await bench.ctrl(spec.COMMIT)
    commit = bench.cycle
    await bench.ctrl(spec.START)
    await bench.until(lambda: any(m.run_start for m in bench.history if m.cycle > commit), 200, "run start")
    begin = next(m.cycle for m in bench.history if m.cycle > commit and m.run_start)
    assert begin - commit > spec.SCRAMBLE_HOLD_CYCLES - 8, f"run started in cycle {begin}, commit near {commit}"
    await wait_idle(bench)
    await wait_released(bench)


def miss_runs(decisions, runs_since_start=0):
    """Reports of runs of misses from (run period, miss) decisions: (first run period, length, count)."""
    reports = []
    first = length = None
    for period, miss in decisions:
        if miss:
            if first is None:
                first, length = period, 1
            else:
                length = min(length + 1, 0xFFFF)
        elif first is not None:
            runs_since_start += 1
            reports.append((first, length, runs_since_start))
            first = None
    return reports, (first, length, runs_since_start)


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def miss_run_reports(dut):
    """Period decisions carry the low 8 bits of their run period and the numberer shows the current one
    up to 40 periods ahead, across 2^8 and 2^32 wraps. Each run of misses is reported when a decision
    hits, with its first run period, its length and the count since the run start, and raises
    IRQ_STATUS.MISS_RUN. The loss that ends the decisions reports an open run, and a run start clears
    the count."""
    bench = await tracking_bench(dut, seed=208, periods=4000)
    rng = random.Random(208)
    await bench.write("IRQ_ENABLE", spec.IRQ["MISS_RUN"])
    await tracking_start(bench)
    await lock_up(bench)
    await bench.until(lambda: bench.resampler.capture is not None, 200, "capture open")

    # Decisions from a hook: one every 4 to 9 cycles for the open capture, with the numberer ahead
    period = (1 << 32) - 300
    decisions = []
    pattern = []
    for length in (1, 2, 1, 5, 3, 17, 1, 40):
        pattern += [1] * length + [0] * rng.randrange(1, 4)
    pattern += [1] * 6
    state = {"next": bench.cycle + 5, "index": 0}

    def hook(cycle, out, inputs):
        if state["index"] < len(pattern) and cycle == state["next"] and bench.resampler.capture is not None:
            run_period = period + 7 * state["index"]
            miss = pattern[state["index"]]
            inputs.period = (bench.resampler.capture["tag"], miss, run_period & 0xFF)
            decisions.append((run_period, miss))
            bench.run_period = (run_period + rng.randrange(0, 40)) % (1 << 48)
            state["index"] += 1
            state["next"] = cycle + rng.randrange(4, 10)
    bench.hooks.append(hook)
    await bench.until(lambda: state["index"] == len(pattern), 2000, "decisions")
    await bench.cycles(10)
    expected, open_run = miss_runs(decisions)
    assert len(expected) == 8 and decisions[-1][0] >= 1 << 32 > decisions[0][0]
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["MISS_RUN"]
    low = await bench.read("MISS_RUN_START_LO")
    high = await bench.read("MISS_RUN_START_HI")
    length = await bench.read("MISS_RUN_LENGTH")
    first, run_length, count = expected[-1]
    assert (high << 32 | low) == first, f"MISS_RUN_START {high << 32 | low:#x}, expected {first:#x}"
    assert length == run_length | count << 16, f"MISS_RUN_LENGTH {length:#x}, expected {run_length | count << 16:#x}"

    # The loss ends the decisions and reports the open run
    await bench.write("IRQ_STATUS", spec.IRQ["MISS_RUN"])
    bench.acquisition_lock = 0
    await bench.cycles(20)
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["MISS_RUN"], "the loss did not report the open run"
    low = await bench.read("MISS_RUN_START_LO")
    high = await bench.read("MISS_RUN_START_HI")
    length = await bench.read("MISS_RUN_LENGTH")
    assert (high << 32 | low) == open_run[0] and length == open_run[1] | (open_run[2] + 1) << 16, (
        f"loss report {high << 32 | low:#x} {length:#x}, expected {open_run}")

    # The next run start clears the count and keeps the last report
    await bench.until(lambda: bench.history[-1].run_start, 400, "restart after the loss")
    await bench.cycles(3)
    assert await bench.read("MISS_RUN_LENGTH") == open_run[1], "count not cleared by the run start"
    await bench.ctrl(spec.ABORT)
    await bench.cycles(50)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def run_period_pair(dut):
    """RUN_PERIOD reads the numberer's run period low word first, and the low-word read latches the high
    word, so an update between the two reads does not tear the pair."""
    bench = ControlBench(dut, seed=209)
    await bench.start()
    await bench.wait_ready()
    rng = random.Random(209)
    for _ in range(20):
        value = rng.getrandbits(48)
        bench.run_period = value
        await bench.cycles(3)
        low = await bench.read("RUN_PERIOD_LO")
        bench.run_period = (value + (1 << 32)) % (1 << 48)
        await bench.cycles(3)
        high = await bench.read("RUN_PERIOD_HI")
        assert (high << 32 | low) == value, f"RUN_PERIOD {high << 32 | low:#x}, expected {value:#x}"



def decide_each_cycle(bench, state, misses):
    """A hook that gives the open capture one decision a cycle while state["left"] counts down, a miss
    where misses(index) says so, with run periods counting up from state["period"]. Only a capture
    whose start has been reported and that has not ended gets one."""
    def hook(cycle, out, inputs):
        capture = bench.resampler.capture
        if not state["left"] or capture is None or capture["tag"] not in bench.model.allocated:
            return
        if bench.model.allocated[capture["tag"]]["ended"]:
            return
        index = state["count"] - state["left"]
        inputs.period = (capture["tag"], int(bool(misses(index))), state["period"] & 0xFF)
        bench.run_period = state["period"] + state.get("lead", 0)
        state["period"] += 1
        state["left"] -= 1
    return hook


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def miss_run_saturates(dut):
    """A run of 65,540 misses, one decision a cycle across capture boundaries, reports a length of
    65,535. The context model and the trace are off, which keeps the run to seconds."""
    bench = await tracking_bench(dut, seed=210, periods=2000)
    bench.keep_trace = False
    bench.check_model = False
    await tracking_start(bench)
    await lock_up(bench)
    misses = 65540
    state = {"left": misses + 1, "count": misses + 1, "period": 5000, "lead": 2}
    bench.hooks.append(decide_each_cycle(bench, state, lambda index: index < misses))
    await bench.until(lambda: not state["left"], misses + 5000, "decisions")
    await bench.cycles(8)
    low = await bench.read("MISS_RUN_START_LO")
    length = await bench.read("MISS_RUN_LENGTH")
    assert low == 5000 and length == 0xFFFF | 1 << 16, f"MISS_RUN_START_LO {low}, MISS_RUN_LENGTH {length:#x}"
    await bench.ctrl(spec.ABORT)
    await bench.cycles(50)


@cocotb.test(timeout_time=5000, timeout_unit="us")
async def miss_run_after_stop(dut):
    """An open run that an ABORT leaves unreported does not join the first run after the next run start,
    and the count of runs starts again from 1."""
    bench = await tracking_bench(dut, seed=211, periods=200)
    await tracking_start(bench)
    await lock_up(bench)
    state = {"left": 6, "count": 6, "period": 9000}
    hook = decide_each_cycle(bench, state, lambda index: index in (0, 3, 4, 5))
    bench.hooks.append(hook)
    await bench.until(lambda: not state["left"], 400, "open run")
    bench.hooks.remove(hook)
    await bench.cycles(8)
    assert await bench.read("MISS_RUN_LENGTH") == 1 | 1 << 16
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)
    await wait_released(bench)
    await tracking_start(bench)
    await lock_up(bench)
    state.update(left=3, count=3, period=300)
    bench.hooks.append(decide_each_cycle(bench, state, lambda index: index < 2))
    await bench.until(lambda: not state["left"], 400, "second run's decisions")
    await bench.cycles(8)
    low = await bench.read("MISS_RUN_START_LO")
    length = await bench.read("MISS_RUN_LENGTH")
    assert (low, length) == (300, 2 | 1 << 16), f"first report of the new run: start {low}, length {length:#x}"
    await bench.ctrl(spec.ABORT)
    await bench.cycles(50)


@cocotb.test(timeout_time=5000, timeout_unit="us")
async def live_drop_meets_next_drop(dut):
    """A live drop whose next record's capture is dropped by the accumulator in the very cycle the count
    would reach its context: both drops are counted in the record after them."""
    bench = ControlBench(dut, seed=212)
    await bench.start()
    await bench.wait_ready()
    await bench.write("SCR_CONTROL", 1 | 1 << 8)
    await bench.configure(n=31, k=1, periods=2, stride=0x10000)
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 4)
    bench.resampler.plan = lambda index: (spec.SCRAMBLED, 128 * index) if index % 2 else (spec.PERIODIC, 0)
    copies = {}

    def hook(cycle, out, inputs):
        if inputs.start is not None and len(bench.resampler.starts) == 4:
            bench.accumulator.live_drops.add(inputs.start[0])
        if inputs.end is not None and len(bench.resampler.starts) == 5:
            # The end of capture 3 comes with the start of capture 4, which the accumulator drops
            # five cycles on; the live drop of capture 3 is timed to hand its count on in that cycle
            bench.accumulator.drop_next = 1
            bench.resampler.forced[cycle + 4] = {"live_dropped": inputs.end[0]}
        if inputs.release is not None:
            copies[inputs.release, cycle] = out.ctx_status[inputs.release]["dropped_before"]
    bench.hooks.append(hook)
    await bench.write("RUN_CONTROL", spec.COUNTED)
    await bench.write("CAPTURE_COUNT", 8)
    await bench.ctrl(spec.START)
    await wait_idle(bench, 5000)
    await wait_released(bench)
    starts = bench.resampler.starts
    assert len(bench.accumulator.dropped) == 1 and bench.accumulator.dropped[0][1] == starts[4][1]
    assert await bench.read("CAPTURES_DROPPED") == 2
    counts = {}
    for (tag, cycle), count in sorted(copies.items(), key=lambda item: item[0][1]):
        index = max(i for i, (start, start_tag) in enumerate(starts) if start_tag == tag and start < cycle)
        counts[index] = count
    assert counts == {index: 2 * (index == 5) for index in range(len(starts)) if index not in (3, 4)}, counts
