"""Unit tests of tbs_control: every dropped capture counts in the record of the next capture to
start after it, however late the accumulator or the live correlator reports the drop."""

import cocotb

import control_spec as spec
from control_bench import ControlBench
from test_control_sequencer import wait_idle, wait_released

# Cycle limits of the waits for IDLE and for every context's release
IDLE_LIMIT = 4000
RELEASE_LIMIT = 3000


def instance_of(starts, tag, cycle):
    """Index in capture order of the capture that held `tag` in `cycle`."""
    return max(index for index, (start, start_tag) in enumerate(starts) if start_tag == tag and start < cycle)


def aborted_indices(bench):
    """Capture-order indices of the captures the numberer reported aborted."""
    starts = bench.resampler.starts
    return {instance_of(starts, tag, cycle + 1) for cycle, tag in bench.resampler.aborted}


class DropLedger:
    """Records every capture in decision order, the drops of each kind and the count of dropped
    captures that each record carries when the readout copies it."""

    def __init__(self, bench):
        self.bench = bench
        self.live_dropped = []  # (cycle, tag)
        self.copies = []  # (cycle, tag, dropped_before)
        bench.hooks.append(self.hook)

    def hook(self, cycle, out, inputs):
        if inputs.live_dropped is not None:
            self.live_dropped.append((cycle, inputs.live_dropped))
        if inputs.release is not None:
            self.copies.append((cycle, inputs.release, out.ctx_status[inputs.release]["dropped_before"]))

    def expected(self):
        """Count each record must carry, worked out from the order of the captures alone: the
        captures dropped by the numberer, the accumulator or the live correlator since the last
        capture that gave a record. An aborted capture gives no record and is no drop, so the count
        passes it on to the next capture."""
        resampler = self.bench.resampler
        starts = resampler.starts
        order = []  # None for a capture the numberer dropped, else its index in starts
        started = 0
        for _, tag in resampler.decisions:
            if tag is None:
                order.append(None)
            else:
                order.append(started)
                started += 1
        assert started == len(starts), "stimulus problem: a decided start was not reported"
        dropped = {instance_of(starts, tag, cycle) for cycle, tag in self.bench.accumulator.dropped}
        dropped |= {instance_of(starts, tag, cycle) for cycle, tag in self.live_dropped}
        aborted = aborted_indices(self.bench) - dropped
        records = {}
        since = 0
        for index in order:
            if index in aborted:
                continue
            if index is None or index in dropped:
                since += 1
            else:
                records[index] = since
                since = 0
        return records, dropped, since

    def check(self, where):
        records, dropped, left = self.expected()
        starts = self.bench.resampler.starts
        seen = {instance_of(starts, tag, cycle): count for cycle, tag, count in self.copies}
        assert set(seen) == set(records), (
            f"{where}: records of captures {sorted(seen)}, expected {sorted(records)}")
        wrong = {index: (seen[index], records[index]) for index in records if seen[index] != records[index]}
        assert not wrong, (
            f"{where}: dropped-before count (seen, expected) by capture {wrong}; dropped captures "
            f"{sorted(dropped)}")
        return sum(records.values()) + left


def drop_at_accumulator(bench, indices):
    """Make the accumulator stand-in drop the captures of these start indices."""
    accumulator = bench.accumulator
    step = accumulator.step

    def step_and_drop(cycle, out, inputs):
        if accumulator.starts and accumulator.starts[0][0] <= cycle:
            due, tag = accumulator.starts[0]
            index = instance_of(bench.resampler.starts, tag, due - accumulator.latency + 1)
            if index in indices:
                accumulator.drop_next = 1
        step(cycle, out, inputs)

    accumulator.step = step_and_drop


async def run_captures(bench, count, stall=None):
    """A continuous run stopped once `count` captures have been decided, with the readout stalled
    over the decision indices `stall` (first, last) so that the numberer finds no context."""
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    while len(bench.resampler.decisions) < count:
        if stall is not None:
            bench.readout.stalled = stall[0] <= len(bench.resampler.decisions) <= stall[1]
        await bench.cycles(1)
    bench.readout.stalled = False
    await bench.ctrl(spec.STOP)
    await wait_idle(bench, IDLE_LIMIT)
    await wait_released(bench, RELEASE_LIMIT)


