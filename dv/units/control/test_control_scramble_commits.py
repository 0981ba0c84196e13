"""Scrambler commits of tbs_control at the end of a hold: a commit in the hold's last cycle restarts it,
and the keystream sees a commit that follows a hold's end only once the settling time has passed."""

import random

import cocotb

import control_spec as spec
from control_bench import ControlBench
from test_control_scramble import commit_baseline, cycle_write, scramble_of

# A scrambler commit reaches the keystream no sooner than this many cycles after a hold's end
SCRAMBLE_SETTLE_CYCLES = 8


async def commit_bench(dut, seed):
    bench = ControlBench(dut, seed=seed, use_master=False)
    await bench.start()
    await bench.wait_ready()
    await commit_baseline(bench)
    await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 10)
    trace = {}
    bench.hooks.append(lambda cycle, out, inputs: trace.__setitem__(cycle, (
        out.scramble_load, out.key, out.scramble_next["counter"], out.scramble_next["epoch"],
        scramble_of(out)["counter"], scramble_of(out)["epoch"])))
    return bench, trace


async def commit_counter(bench, counter, at=None):
    """Write SCR_COUNTER3 and SCR_KEY3 and COMMIT, the COMMIT taking effect in cycle `at` if given.
    Returns that cycle."""
    await cycle_write(bench, "SCR_COUNTER3", counter)
    await cycle_write(bench, "SCR_KEY3", counter ^ 0xFFFFFFFF)
    if at is not None:
        await bench.until(lambda: bench.cycle >= at - 2, 400, "commit cycle")
        assert bench.cycle == at - 2, f"cycle {bench.cycle} is past the one that commits in cycle {at}"
    operation = bench.cycle_axil.submit("write", spec.addr("CTRL"), spec.COMMIT)
    dispatch = bench.cycle + 2
    await operation["event"].wait()
    assert operation["handshake"] + 1 == dispatch, "COMMIT not served in the planned cycle"
    assert operation["resp"] == spec.OKAY
    return dispatch


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def commit_in_hold_last_cycle(dut):
    """A second scrambler commit 126 to 130 cycles after the first. Up to 128, the hold's last cycle,
    it restarts the hold: the first commit's set never comes into force, and the committed epoch differs
    from the epoch in force in every cycle of the restarted hold. From 129 on the first set comes into
    force first, and the second one after its own hold."""
    bench, trace = await commit_bench(dut, 211)
    rng = random.Random(211)
    for after in (126, 127, 128, 129, 130):
        old = scramble_of(bench.trace[-1][1])["counter"]
        first_word = rng.getrandbits(32)
        second_word = rng.getrandbits(32)
        first = await commit_counter(bench, first_word)
        second = await commit_counter(bench, second_word, at=first + after)
        await bench.until(lambda: bench.cycle >= second + spec.SCRAMBLE_HOLD_CYCLES + 4, 400, "second hold")
        low = [trace[cycle][4] & 0xFFFFFFFF for cycle in range(first, second + spec.SCRAMBLE_HOLD_CYCLES + 3)]
        restarted = after <= spec.SCRAMBLE_HOLD_CYCLES
        for cycle in range(first + 1, second + spec.SCRAMBLE_HOLD_CYCLES + 3):
            _, _, _, next_epoch, force_counter, force_epoch = trace[cycle]
            word = force_counter & 0xFFFFFFFF
            if cycle <= first + spec.SCRAMBLE_HOLD_CYCLES:
                want = old & 0xFFFFFFFF
            elif cycle <= second + spec.SCRAMBLE_HOLD_CYCLES:
                want = old & 0xFFFFFFFF if restarted else first_word
            else:
                want = second_word
            assert word == want, (
                f"second commit {after} cycles after the first: cycle {cycle - first} after it has "
                f"counter word {word:#x} in force, expected {want:#x} (words in force {sorted(set(low))})")
            # After a switch the keystream sees the set in force for the settling time, so the
            # epochs differ through the whole hold only when the hold was restarted
            in_hold = second < cycle <= second + spec.SCRAMBLE_HOLD_CYCLES
            if in_hold and restarted:
                assert next_epoch != force_epoch, (
                    f"second commit {after} cycles after the first: cycle {cycle - second} of its hold "
                    f"commits epoch {next_epoch}, the epoch in force")
        await bench.cycles(20)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def commit_after_hold_end(dut):
    """A scrambler commit 0 to 11 cycles after a hold has ended: control_scramble_next and the keystream
    key go on showing the set in force, and the load waits, until SCRAMBLE_SETTLE_CYCLES have passed
    since the end. The hold itself starts at the commit."""
    bench, trace = await commit_bench(dut, 212)
    rng = random.Random(212)
    for after in range(12):
        first_word = rng.getrandbits(32)
        second_word = rng.getrandbits(32)
        first = await commit_counter(bench, first_word)
        switch = first + spec.SCRAMBLE_HOLD_CYCLES + 1
        second = await commit_counter(bench, second_word, at=switch + after)
        await bench.until(lambda: bench.cycle >= second + spec.SCRAMBLE_HOLD_CYCLES + 4, 400, "second hold")
        load = max(second + 1, switch + SCRAMBLE_SETTLE_CYCLES)
        loads = [cycle for cycle in range(first + 2, second + spec.SCRAMBLE_HOLD_CYCLES + 3) if trace[cycle][0]]
        assert loads == [load], (
            f"commit {after} cycles after the hold's end: loads {[cycle - switch for cycle in loads]} cycles "
            f"after the end, expected {load - switch}")
        for cycle in range(switch, second + spec.SCRAMBLE_HOLD_CYCLES + 3):
            _, key, next_counter, _, force_counter, _ = trace[cycle]
            want = second_word if cycle >= load else first_word
            assert next_counter & 0xFFFFFFFF == want, (
                f"commit {after} cycles after the hold's end: cycle {cycle - switch} shows counter word "
                f"{next_counter & 0xFFFFFFFF:#x}, expected {want:#x}")
            assert key & 0xFFFFFFFF == want ^ 0xFFFFFFFF, (
                f"commit {after} cycles after the hold's end: cycle {cycle - switch} shows another key")
            want_force = second_word if cycle > second + spec.SCRAMBLE_HOLD_CYCLES else first_word
            assert force_counter & 0xFFFFFFFF == want_force, f"cycle {cycle - switch}: counter in force"
        await bench.cycles(20)
