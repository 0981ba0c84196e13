"""Run boundaries of tbs_control seen by the numberer: the open run, the wait for a run-start beat, and
the lock-lost interrupt across a run-level restart."""

import cocotb

import control_spec as spec
from test_control_sequencer import (accepted_tags, moment_at, moments, run_starts, set_locks, start_bench,
                                    wait_idle, wait_released, wait_run_start, wait_state)


def acquisition_lock_follows_late(bench):
    """Like the acquisition, clear the code lock in the cycle after its enable is low, and like the
    loops, clear their locks at a run start and while the tracking enable is low."""
    enable_low = {"before": False}

    def hook(cycle, out, inputs):
        if enable_low["before"]:
            bench.acquisition_lock = 0
        enable_low["before"] = not out.acq_enable
        if out.run_start or not out.track_enable:
            bench.carrier_lock = bench.code_lock = 0
    bench.hooks.append(hook)


def record_run_open(bench):
    """The run-open output of every cycle, by cycle."""
    levels = {}
    bench.hooks.append(lambda cycle, out, inputs: levels.__setitem__(cycle, out.run_open))
    return levels


async def lock_lost_flag(bench):
    return bool((await bench.read("IRQ_STATUS")) & spec.IRQ["LOCK_LOST"])


def single_pending_cycle(bench, restart):
    """Whether the sequencer went RESTART, PENDING, ACQUIRE in consecutive cycles into this run start."""
    return [moment_at(bench, cycle).state for cycle in (restart - 2, restart - 1, restart)] == [
        spec.RESTART, spec.PENDING, spec.ACQUIRE]


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def run_commit_keeps_lock_lost_clear(dut):
    """A run-level commit in PULL_IN or in RUN restarts the run through RESTART, PENDING and ACQUIRE in
    consecutive cycles. The acquisition enable is low for one cycle only, and the acquisition's lock
    falls a cycle later, with the enable high again. That is no loss, so IRQ_STATUS.LOCK_LOST stays
    clear. A lock that really falls in PULL_IN still sets it."""
    bench = await start_bench(dut, seed=71)
    bench.accumulator.correlate = 10
    acquisition_lock_follows_late(bench)
    await bench.write("BIN_OFFSET", 20)
    await bench.configure(n=31, k=1, periods=2, mode=1, stride=0x10000)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await wait_run_start(bench, 1)

    # Commit in PULL_IN
    await bench.cycles(20)
    set_locks(bench, acquisition=1)
    await wait_state(bench, spec.PULL_IN, 10)
    await bench.cycles(10)
    await bench.write("BIN_OFFSET", 9)
    await bench.ctrl(spec.COMMIT)
    restart = await wait_run_start(bench, 2)
    assert single_pending_cycle(bench, restart), "the restart did not pass PENDING in one cycle"
    await bench.cycles(30)
    assert await bench.state() == spec.ACQUIRE
    assert not await lock_lost_flag(bench), "LOCK_LOST set by a commit in PULL_IN"

    # Commit in RUN, once a capture is open
    set_locks(bench, acquisition=1)
    await wait_state(bench, spec.PULL_IN, 10)
    await bench.cycles(5)
    set_locks(bench, carrier=1, code=1)
    await wait_state(bench, spec.RUN, 10)
    await bench.until(lambda: bench.resampler.capture is not None, 200, "a capture in RUN")
    await bench.write("BIN_OFFSET", 11)
    await bench.ctrl(spec.COMMIT)
    restart = await wait_run_start(bench, 3, limit=1000)
    assert single_pending_cycle(bench, restart), "the restart did not pass PENDING in one cycle"
    await bench.cycles(30)
    assert await bench.state() == spec.ACQUIRE
    assert not await lock_lost_flag(bench), "LOCK_LOST set by a commit in RUN"
    assert len(accepted_tags(bench)) >= 1

    # A real loss in PULL_IN
    set_locks(bench, acquisition=1)
    await wait_state(bench, spec.PULL_IN, 10)
    await bench.cycles(5)
    set_locks(bench, acquisition=0)
    await wait_run_start(bench, 4)
    assert await lock_lost_flag(bench), "no LOCK_LOST for a lock lost in PULL_IN"
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def counted_run_stays_open(dut):
    """A counted run whose captures the accumulator drops lowers capture enable at its count and raises it
    again for each capture given back. The run stays open throughout, so the numberer, which takes
    captures only in an open run armed by its run-start beat, starts the owed captures and the run ends
    with CAPTURE_COUNT of them."""
    bench = await start_bench(dut, seed=72)
    bench.accumulator.correlate = 10
    levels = record_run_open(bench)

    # The accumulator drops the capture that spends the count, so its give-back comes after enable fell
    forced = {"done": False}

    def drop_last(cycle, out, inputs):
        if not forced["done"] and inputs.start is not None and len(bench.resampler.starts) == 4:
            bench.accumulator.drop_next = 1
            forced["done"] = True
    bench.hooks.append(drop_last)
    await bench.configure(n=31, k=1, periods=2)
    await bench.write("RUN_CONTROL", spec.COUNTED)
    await bench.write("CAPTURE_COUNT", 4)
    await bench.ctrl(spec.START)
    await wait_idle(bench, limit=6000)
    await wait_released(bench)
    assert bench.accumulator.dropped, "the stand-in dropped no capture, so the test proves nothing"
    assert len(accepted_tags(bench)) == 4, f"captures {bench.resampler.starts}"
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"]

    start = run_starts(bench)[0].cycle
    end = next(moment.cycle for moment in bench.history if moment.cycle > start and moment.state == spec.IDLE)
    assert all(levels[cycle] for cycle in range(start, end - 1)), "run closed before its end"
    assert not levels[end], "run still open in IDLE"
    enables = [moment.enable for moment in moments(bench, start, end)]
    returns = sum(1 for before, after in zip(enables, enables[1:]) if after and not before)
    assert returns >= 1, "capture enable never rose again inside the run"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def run_waits_for_run_start_beat(dut):
    """STOP right after a shared-reference run start, and STOP in ACQUIRE, end runs whose run-start beats
    are still on their way to the numberer. The run is closed when the beat arrives, so the beat arms
    nothing, and the next run begins only after the beat has been reported. Its first capture then
    starts at its own run-start beat."""
    bench = await start_bench(dut, seed=73)
    bench.resampler.latency = 120
    levels = record_run_open(bench)
    await bench.configure(n=31, k=1, periods=2)
    await bench.write("RUN_CONTROL", spec.SINGLE)

    beats = []
    bench.hooks.append(lambda cycle, out, inputs: beats.append(cycle) if inputs.run_started else None)

    # Shared reference: STOP a few cycles after the run start
    await bench.ctrl(spec.START)
    first = await wait_run_start(bench, 1)
    await bench.ctrl(spec.STOP)
    await wait_idle(bench)
    assert not bench.resampler.decisions, "capture before the run-start beat"
    await bench.ctrl(spec.START)
    second = await wait_run_start(bench, 2, limit=400)
    assert beats and beats[0] == first + bench.resampler.latency + 1, beats
    assert not levels[beats[0] - 1], "run still open when its stopped run's beat arrived"
    assert second > beats[0], f"run began in cycle {second} before the last beat arrived in cycle {beats[0]}"
    await wait_idle(bench)
    await wait_released(bench)
    assert [cycle for cycle, _ in bench.resampler.decisions] == [second + bench.resampler.latency]
    assert len(accepted_tags(bench)) == 1

    # Tracking: STOP in ACQUIRE, then a shared-reference run
    await bench.configure(n=31, k=1, periods=2, mode=1, stride=0x10000)
    await bench.ctrl(spec.START)
    third = await wait_run_start(bench, 3)
    await bench.cycles(5)
    assert moment_at(bench, bench.cycle).state == spec.ACQUIRE
    await bench.ctrl(spec.STOP)
    await wait_idle(bench)
    await bench.configure(n=31, k=1, periods=2, mode=0, stride=0x10000)
    await bench.ctrl(spec.START)
    fourth = await wait_run_start(bench, 4, limit=400)
    assert beats[-1] == third + bench.resampler.latency + 1 and fourth > beats[-1], (beats, fourth)
    await wait_idle(bench)
    await wait_released(bench)
    decisions = [cycle for cycle, _ in bench.resampler.decisions]
    assert decisions[1:] == [fourth + bench.resampler.latency], decisions
    assert len(accepted_tags(bench)) == 2
    assert await bench.read("CAPTURES_STARTED") == 2
    assert await bench.read("RECORDS_PUBLISHED") == 2