async def accumulator_latency_run(bench, latency, captures, inspect, stall=None):
    """One run of N = 15, K = 1, P = 2 with the accumulator `latency` cycles behind the numberer.
    inspect(where, latency, starts) looks at the stimulus before every record's drop count and
    CAPTURES_DROPPED are checked, and the bench is reset for the next run."""
    where = f"accumulator {latency} cycles behind the numberer"
    await bench.wait_ready()
    bench.accumulator.latency = latency
    ledger = DropLedger(bench)
    dropped_before = await bench.read("CAPTURES_DROPPED")
    await bench.configure(n=15, k=1, periods=2)
    await run_captures(bench, captures, stall=stall)
    inspect(where, latency, bench.resampler.starts)
    counted = ledger.check(where)
    total = await bench.read("CAPTURES_DROPPED") - dropped_before
    assert total == counted, f"{where}: CAPTURES_DROPPED rose by {total}, the records and the rest {counted}"
    bench.hooks.remove(ledger.hook)
    await bench.reset()


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def accumulator_drop_after_next_start(dut):
    """The accumulator reports a drop 2 to 44 cycles after the numberer started the capture, while
    captures last 16 cycles, so the report comes before, with and after the starts of the next
    two captures. A lone drop, two drops in a row and a drop next to captures the numberer drops
    for want of a context each count in the record that follows them in capture order."""
    bench = ControlBench(dut, seed=404, period=8)
    await bench.start()
    bench.accumulator.correlate = 8
    drops = {2, 5, 6, 9, 13, 20, 21}
    drop_at_accumulator(bench, drops)

    def stimulus_reached(where, latency, starts):
        chosen = {index for index in drops if index < len(starts)}
        assert len(chosen) >= 5 and {instance_of(starts, tag, cycle) for cycle, tag in bench.accumulator.dropped} \
            == chosen, f"{where}: stimulus problem, accumulator drops {bench.accumulator.dropped}"
        if latency % 2:
            assert None in [tag for _, tag in bench.resampler.decisions], (
                f"{where}: stimulus problem, the numberer dropped nothing while the readout stalled")

    for latency in range(2, 45, 3):
        await accumulator_latency_run(bench, latency, 26, stimulus_reached, stall=(8, 18) if latency % 2 else None)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def live_drop_after_accumulator_drop(dut):
    """A scrambled capture's result-bank drop reaches control after the accumulator has dropped the
    periodic capture that follows it, before or after the start of the capture after that one. The
    two drops count together in the record of that next capture."""
    bench = ControlBench(dut, seed=405, period=8)
    await bench.start()
    for delay in (4, 5, 9, 16, 17, 18, 24, 40):
        where = f"live drop {delay} cycles after the scrambled capture's end"
        await bench.wait_ready()
        await bench.write("SCR_CONTROL", 1 | 1 << 8)
        await bench.configure(n=31, k=1, periods=2, stride=0x10000)
        await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 4)
        bench.resampler.plan = lambda index: (spec.SCRAMBLED, 128 * index) if index % 2 else (spec.PERIODIC, 0)
        ledger = DropLedger(bench)
        scrambled = 3

        def hook(cycle, out, inputs):
            if inputs.start is not None and len(bench.resampler.starts) == scrambled + 1:
                bench.accumulator.live_drops.add(inputs.start[0])
            if inputs.end is not None and len(bench.resampler.starts) == scrambled + 2:
                bench.accumulator.drop_next = 1
                bench.resampler.forced[cycle + delay] = {"live_dropped": inputs.end[0]}
        bench.hooks.append(hook)
        await bench.write("RUN_CONTROL", spec.CONTINUOUS)
        await bench.ctrl(spec.START)
        await bench.until(lambda: len(bench.resampler.starts) >= 9, 3000, "nine captures")
        await bench.ctrl(spec.STOP)
        await wait_idle(bench, IDLE_LIMIT)
        await wait_released(bench, RELEASE_LIMIT)
        starts = bench.resampler.starts
        assert [instance_of(starts, tag, cycle) for cycle, tag in bench.accumulator.dropped] == [scrambled + 1], (
            f"{where}: stimulus problem, accumulator drops {bench.accumulator.dropped}")
        records, _, _ = ledger.expected()
        assert records[scrambled + 2] == 2, f"{where}: expectation {records}"
        ledger.check(where)
        assert await bench.read("CAPTURES_DROPPED") == 2
        bench.hooks.remove(ledger.hook)
        bench.hooks.remove(hook)
        bench.resampler.plan = lambda index: (spec.PERIODIC, 0)
        await bench.reset()


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def accumulator_drop_meets_next_start(dut):
    """The accumulator reports the drop of the newest capture from four cycles before to four
    cycles after the start of the next one, a cycle further in each run, so that in one run the
    drop and that start reach control in the same cycle. The next capture's record counts the drop
    whichever comes first."""
    bench = ControlBench(dut, seed=406, period=8)
    await bench.start()
    bench.accumulator.correlate = 8
    drops = {2, 5, 6, 10, 13}
    drop_at_accumulator(bench, drops)
    capture_cycles = 2 * bench.resampler.period
    offsets = set()

    def note_offsets(where, latency, starts):
        for cycle, tag in bench.accumulator.dropped:
            index = instance_of(starts, tag, cycle)
            if index + 1 < len(starts):
                offsets.add(cycle - starts[index + 1][0])

    for latency in range(capture_cycles - 4, capture_cycles + 5):
        await accumulator_latency_run(bench, latency, 18, note_offsets)
    assert set(range(-3, 4)) <= offsets, (
        f"stimulus problem: drops came only at {sorted(offsets)} cycles from the next start")


