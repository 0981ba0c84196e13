"""Unit tests of tbs_control with capture reports as close together as the numberer can make them."""

import cocotb

import control_spec as spec
from control_bench import ControlBench
from test_control_drop_order import DropLedger, drop_at_accumulator, instance_of, wait_idle, wait_released
from test_control_sequencer import accepted_tags

SHORTEST_LENGTH = 15
SMALLEST_STEP = 1.5
SAMPLES_PER_BEAT = 4


def boundary_spacings(phase, count=64, length=SHORTEST_LENGTH, step=SMALLEST_STEP):
    """Cycles between the capture starts of a run at P = 1. The first bin-0 chip lies `phase` samples
    into its beat, each later one N steps after the one before, and a chip at instant t is numbered
    in beat floor(t / 4)."""
    beats = [int((phase + index * length * step) // SAMPLES_PER_BEAT) for index in range(count + 1)]
    return [after - before for before, after in zip(beats, beats[1:])]


def report_cycles(bench):
    return sorted([cycle for cycle, _ in bench.resampler.starts] + list(bench.resampler.drops))


async def counter_values(bench):
    return {name: await bench.read(name) for name in ("CAPTURES_STARTED", "CAPTURES_DROPPED", "SLIP_TOTAL")}


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def continuous_run_at_shortest_spacing(dut):
    """N = 15, P = 1 at TIMING_STEP = 1.5, the fastest numbering, so starts and drops reach control 5 or 6
    cycles apart. The readout stalls now and then, so the numberer drops captures for want of a
    context, and the accumulator drops others for want of a clean buffer, from 2 to 20 cycles after
    their start reports. Slips, gaps and clips arrive in between. The model checks every context and
    offer each cycle, every record must count the drops since the record before, and CAPTURES_STARTED,
    CAPTURES_DROPPED, SLIP_TOTAL and SLIP_LAST must match."""
    bench = ControlBench(dut, seed=611)
    await bench.start()
    resampler = bench.resampler
    resampler.event_rate = 0.15
    bench.accumulator.correlate = 9
    drop_at_accumulator(bench, {3, 4, 11, 17, 18, 19, 26})
    gaps = set()
    for round_index, (phase, latency) in enumerate(((0.0, 2), (1.0, 5), (2.5, 8), (3.5, 11), (0.5, 14),
                                                    (3.0, 17), (1.5, 20))):
        where = f"phase {phase}, accumulator {latency} cycles behind"
        await bench.wait_ready()
        resampler.spacings = boundary_spacings(phase)
        bench.accumulator.latency = latency
        ledger = DropLedger(bench)
        slips = []

        def record_slip(cycle, out, inputs, slips=slips):
            if inputs.slip is not None:
                slips.append(inputs.slip)
        bench.hooks.append(record_slip)
        before = await counter_values(bench)
        await bench.configure(n=SHORTEST_LENGTH, k=1, periods=1)
        await bench.write("RUN_CONTROL", spec.CONTINUOUS)
        await bench.ctrl(spec.START)
        stall = (6 + round_index, 14 + round_index)
        while len(resampler.decisions) < 40:
            bench.readout.stalled = stall[0] <= len(resampler.decisions) <= stall[1]
            await bench.cycles(1)
        bench.readout.stalled = False
        await bench.ctrl(spec.STOP)
        await wait_idle(bench)
        await wait_released(bench)

        cycles = report_cycles(bench)
        gaps |= {after - before for before, after in zip(cycles, cycles[1:])}
        assert min(after - before for before, after in zip(cycles, cycles[1:])) == 5, (
            f"{where}: stimulus problem, reports at {cycles}")
        assert resampler.drops and bench.accumulator.dropped and slips, (
            f"{where}: stimulus problem, {len(resampler.drops)} numberer drops, "
            f"{len(bench.accumulator.dropped)} accumulator drops and {len(slips)} slips")
        counted = ledger.check(where)
        after = await counter_values(bench)
        change = {name: after[name] - before[name] for name in after}
        dropped = len(resampler.drops) + len({instance_of(resampler.starts, tag, cycle)
                                              for cycle, tag in bench.accumulator.dropped})
        assert change == {"CAPTURES_STARTED": len(resampler.decisions), "CAPTURES_DROPPED": dropped,
                          "SLIP_TOTAL": len(slips)}, (
            f"{where}: counters changed by {change}, expected {len(resampler.decisions)} started, {dropped} "
            f"dropped and {len(slips)} slips")
        assert counted == dropped, f"{where}: the records and the rest count {counted} drops, expected {dropped}"
        _, period, bin_index = slips[-1]
        assert await bench.read("SLIP_LAST") == (period << 10 | bin_index), f"{where}: SLIP_LAST"
        bench.hooks.remove(ledger.hook)
        bench.hooks.remove(record_slip)
        await bench.reset()
    assert {5, 6} <= gaps, f"stimulus problem: report spacings {sorted(gaps)}"


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def counted_run_at_shortest_spacing(dut):
    """A counted run of 12 captures at N = 15, P = 1 and TIMING_STEP = 1.5, whose captures reach control 5
    or 6 cycles apart. The accumulator drops some of them, and the numberer drops any that find every
    context taken. In the first run it drops only the twelfth,
    which spends the count, so that capture is given back after capture enable has fallen. The run must
    end with exactly 12 captures that were not dropped, every record counting the drops before it, and
    CAPTURES_STARTED counting every decision."""
    bench = ControlBench(dut, seed=612)
    await bench.start()
    resampler = bench.resampler
    bench.accumulator.correlate = 4
    for phase, drops in ((0.0, {11}), (2.5, {2, 3, 11}), (1.0, {0, 5, 6, 12, 13})):
        where = f"phase {phase}, accumulator drops {sorted(drops)}"
        await bench.wait_ready()
        resampler.spacings = boundary_spacings(phase)
        accumulator_step = bench.accumulator.step
        drop_at_accumulator(bench, drops)
        ledger = DropLedger(bench)
        before = await counter_values(bench)
        await bench.configure(n=SHORTEST_LENGTH, k=1, periods=1)
        await bench.write("RUN_CONTROL", spec.COUNTED)
        await bench.write("CAPTURE_COUNT", 12)
        await bench.ctrl(spec.START)
        await wait_idle(bench, limit=6000)
        await wait_released(bench)

        cycles = report_cycles(bench)
        assert min(after - before for before, after in zip(cycles, cycles[1:])) <= 6, (
            f"{where}: stimulus problem, reports at {cycles}")
        assert len(bench.accumulator.dropped) == len(drops), (
            f"{where}: stimulus problem, accumulator drops {bench.accumulator.dropped}")
        kept = accepted_tags(bench)
        assert len(kept) == 12, f"{where}: {len(kept)} captures kept, starts {resampler.starts}"
        assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"], f"{where}: no RUN_DONE"
        counted = ledger.check(where)
        after = await counter_values(bench)
        assert after["CAPTURES_STARTED"] - before["CAPTURES_STARTED"] == len(resampler.decisions)
        dropped = len(resampler.drops) + len(drops)
        assert after["CAPTURES_DROPPED"] - before["CAPTURES_DROPPED"] == counted == dropped, (
            f"{where}: CAPTURES_DROPPED rose by {after['CAPTURES_DROPPED'] - before['CAPTURES_DROPPED']}, "
            f"the records and the rest count {counted}, expected {dropped}")
        bench.hooks.remove(ledger.hook)
        bench.accumulator.step = accumulator_step
        await bench.reset()