async def drops_behind_abort(bench, latency, acc_drops, aborted, live=None):
    """A continuous run with the accumulator `latency` cycles behind the numberer, dropping the
    captures `acc_drops`, and ABORT written once capture `aborted` has started, then a run of three
    captures. With `live`, the live correlator drops that scrambled capture a cycle before the
    accumulator reports the drop of the capture after it. Both records' counts and
    CAPTURES_DROPPED are checked against the ledger. Returns the count the next run's first record
    must carry and the cycle of the last drop's hand at the aborted capture's context, counted from
    the abort report."""
    where = f"accumulator {latency} cycles behind the numberer"
    accumulator = bench.accumulator
    resampler = bench.resampler
    await bench.wait_ready()
    accumulator.latency = latency
    ledger = DropLedger(bench)
    if live is not None:
        await bench.write("SCR_CONTROL", 1 | 2 << 8)
        await bench.configure(n=31, k=1, periods=2, stride=0x10000)
        await bench.cycles(spec.SCRAMBLE_HOLD_CYCLES + 4)
        resampler.plan = lambda index: (spec.SCRAMBLED, 128 * index) if index % 3 == 2 else (spec.PERIODIC, 0)
    else:
        await bench.configure(n=15, k=1, periods=2)
    dropped_before = await bench.read("CAPTURES_DROPPED")

    def hook(cycle, out, inputs):
        if live is None or inputs.start is None:
            return
        if len(resampler.starts) == live + 1:
            accumulator.live_drops.add(inputs.start[0])
        elif len(resampler.starts) == live + 2:
            resampler.forced[cycle + latency - 1] = {"live_dropped": resampler.starts[live][1]}
    bench.hooks.append(hook)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(resampler.starts) > aborted, 2000, f"{where}: start of capture {aborted}")
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench, IDLE_LIMIT)
    await wait_released(bench, RELEASE_LIMIT)
    first = len(resampler.starts)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(resampler.starts) >= first + 3, 2000, f"{where}: three captures")
    await bench.ctrl(spec.STOP)
    await wait_idle(bench, IDLE_LIMIT)
    await wait_released(bench, RELEASE_LIMIT)

    starts = resampler.starts
    seen = [instance_of(starts, tag, cycle) for cycle, tag in accumulator.dropped]
    assert seen == sorted(acc_drops), f"{where}: stimulus problem, accumulator drops {seen}"
    seen = [instance_of(starts, tag, cycle) for cycle, tag in ledger.live_dropped]
    assert seen == ([] if live is None else [live]), f"{where}: stimulus problem, live drops {seen}"
    assert aborted_indices(bench) == {aborted} and len(resampler.aborted) == 1, (
        f"{where}: stimulus problem, aborts {resampler.aborted}")
    records, _, _ = ledger.expected()
    counted = ledger.check(where)
    total = await bench.read("CAPTURES_DROPPED") - dropped_before
    assert total == counted, f"{where}: CAPTURES_DROPPED rose by {total}, the records and the rest {counted}"
    arrival = accumulator.dropped[-1][0] + 2 - resampler.aborted[0][0]
    bench.hooks.remove(ledger.hook)
    bench.hooks.remove(hook)
    resampler.plan = lambda index: (spec.PERIODIC, 0)
    await bench.reset()
    return records[first], arrival


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def accumulator_drop_behind_abort(dut):
    """The accumulator drops two captures in a row, and ABORT ends the capture after them. The
    second drop, carrying the first, reaches the aborted capture's context before, in and after
    the cycle of the abort report. That capture gives no record, so the next run's first record
    counts both drops."""
    bench = ControlBench(dut, seed=407, period=8)
    await bench.start()
    bench.accumulator.correlate = 8
    drop_at_accumulator(bench, {1, 2})
    arrivals = set()
    for latency in range(16, 26):
        count, arrival = await drops_behind_abort(bench, latency, {1, 2}, 3)
        assert count == 2, f"latency {latency}: expectation {count}"
        arrivals.add(arrival)
    assert {-1, 0, 1} <= arrivals, f"stimulus problem: drops reached the aborted capture at {sorted(arrivals)}"


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def two_drops_behind_abort(dut):
    """The live correlator drops a scrambled capture that carries an earlier accumulator drop, and a
    cycle later the accumulator drops the periodic capture behind it, so both counts reach the
    capture after that together. ABORT ends that capture before, in and after the cycle they arrive,
    and the next run's first record counts all three drops."""
    bench = ControlBench(dut, seed=408, period=8)
    await bench.start()
    bench.accumulator.correlate = 8
    drop_at_accumulator(bench, {1, 3})
    arrivals = set()
    for latency in range(16, 26):
        count, arrival = await drops_behind_abort(bench, latency, {1, 3}, 4, live=2)
        assert count == 3, f"latency {latency}: expectation {count}"
        arrivals.add(arrival)
    assert {-1, 0, 1} <= arrivals, f"stimulus problem: drops reached the aborted capture at {sorted(arrivals)}"
