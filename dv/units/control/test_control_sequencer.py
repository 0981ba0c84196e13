"""Capture sequencer, context table and trigger of tbs_control against stand-ins for the chip numberer,
the accumulator and the readout. The context model in control_bench checks every context in every
cycle in which something happened; the tests check the run rules of the specification."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import control_spec as spec
from control_bench import CLOCK_PERIOD_NS, TIME_PER_CYCLE, ControlBench, value


def run_starts(bench, first=0):
    return [moment for moment in bench.history if moment.run_start and moment.cycle >= first]


def accepted_tags(bench, first=0):
    """Captures that took a context and were not dropped by the accumulator, as (cycle, tag)."""
    dropped = list(bench.accumulator.dropped)
    accepted = []
    for cycle, tag in bench.resampler.starts:
        if cycle < first:
            continue
        drop = next((item for item in dropped if item[1] == tag and item[0] >= cycle), None)
        if drop is not None:
            dropped.remove(drop)
        else:
            accepted.append((cycle, tag))
    return accepted


def enable_at(bench, cycle):
    return next(moment.enable for moment in bench.history if moment.cycle == cycle)


async def start_bench(dut, seed, period=8, use_master=True, **kwargs):
    bench = ControlBench(dut, seed=seed, period=period, use_master=use_master)
    await bench.start(**kwargs)
    await bench.wait_ready()
    return bench


async def wait_idle(bench, limit=3000):
    for _ in range(limit // 20):
        if await bench.state() == spec.IDLE:
            return
        await bench.cycles(20)
    raise AssertionError(f"sequencer not IDLE within {limit} cycles")


async def wait_released(bench, limit=2000):
    await bench.until(lambda: not bench.model.allocated, limit, "every context released")
    await bench.cycles(4)


def check_run_start(bench, moment):
    assert moment.enable, f"run start in cycle {moment.cycle} without capture enable"
    before = [m for m in bench.history if m.cycle == moment.cycle - 1]
    assert before and not before[0].enable, f"capture enable already high before run start {moment.cycle}"


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def single_run(dut):
    """A single run starts the chain once, takes one capture and returns to IDLE with RUN_DONE."""
    bench = await start_bench(dut, seed=31)
    await bench.configure(n=31, k=1, periods=2)
    await bench.write("RUN_CONTROL", spec.SINGLE)
    await bench.write("IRQ_ENABLE", spec.IRQ["RUN_DONE"])
    first = bench.cycle
    await bench.ctrl(spec.START)
    await wait_idle(bench)
    await wait_released(bench)
    starts = run_starts(bench, first)
    assert len(starts) == 1, f"{len(starts)} run starts for one START"
    check_run_start(bench, starts[0])
    assert len(bench.resampler.starts) == 1, f"captures {bench.resampler.starts}"
    start_cycle, tag = bench.resampler.starts[0]
    assert not enable_at(bench, start_cycle + 1), "capture enable still high after the single capture started"
    assert [t for _, t in bench.resampler.ends] == [tag]
    assert [t for _, t in bench.readout.released] == [tag]
    irq_status = await bench.read("IRQ_STATUS")
    assert irq_status & spec.IRQ["RUN_DONE"] and bench.trace[-1][1].irq == 1
    assert not irq_status & spec.IRQ["DROP"]
    assert await bench.read("CAPTURES_STARTED") == 1
    assert await bench.read("CAPTURES_DROPPED") == 0
    assert await bench.read("RECORDS_PUBLISHED") == 1
    assert not (await bench.status()) & spec.READOUT_BUSY


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def counted_run_with_drops(dut):
    """A counted run delivers CAPTURE_COUNT captures; captures the accumulator drops are retaken and counted."""
    bench = await start_bench(dut, seed=32)
    bench.accumulator.correlate = 40
    await bench.configure(n=31, k=1, periods=2)
    await bench.write("RUN_CONTROL", spec.COUNTED)
    await bench.write("CAPTURE_COUNT", 6)
    await bench.ctrl(spec.START)
    await wait_idle(bench)
    await wait_released(bench)
    drops = len(bench.accumulator.dropped)
    accepted = accepted_tags(bench)
    assert drops > 0, "the stand-in dropped no capture, so the test proves nothing"
    assert len(accepted) == 6, f"{len(accepted)} captures delivered, {drops} dropped"
    assert len(run_starts(bench)) == 1
    assert await bench.read("CAPTURES_STARTED") == len(bench.resampler.starts)
    assert await bench.read("CAPTURES_DROPPED") == drops == bench.model.dropped
    assert await bench.read("RECORDS_PUBLISHED") == 6
    irq_status = await bench.read("IRQ_STATUS")
    assert irq_status & spec.IRQ["DROP"] and irq_status & spec.IRQ["RUN_DONE"]


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def continuous_then_stop(dut):
    """STOP lets the capture in progress complete and starts no other."""
    bench = await start_bench(dut, seed=33)
    bench.resampler.event_rate = 0.1
    await bench.configure(n=31, k=1, periods=3)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(bench.resampler.starts) >= 5, 1000, "five captures")
    await bench.cycles(bench.rng.randrange(1, 20))
    await bench.ctrl(spec.STOP)
    await wait_idle(bench)
    await wait_released(bench)
    enable_low = next(m.cycle for m in reversed(bench.history) if m.enable) + 1
    late = [cycle for cycle, _ in bench.resampler.starts if cycle >= enable_low]
    assert not late, f"captures started after STOP: {late}"
    last_cycle, last_tag = bench.resampler.starts[-1]
    ends = [(cycle, tag) for cycle, tag in bench.resampler.ends if tag == last_tag and cycle > last_cycle]
    assert ends, "the capture running at STOP did not complete"
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"]
    assert len(bench.readout.released) == len(bench.resampler.starts)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def abort_run(dut):
    """ABORT goes to the numberer at once, and the accumulator abort and the freed context follow the
    tag the numberer reports. Correlating captures finish, and the sequencer returns to IDLE."""
    bench = await start_bench(dut, seed=34)
    bench.accumulator.correlate = 30
    bench.resampler.event_rate = 0.2
    await bench.configure(n=31, k=1, periods=3)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(bench.resampler.starts) >= 3 and bench.accumulator.correlating()
                      and bench.resampler.capture is not None, 1000, "a capture running beside a correlating one")
    correlating = [b["tag"] for b in bench.accumulator.buffers if b["state"] == "corr"]
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)
    abort_moments = [m for m in bench.history if m.abort]
    assert len(abort_moments) == 1, f"{len(abort_moments)} abort cycles"
    moment = abort_moments[0]
    running_tag = [tag for cycle, tag in bench.resampler.decisions if cycle < moment.cycle][-1]
    ended_before = any(tag == running_tag and cycle < moment.cycle for cycle, tag in bench.resampler.ends)
    assert not ended_before, "stimulus problem: the capture ended before the abort"
    assert [tag for _, tag in bench.resampler.aborted] == [running_tag]
    report_cycle = bench.resampler.aborted[0][0]
    marks = [(m.cycle, m.acc_abort_tag) for m in bench.history if m.acc_abort]
    assert marks == [(report_cycle + 1, running_tag)], (
        f"accumulator aborts {marks}, numberer reported {running_tag} in cycle {report_cycle}")
    assert not any(tag == running_tag and cycle >= moment.cycle for cycle, tag in bench.resampler.ends)
    assert not enable_at(bench, moment.cycle), "capture enable high in the abort cycle"
    await wait_released(bench)
    released = [tag for cycle, tag in bench.readout.released if cycle > moment.cycle]
    for tag in correlating:
        assert tag in released, f"correlating capture {tag} lost by ABORT"
    assert not any(tag == running_tag and cycle > moment.cycle for cycle, tag in bench.accumulator.correlated)
    assert not (await bench.status()) & spec.READOUT_BUSY

    # ABORT while a start waits for a clean buffer: no capture, so no accumulator mark
    bench.accumulator.held_clean = True
    mark = len(bench.history)
    await bench.write("RUN_CONTROL", spec.SINGLE)
    await bench.ctrl(spec.START)
    await bench.cycles(10)
    assert await bench.state() == spec.PENDING
    await bench.write("IRQ_STATUS", spec.IRQ["RUN_DONE"])
    await bench.ctrl(spec.ABORT)
    await bench.cycles(4)
    assert await bench.state() == spec.IDLE
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"], "no RUN_DONE for ABORT in PENDING"
    assert not any(m.acc_abort for m in bench.history[mark:])
    assert not run_starts(bench, bench.history[mark].cycle)

    # STOP in PENDING ends the run too, with RUN_DONE
    await bench.ctrl(spec.START)
    await bench.cycles(10)
    assert await bench.state() == spec.PENDING
    await bench.write("IRQ_STATUS", spec.IRQ["RUN_DONE"])
    await bench.ctrl(spec.STOP)
    await bench.cycles(4)
    assert await bench.state() == spec.IDLE
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"], "no RUN_DONE for STOP in PENDING"
    assert not run_starts(bench, bench.history[mark].cycle)
    bench.accumulator.held_clean = None


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def restart_on_commit(dut):
    """A committed run-level change restarts the run after the current capture and the back end finish,
    and only then changes the run configuration. A capture-level change applies at the next start."""
    bench = await start_bench(dut, seed=35)
    bench.accumulator.correlate = 25
    run_n = []
    bench.hooks.append(lambda cycle, out, inputs: run_n.append(
        (cycle, spec.RUN_CFG.field(value(dut.control_run_cfg), "code_length"))))
    await bench.configure(n=31, k=1, periods=2, stride=0x10000)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(bench.resampler.starts) >= 3, 1000, "three captures")

    # N is run-level
    await bench.write("CODE_LENGTH", 63)
    commit_cycle = bench.cycle
    await bench.ctrl(spec.COMMIT)
    assert await bench.state() == spec.RESTART
    await bench.until(lambda: len(run_starts(bench)) == 2, 1000, "restart")
    restart = run_starts(bench)[1]
    check_run_start(bench, restart)
    before = [(c, t) for c, t in bench.resampler.starts if commit_cycle <= c < restart.cycle]
    assert len(before) <= 1, f"captures started during RESTART: {before}"
    last_start, last_tag = [(c, t) for c, t in bench.resampler.starts if c < restart.cycle][-1]
    end = [c for c, t in bench.resampler.ends if t == last_tag and c > last_start]
    assert end and end[0] < restart.cycle, "the capture running at the commit did not complete first"
    quiet = [m for m in bench.history if end[0] < m.cycle < restart.cycle and not m.correlating]
    assert quiet, "run restarted while the accumulator was correlating"
    first_run = run_starts(bench)[0].cycle
    assert all(n == 31 for c, n in run_n if first_run <= c < restart.cycle), "run N changed before the restart"
    assert all(n == 63 for c, n in run_n if c >= restart.cycle), "run N not changed at the restart"
    await bench.until(lambda: any(c > restart.cycle for c, _ in bench.resampler.starts), 200, "capture after restart")
    await bench.cycles(2)
    cycle, tag = [(c, t) for c, t in bench.resampler.starts if c > restart.cycle][0]
    assert bench.trace[-1][1].ctx_cfg[tag]["code_length"] == 63

    # P is capture-level
    await bench.write("PERIODS", 3)
    await bench.ctrl(spec.COMMIT)
    commit_done = bench.cycle
    assert await bench.state() == spec.RUN
    await bench.until(lambda: len([c for c, _ in bench.resampler.ends if c > commit_done + 60]) >= 2, 1000,
                      "captures with the new P")
    late_ends = [item for item in bench.resampler.ends if item[0] > commit_done + 60]
    assert len(run_starts(bench)) == 2, "capture-level commit restarted the run"
    assert bench.resampler.capture is None or bench.resampler.capture["periods"] == 3
    for cycle, tag in bench.resampler.starts:
        if cycle > commit_done + 4:
            assert bench.trace[-1][1].ctx_cfg[tag]["periods"] == 3 or tag not in bench.model.allocated

    # Mode to tracking: the restart enters ACQUIRE and waits there
    await bench.write("MODE", 1)
    await bench.ctrl(spec.COMMIT)
    await bench.until(lambda: len(run_starts(bench)) == 3, 1000, "restart into tracking")
    acquire = run_starts(bench)[2]
    assert not acquire.enable, "capture enable in a tracking run start"
    await bench.cycles(100)
    assert await bench.state() == spec.ACQUIRE
    assert not any(c > acquire.cycle for c, _ in bench.resampler.starts), "capture started without lock"

    # And back to shared reference
    await bench.write("MODE", 0)
    await bench.ctrl(spec.COMMIT)
    await bench.until(lambda: len(run_starts(bench)) == 4, 1000, "restart into shared reference")
    check_run_start(bench, run_starts(bench)[3])
    await bench.until(lambda: any(c > run_starts(bench)[3].cycle for c, _ in bench.resampler.starts), 200,
                      "capture after the second restart")
    assert await bench.state() == spec.RUN
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def start_held_pending(dut):
    """A START waits in CLEAR and in PENDING until the block can take its capture, and is then delivered."""
    bench = ControlBench(dut, seed=36)
    await bench.start(clear_cycles=400)
    await bench.configure(n=31, k=1, periods=2)
    await bench.write("RUN_CONTROL", spec.SINGLE)
    assert not bench.accumulator.ready(bench.cycle), "configuration took longer than the clear"
    await bench.ctrl(spec.START)
    assert await bench.state() == spec.CLEAR
    await bench.wait_ready()
    await wait_idle(bench)
    assert len(run_starts(bench)) == 1 and run_starts(bench)[0].cycle > 400
    assert len(accepted_tags(bench)) == 1

    # No clean buffer: PENDING, then delivered
    bench.accumulator.held_clean = True
    mark = bench.cycle
    await bench.ctrl(spec.START)
    await bench.cycles(200)
    assert await bench.state() == spec.PENDING
    assert not run_starts(bench, mark), "run started with no clean buffer"
    bench.accumulator.held_clean = None
    released = bench.cycle
    await bench.until(lambda: run_starts(bench, mark), 10, "run start once a buffer is clean")
    assert run_starts(bench, mark)[0].cycle <= released + 3
    await wait_idle(bench)
    assert len(accepted_tags(bench, mark)) == 1
    assert not bench.accumulator.dropped


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def single_after_abort(dut):
    """A single capture started just after an ABORT is neither dropped nor lost, although the aborted
    capture reaches the accumulator only later and holds a buffer for a while. A single capture that
    the accumulator drops anyway is retaken."""
    bench = ControlBench(dut, seed=37)
    await bench.start()
    for gap in (0, 2, 5, 12):
        await bench.wait_ready()
        bench.accumulator.latency = 10
        bench.accumulator.abort_latency = 12
        bench.accumulator.correlate = 70
        await bench.configure(n=31, k=1, periods=2)
        await bench.write("RUN_CONTROL", spec.CONTINUOUS)
        await bench.ctrl(spec.START)
        await bench.write("RUN_CONTROL", spec.SINGLE)
        await bench.until(lambda: len(bench.resampler.starts) >= 2, 400, "second capture")
        await bench.ctrl(spec.ABORT)
        mark = bench.cycle
        await bench.cycles(gap)
        await bench.ctrl(spec.START)
        await wait_idle(bench)
        await wait_released(bench)
        accepted = accepted_tags(bench, mark)
        dropped = [item for item in bench.accumulator.dropped if item[0] > mark]
        assert len(accepted) == 1, f"gap {gap}: {len(accepted)} captures delivered after the abort"
        assert not dropped, f"gap {gap}: captures dropped after the abort {dropped}"
        await bench.reset()

    # The accumulator drops the only capture of a single run: the run takes another
    await bench.wait_ready()
    await bench.configure(n=31, k=1, periods=2)
    await bench.write("RUN_CONTROL", spec.SINGLE)
    bench.accumulator.drop_next = 1
    await bench.ctrl(spec.START)
    await wait_idle(bench)
    await wait_released(bench)
    assert len(bench.accumulator.dropped) == 1, bench.accumulator.dropped
    assert len(accepted_tags(bench)) == 1, "dropped single capture was not retaken"
    assert len(run_starts(bench)) == 1
    assert await bench.read("CAPTURES_DROPPED") == 1
    assert await bench.read("CAPTURES_STARTED") == 2


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def context_events(dut):
    """Slip, gap, clip and end events land in the right context, and the counters follow them."""
    bench = await start_bench(dut, seed=40)
    bench.accumulator.correlate = 10
    bench.resampler.event_rate = 0.3
    await bench.configure(n=31, k=1, periods=3)
    await bench.write("RUN_CONTROL", spec.COUNTED)
    await bench.write("CAPTURE_COUNT", 12)
    await bench.ctrl(spec.START)
    await wait_idle(bench)
    await wait_released(bench)
    # A slip outside any capture still counts in the totals
    bench.resampler.forced[bench.cycle + 2] = {"slip": (5, 77, 300)}
    await bench.cycles(4)
    model = bench.model
    assert model.slip_total > 10, "too few slips to test"
    assert await bench.read("CAPTURES_STARTED") == model.started == 12
    assert await bench.read("CAPTURES_DROPPED") == model.dropped
    assert await bench.read("SLIP_TOTAL") == model.slip_total
    assert await bench.read("SLIP_LAST") == model.slip_last == (77 << 10) | 300
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["SLIP"]


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def eight_contexts(dut):
    """With the readout stalled all eight contexts fill, the next captures are dropped and counted, and
    the first record after carries the drop count. RING_INIT is refused while a record is in flight."""
    bench = await start_bench(dut, seed=41)
    bench.accumulator.correlate = 3
    bench.readout.stalled = True
    await bench.configure(n=31, k=1, periods=1)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.write("RING_BASE_LO", 0x12345670)
    await bench.write("RING_BASE_HI", 0xAB)
    await bench.write("RING_COUNT", 9)
    await bench.write("RING_CONSUMER", 4)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(bench.resampler.drops) >= 4, 1000, "numberer drops")
    assert len(bench.model.allocated) == 8
    assert not bench.trace[-1][1].tag_valid
    status = await bench.status()
    assert status & spec.READOUT_BUSY
    pulses = []
    bench.hooks.append(lambda cycle, out, inputs: pulses.append(cycle) if out.ring_init else None)
    await bench.write("CTRL", spec.RING_INIT, expect=spec.SLVERR)
    await bench.cycles(2)
    assert not pulses, "refused RING_INIT reached the readout"
    drops = len(bench.resampler.drops)
    bench.readout.stalled = False
    await bench.until(lambda: any(c > bench.resampler.drops[-1] for c, _ in bench.resampler.starts), 400,
                      "a capture after the drops")
    cycle, tag = [(c, t) for c, t in bench.resampler.starts if c > bench.resampler.drops[-1]][0]
    await bench.cycles(2)
    assert bench.trace[-1][1].ctx_status[tag]["dropped_before"] == len(
        [c for c in bench.resampler.drops if c < cycle])
    await bench.ctrl(spec.STOP)
    await wait_idle(bench)
    await wait_released(bench)
    assert await bench.read("CAPTURES_DROPPED") == len(bench.resampler.drops) >= drops
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["DROP"]

    # Ring registers take effect at RING_INIT
    ring = bench.trace[-1][1].ring
    assert ring["base"] == 0 and ring["count"] == 0 and ring["consumer"] == 4
    await bench.write("RING_STRIDE", 0x1230)
    bench.readout_flags["fatal"] = 1
    await bench.cycles(1)
    bench.readout_flags["fatal"] = 0
    assert (await bench.status()) & spec.RING_HALTED
    await bench.ctrl(spec.RING_INIT)
    await bench.cycles(2)
    assert len(pulses) == 1, f"ring init pulses {pulses}"
    ring = bench.trace[-1][1].ring
    assert ring == {"base": 0xAB << 32 | 0x12345670, "stride": 0x1230, "count": 9, "consumer": 0}, ring
    assert await bench.read("RING_CONSUMER") == 0
    assert not (await bench.status()) & spec.RING_HALTED
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["FATAL"]


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def run_ends_from_every_state(dut):
    """STOP and ABORT end a run from ACQUIRE, STOPPING and RESTART, with RUN_DONE, and an ABORT marks
    the running capture only when there is one."""
    bench = await start_bench(dut, seed=44)
    bench.accumulator.correlate = 60
    await bench.configure(n=31, k=1, periods=3, stride=0x10000)

    async def check_end(command, mark, running_tag=None):
        await bench.cycles(3)
        assert await bench.state() == spec.IDLE, f"not IDLE after {command:#x}"
        assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"]
        await bench.write("IRQ_STATUS", spec.IRQ["RUN_DONE"])
        aborts = [m for m in bench.history[mark:] if m.abort]
        marks = [m for m in bench.history[mark:] if m.acc_abort]
        assert len(aborts) == int(command == spec.ABORT)
        if running_tag is None:
            assert not marks
        else:
            assert len(marks) == 1 and marks[0].acc_abort_tag == running_tag

    # Tracking mode waits in ACQUIRE
    await bench.write("MODE", 1)
    await bench.ctrl(spec.COMMIT)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    for command in (spec.STOP, spec.ABORT):
        count = len(run_starts(bench))
        await bench.ctrl(spec.START)
        await bench.until(lambda: len(run_starts(bench)) > count, 200, "tracking run start")
        await bench.cycles(5)
        assert await bench.state() == spec.ACQUIRE
        mark = len(bench.history)
        await bench.ctrl(command)
        await check_end(command, mark)
    await bench.write("MODE", 0)
    await bench.ctrl(spec.COMMIT)
    await bench.cycles(40)

    # ABORT in STOPPING
    count = len(bench.resampler.starts)
    await bench.ctrl(spec.START)
    await bench.until(lambda: len(bench.resampler.starts) > count, 200, "capture")
    await bench.ctrl(spec.STOP)
    assert await bench.state() == spec.STOPPING
    running_tag = bench.resampler.capture["tag"]
    mark = len(bench.history)
    await bench.ctrl(spec.ABORT)
    await check_end(spec.ABORT, mark, running_tag)
    await wait_released(bench)

    # STOP and ABORT in RESTART
    for command, length in ((spec.STOP, 63), (spec.ABORT, 31)):
        count = len(bench.resampler.starts)
        await bench.ctrl(spec.START)
        await bench.until(lambda: len(bench.resampler.starts) > count, 200, "capture")
        await bench.write("CODE_LENGTH", length)
        await bench.ctrl(spec.COMMIT)
        assert await bench.state() == spec.RESTART
        running_tag = bench.resampler.capture["tag"]
        mark = len(bench.history)
        starts_before = len(run_starts(bench))
        await bench.ctrl(command)
        if command == spec.STOP:
            assert await bench.state() == spec.STOPPING
            await wait_idle(bench)
            await check_end(command, mark)
            assert any(t == running_tag for _, t in bench.resampler.ends[-1:]), "capture did not complete"
        else:
            await check_end(command, mark, running_tag)
        assert len(run_starts(bench)) == starts_before, "run restarted after it was ended"
        await wait_released(bench)
    await bench.cycles(40)
    assert bench.trace[-1][1].run_cfg["code_length"] == 31


def preset_status(bench, dut, tag, **fields):
    """Load fields of one context's status in the DUT and in the model alike, to reach saturation
    without millions of events."""
    word = value(dut.u_contexts.status_q)
    width = spec.CAPTURE_STATUS.width
    status = spec.CAPTURE_STATUS.unpack((word >> (tag * width)) & ((1 << width) - 1))
    status.update(fields)
    word &= ~(((1 << width) - 1) << (tag * width))
    word |= spec.CAPTURE_STATUS.pack(**status) << (tag * width)
    dut.u_contexts.status_q.value = word
    bench.model.allocated[tag].update(fields)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def context_saturation(dut):
    """Slip, clip and drop counts saturate, and events in the cycle of a capture start land in the new
    context."""
    bench = await start_bench(dut, seed=45)
    bench.accumulator.correlate = 3
    await bench.configure(n=31, k=1, periods=4)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: bench.resampler.capture is not None and bench.resampler.capture["done"] == 0
                      and bench.resampler.capture["report"] < bench.cycle, 300, "a reported capture")
    await FallingEdge(dut.clk)
    await bench.cycle_event.wait()
    tag = bench.resampler.capture["tag"]
    preset_status(bench, dut, tag, clip_count=(1 << 32) - 40, slip_count=(1 << 16) - 3)
    first = bench.cycle + 1
    for offset in range(6):
        bench.resampler.forced[first + offset] = {"clip": (tag, 31), "slip": (tag, 0, 2 * offset)}
    await bench.cycles(8)
    status = bench.trace[-1][1].ctx_status[tag]
    assert status["clip_count"] == (1 << 32) - 1 and status["slip_count"] == (1 << 16) - 1, status

    # Drop count since the last record saturates at 16 bits
    bench.readout.stalled = True
    await bench.until(lambda: len(bench.model.allocated) == 8, 600, "all contexts in use")
    await FallingEdge(dut.clk)
    await bench.cycle_event.wait()
    dut.u_contexts.dropped_since_q.value = (1 << 16) - 3
    bench.model.dropped_since = (1 << 16) - 3
    await bench.until(lambda: len(bench.resampler.drops) >= 6, 600, "numberer drops")
    bench.readout.stalled = False
    last_drop = bench.resampler.drops[-1]
    await bench.until(lambda: any(c > last_drop for c, _ in bench.resampler.starts), 400, "capture after drops")
    cycle, tag = [(c, t) for c, t in bench.resampler.starts if c > last_drop][0]
    await bench.cycles(2)
    assert bench.trace[-1][1].ctx_status[tag]["dropped_before"] == (1 << 16) - 1
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)
    await wait_released(bench)

    # Events in the cycle of a start belong to the new capture
    bench.resampler.auto = False
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    await bench.until(lambda: bench.trace[-1][1].enable, 200, "capture enable")
    start_cycle = bench.cycle + 3
    bench.resampler.forced[start_cycle] = {
        "start": lambda out: (out.tag, 0x123456789),
        "clip": lambda out: (out.tag, 21),
        "slip": lambda out: (out.tag, 0, 4),
        "gap": lambda out: out.tag,
    }
    await bench.cycles(5)
    tag = [t for c, t in bench.resampler.starts if c == start_cycle][0]
    status = bench.trace[-1][1].ctx_status[tag]
    assert (status["clip_count"], status["slip_count"], status["sample_gap"]) == (21, 1, 1), status
    bench.resampler.forced[bench.cycle + 2] = {"end": (tag, 1)}
    await bench.cycles(4)
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)
    await wait_released(bench)


async def pulse_trigger(bench, dut, rng):
    """Raise the trigger pin at a random point of a cycle; returns the cycle in which it rose."""
    await RisingEdge(dut.clk)
    fraction = rng.choice([rng.uniform(0.05, 0.45), rng.uniform(0.55, 0.95)])
    await Timer(round(CLOCK_PERIOD_NS * fraction * 1000), unit="ps")
    cycle = bench.cycle + 1 if value(dut.clk) else bench.cycle
    dut.trigger_in.value = 1
    await bench.cycles(rng.randrange(3, 8))
    dut.trigger_in.value = 0
    await bench.cycles(4)
    return cycle


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def trigger(dut):
    """An armed trigger starts a run from IDLE and disarms; any other edge is only timestamped.
    TRIGGER_TIME is the time of the cycle in which the edge reached the pin."""
    bench = await start_bench(dut, seed=42)
    rng = random.Random(42)
    await bench.configure(n=31, k=1, periods=4)
    await bench.write("RUN_CONTROL", spec.SINGLE)

    async def trigger_time():
        low = await bench.read("TRIGGER_TIME_LO")
        high = await bench.read("TRIGGER_TIME_HI")
        return high << 32 | low

    # Not armed: timestamp only
    edge = await pulse_trigger(bench, dut, rng)
    assert await trigger_time() == TIME_PER_CYCLE * edge
    assert not run_starts(bench)
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["TRIGGER"]
    await bench.write("IRQ_STATUS", spec.IRQ["TRIGGER"])

    # Armed in IDLE: starts a run
    await bench.ctrl(spec.ARM)
    assert (await bench.status()) & spec.ARMED
    edge = await pulse_trigger(bench, dut, rng)
    assert await trigger_time() == TIME_PER_CYCLE * edge
    assert len(run_starts(bench)) == 1, "armed trigger did not start a run"
    assert run_starts(bench)[0].cycle <= edge + 8
    status = await bench.status()
    assert not status & spec.ARMED, "trigger did not disarm"
    assert spec.state_of(status) == spec.RUN

    # Armed while the run is busy: timestamped, otherwise ignored
    await bench.ctrl(spec.ARM)
    edge = await pulse_trigger(bench, dut, rng)
    assert await trigger_time() == TIME_PER_CYCLE * edge
    assert len(run_starts(bench)) == 1, "trigger acted while not IDLE"
    assert (await bench.status()) & spec.ARMED
    await wait_idle(bench)

    # Still armed in IDLE: starts the next run; DISARM then stops that
    edge = await pulse_trigger(bench, dut, rng)
    assert len(run_starts(bench)) == 2
    await wait_idle(bench)
    await bench.ctrl(spec.ARM)
    await bench.ctrl(spec.DISARM)
    edge = await pulse_trigger(bench, dut, rng)
    assert await trigger_time() == TIME_PER_CYCLE * edge
    assert len(run_starts(bench)) == 2
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["TRIGGER"]
    for _ in range(6):
        edge = await pulse_trigger(bench, dut, rng)
        assert await trigger_time() == TIME_PER_CYCLE * edge


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def random_commands(dut):
    """Random START, STOP, ABORT, commits, stalls and drops, with the context model and the bound
    assertions checking throughout. Every run ends and every context is released."""
    bench = await start_bench(dut, seed=43)
    rng = random.Random(43)
    bench.resampler.event_rate = 0.15
    await bench.configure(n=31, k=1, periods=2, stride=0x10000)
    for step in range(120):
        action = rng.random()
        if action < 0.35:
            await bench.write("RUN_CONTROL", rng.choice([0, 1, 2, 3]))
            await bench.write("CAPTURE_COUNT", rng.randrange(0, 5))
            await bench.ctrl(spec.START)
        elif action < 0.4:
            await bench.ctrl(spec.STOP)
        elif action < 0.45:
            await bench.ctrl(spec.ABORT)
        elif action < 0.6:
            await bench.write("PERIODS", rng.randrange(1, 4))
            await bench.ctrl(spec.COMMIT)
        elif action < 0.68:
            await bench.write("CODE_LENGTH", rng.choice([31, 63]))
            await bench.ctrl(spec.COMMIT)
        elif action < 0.78:
            bench.readout.stalled = not bench.readout.stalled
        elif action < 0.86:
            bench.accumulator.correlate = rng.choice([5, 20, 60])
        else:
            bench.accumulator.held_clean = None if bench.accumulator.held_clean else True
        await bench.cycles(rng.randrange(1, 60))
    bench.readout.stalled = False
    bench.accumulator.held_clean = None
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)
    await wait_released(bench)
    await bench.cycles(40)
    model = bench.model
    assert model.started > 20, f"only {model.started} captures in the random run"
    assert await bench.read("CAPTURES_STARTED") == model.started
    assert await bench.read("CAPTURES_DROPPED") == model.dropped
    assert await bench.read("SLIP_TOTAL") == model.slip_total
    assert await bench.read("RECORDS_PUBLISHED") == model.published
    assert not (await bench.status()) & spec.READOUT_BUSY
    assert bench.trace[-1][1].tag_valid


def next_decision(bench, earliest):
    """First period boundary of the numberer stand-in at or after cycle `earliest`."""
    boundary = bench.resampler.next_boundary
    while boundary < earliest:
        boundary += bench.resampler.period
    return boundary


async def wait_run_start(bench, count, limit=400):
    await bench.until(lambda: len(run_starts(bench)) >= count, limit, f"run start {count}")
    return run_starts(bench)[count - 1].cycle


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def run_commit_meets_capture(dut):
    """A capture the numberer takes around a COMMIT that changes N keeps the old N together with the
    old capture fields, capture enable falls in the cycle after the COMMIT is served, and the new
    capture fields come in with the new N when the run restarts."""
    bench = await start_bench(dut, seed=51, use_master=False)
    bench.accumulator.correlate = 5
    loaded = []
    bench.hooks.append(lambda cycle, out, inputs: loaded.append((cycle, inputs.start[0], out.capture_cfg))
                       if inputs.start is not None else None)
    formats = {31: spec.RAW}
    await bench.configure(n=31, k=1, periods=1, stride=0x10000)
    await bench.write("NOISE_WINDOW", 31)
    await bench.ctrl(spec.COMMIT)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.ctrl(spec.START)
    lengths = iter([63, 47, 95, 39, 55, 71, 33, 41])
    enabled_after = []
    late = []
    for offset in (-3, -2, -1, 0, 1, 2, 3):
        count = len(run_starts(bench))
        await bench.until(lambda: len([c for c, _ in bench.resampler.starts if c > run_starts(bench)[-1].cycle]) >= 2,
                          400, "captures of the run")
        n = next(lengths)
        formats[n] = (formats[list(formats)[-1]] + 1) % 3
        await bench.write("CODE_LENGTH", n)
        await bench.write("FORMAT", formats[n])
        await bench.write("NOISE_WINDOW", n)
        decision = next_decision(bench, bench.cycle + 4 - offset)
        dispatch = decision + offset
        await bench.write_at("CTRL", spec.COMMIT, dispatch)
        await bench.cycles(2)
        if enable_at(bench, dispatch + 1):
            enabled_after.append(offset)
        restart = await wait_run_start(bench, count + 1)
        late += [cycle for cycle, _ in bench.resampler.decisions if dispatch < cycle < restart]
        if offset >= 0:
            assert any(cycle == decision for cycle, _ in bench.resampler.decisions), (
                f"offset {offset}: stimulus problem, no capture taken in cycle {decision}")
    await bench.cycles(60)
    for cycle, tag, cfg in loaded:
        n = cfg["code_length"]
        assert n in formats and cfg["noise_start"] == n and cfg["format"] == formats[n], (
            f"capture {tag} reported in cycle {cycle} loaded N = {n} with format {cfg['format']} and noise "
            f"start {cfg['noise_start']}")
    assert len(loaded) > 20
    assert not enabled_after, f"capture enable high in the cycle after the COMMIT at offsets {enabled_after}"
    assert not late, f"captures taken after the COMMIT in cycles {late}"
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def counted_run_across_restart(dut):
    """A counted run delivers CAPTURE_COUNT captures although a run-level COMMIT lands while a start is
    still on its way from the numberer, so that start is reported in RESTART."""
    bench = await start_bench(dut, seed=52, use_master=False)
    bench.accumulator.correlate = 5
    await bench.configure(n=31, k=1, periods=1, stride=0x10000)
    await bench.write("RUN_CONTROL", spec.COUNTED)
    await bench.write("CAPTURE_COUNT", 4)
    lengths = iter([63, 31, 63, 31, 63])
    for offset in (-2, -1, 0, 1, 2):
        first = bench.cycle
        count = len(run_starts(bench))
        await bench.write("CODE_LENGTH", next(lengths))
        await bench.write("IRQ_STATUS", spec.IRQ["RUN_DONE"])
        await bench.ctrl(spec.START)
        run_start = await wait_run_start(bench, count + 1)
        decision = run_start + bench.resampler.latency + 2 * bench.resampler.period
        await bench.write_at("CTRL", spec.COMMIT, decision + offset)
        await wait_idle(bench)
        await wait_released(bench)
        assert len(run_starts(bench)) == count + 2, f"offset {offset}: the run did not restart"
        in_restart = [c for c, _ in bench.resampler.starts
                      if c > first and bench.history[c - bench.history[0].cycle].state == spec.RESTART]
        accepted = accepted_tags(bench, first)
        assert len(accepted) == 4, (
            f"offset {offset}: {len(accepted)} captures delivered, starts reported in RESTART {in_restart}")
        assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"]
        if offset == 0:
            assert in_restart, "stimulus problem: no start reported in RESTART"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def stop_meets_first_capture(dut):
    """A STOP served while the numberer takes the first capture of a run lets that capture complete
    before the sequencer is IDLE and raises RUN_DONE."""
    bench = await start_bench(dut, seed=53, use_master=False)
    bench.accumulator.correlate = 5
    await bench.configure(n=31, k=1, periods=2)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await bench.write("IRQ_ENABLE", spec.IRQ["RUN_DONE"])
    irq_high = []
    bench.hooks.append(lambda cycle, out, inputs: irq_high.append(cycle) if out.irq else None)
    taken = 0
    for offset in (-1, 0, 1, 2, 3):
        count = len(run_starts(bench))
        await bench.write("IRQ_STATUS", spec.IRQ["RUN_DONE"])
        await bench.ctrl(spec.START)
        run_start = await wait_run_start(bench, count + 1)
        decision = run_start + bench.resampler.latency
        await bench.write_at("CTRL", spec.STOP, decision + offset)
        await wait_idle(bench)
        idle = next(m.cycle for m in bench.history if m.cycle > decision and m.state == spec.IDLE)
        starts = [(c, t) for c, t in bench.resampler.starts if c > run_start]
        taken += len(starts)
        for cycle, tag in starts:
            assert cycle < idle, f"offset {offset}: capture {tag} reported in cycle {cycle}, IDLE from {idle}"
            ends = [c for c, t in bench.resampler.ends if t == tag and c > cycle]
            assert ends and ends[0] < idle, f"offset {offset}: IDLE in cycle {idle} before capture {tag} ended"
        irq_rise = next(cycle for cycle in irq_high if cycle > decision)
        assert irq_rise >= idle, f"offset {offset}: RUN_DONE in cycle {irq_rise}, IDLE only from {idle}"
        await wait_released(bench)
    assert taken >= 3, f"only {taken} captures taken, the STOP missed the first capture every time"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def dropped_capture_keeps_context(dut):
    """A capture the accumulator drops keeps its context, deaf to events, until the numberer ends it and
    a cooling time of 40 cycles has passed, so its tag is not offered while the numberer still numbers
    under it or a period decision for it may still arrive. A drop that arrives after the end starts the
    cooling at once."""
    bench = await start_bench(dut, seed=54)
    bench.accumulator.correlate = 10
    bench.resampler.event_rate = 0.3
    await bench.configure(n=31, k=1, periods=3)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    bench.accumulator.drop_next = 1
    await bench.ctrl(spec.START)
    await bench.until(lambda: bench.accumulator.dropped, 200, "accumulator drop")
    drop_cycle, tag = bench.accumulator.dropped[0]
    assert tag == 0, "stimulus problem: the first capture did not take tag 0"
    await bench.until(lambda: any(t == tag and c > drop_cycle for c, t in bench.resampler.ends), 200, "its end")
    end_cycle = next(c for c, t in bench.resampler.ends if t == tag and c > drop_cycle)
    offered = [m.cycle for m in bench.history if drop_cycle <= m.cycle <= end_cycle and m.tag_valid and m.tag == tag]
    assert not offered, f"tag {tag} offered in cycles {offered} while the numberer still ran its capture"
    assert tag in bench.model.cooling, "dropped context not cooling after the end of its capture"
    assert bench.model.cooling[tag] == end_cycle + bench.model.COOL_CYCLES
    await bench.until(lambda: tag not in bench.model.allocated, bench.model.COOL_CYCLES + 2, "context freed")
    offered = [m.cycle for m in bench.history if end_cycle <= m.cycle <= end_cycle + bench.model.COOL_CYCLES
               and m.tag_valid and m.tag == tag]
    assert not offered, f"tag {tag} offered in cycles {offered} while it cooled"
    assert await bench.read("CAPTURES_DROPPED") == 1

    # The next record carries the drop
    await bench.until(lambda: any(c > end_cycle for c, _ in bench.resampler.starts), 100, "next capture")
    cycle, next_tag = next((c, t) for c, t in bench.resampler.starts if c >= end_cycle)
    await bench.cycles(2)
    assert bench.trace[-1][1].ctx_status[next_tag]["dropped_before"] == 1

    # A drop that comes after the end of its capture frees the context at once
    bench.accumulator.latency = 3 * bench.resampler.period + 6
    await bench.cycles(10)
    bench.accumulator.drop_next = 1
    mark = bench.cycle
    await bench.until(lambda: any(c > mark for c, _ in bench.accumulator.dropped), 400, "late drop")
    late_cycle, late_tag = next((c, t) for c, t in bench.accumulator.dropped if c > mark)
    started = [c for c, t in bench.resampler.starts if t == late_tag and c < late_cycle][-1]
    assert any(t == late_tag and started < c < late_cycle for c, t in bench.resampler.ends), (
        "stimulus problem: drop before end")
    await bench.cycles(3)
    assert late_tag in bench.model.cooling, "a capture dropped after its end did not start cooling"
    await bench.cycles(bench.model.COOL_CYCLES)
    assert late_tag not in bench.model.deaf, "a capture dropped after its end kept its context"
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)
    await wait_released(bench)
    assert await bench.read("CAPTURES_DROPPED") == 2 == bench.model.dropped


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def abort_race(dut):
    """An ABORT that lands while the numberer hands one capture over to the next aborts the capture the
    numberer reports, whichever control last saw running. The capture that ended is correlated and
    published, and the aborted one's context is freed."""
    bench = await start_bench(dut, seed=55, use_master=False)
    bench.accumulator.correlate = 5
    bench.resampler.event_rate = 0.2
    await bench.configure(n=31, k=1, periods=1)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    for offset, abort_delay in ((0, 1), (0, 2), (1, 2), (1, 4), (-1, 3), (0, 4), (2, 1), (1, 1)):
        bench.resampler.abort_delay = abort_delay
        count = len(run_starts(bench))
        await bench.ctrl(spec.START)
        run_start = await wait_run_start(bench, count + 1)
        await bench.until(lambda: len([c for c, _ in bench.resampler.starts if c > run_start]) >= 3, 400, "captures")
        decision = next_decision(bench, bench.cycle + 4 - offset)
        dispatch = decision + offset
        reported = len(bench.resampler.aborted)
        await bench.write_at("CTRL", spec.ABORT, dispatch)
        await wait_idle(bench)
        await wait_released(bench)
        closed = [tag for cycle, tag in bench.resampler.decisions if cycle <= dispatch][-1]
        assert [tag for _, tag in bench.resampler.aborted[reported:]] == [closed], (
            f"offset {offset}: decisions {bench.resampler.decisions[-4:]}, dispatch {dispatch}, "
            f"aborts {[m.cycle for m in bench.history if m.abort][-2:]}")
        report = bench.resampler.aborted[-1][0]
        marks = [(c, t) for c, t in bench.model.abort_marks if c > dispatch]
        assert marks == [(report + 1, closed)], f"offset {offset}: accumulator aborts {marks}, numberer closed {closed}"
        ended = [t for c, t in bench.resampler.ends if dispatch - 8 < c <= report]
        for tag in ended:
            assert any(t == tag and c > dispatch for c, t in bench.readout.released), (
                f"offset {offset}: capture {tag}, which ended, was not released")
        assert not any(t == closed and c > dispatch for c, t in bench.accumulator.correlated)
        assert not (await bench.status()) & spec.READOUT_BUSY
    assert await bench.read("CAPTURES_STARTED") == bench.model.started
    assert bench.trace[-1][1].tag_valid


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def readout_busy(dut):
    """READOUT_BUSY stays set, and RING_INIT is refused, while the readout holds a record it has not
    published, after every context is free."""
    bench = await start_bench(dut, seed=56)
    await bench.configure(n=31, k=1, periods=1)
    await bench.write("RUN_CONTROL", spec.SINGLE)
    bench.readout.publish_stalled = True
    await bench.ctrl(spec.START)
    await wait_idle(bench)
    await wait_released(bench)
    assert bench.readout.unpublished, "stimulus problem: the record was published"
    assert (await bench.status()) & spec.READOUT_BUSY, "READOUT_BUSY clear with a record unpublished"
    await bench.write("CTRL", spec.RING_INIT, expect=spec.SLVERR)
    bench.readout.publish_stalled = False
    await bench.until(lambda: not bench.readout.unpublished, 50, "publication")
    await bench.cycles(2)
    assert not (await bench.status()) & spec.READOUT_BUSY
    await bench.ctrl(spec.RING_INIT)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def commands_in_clear(dut):
    """STOP or ABORT in CLEAR cancels a START held there, and nothing starts when the clear is done."""
    bench = ControlBench(dut, seed=57)
    await bench.start(clear_cycles=400)
    for command in (spec.STOP, spec.ABORT):
        await bench.configure(n=31, k=1, periods=1)
        await bench.write("RUN_CONTROL", spec.SINGLE)
        await bench.ctrl(spec.START)
        assert await bench.state() == spec.CLEAR
        await bench.ctrl(command)
        await bench.wait_ready()
        await bench.cycles(20)
        assert await bench.state() == spec.IDLE
        assert not run_starts(bench), f"a START cancelled by {command:#x} in CLEAR started a run"
        await bench.reset()


# Tracking runs: the bench drives the lock flags of acquisition and of the loops

def moment_at(bench, cycle):
    moment = bench.history[cycle - bench.history[0].cycle]
    assert moment.cycle == cycle
    return moment


def moments(bench, first, last):
    return [moment for moment in bench.history if first <= moment.cycle <= last]


def set_locks(bench, **levels):
    """Drive lock flags (acquisition, carrier, code) from the next cycle on, and return that cycle."""
    for name, level in levels.items():
        setattr(bench, f"{name}_lock", int(level))
    return bench.cycle + 1


def fall_at(bench, cycle):
    """Drop the acquisition lock in cycle `cycle`."""
    def hook(now, out, inputs):
        if now == cycle:
            bench.acquisition_lock = 0
            bench.hooks.remove(hook)
    bench.hooks.append(hook)


def locks_follow_enables(bench):
    """Like acquisition and the loops, drop each lock at once when its enable is low, and clear the
    loop locks at every run start."""
    def hook(cycle, out, inputs):
        if not out.acq_enable:
            bench.acquisition_lock = 0
        if out.run_start or not out.track_enable:
            bench.carrier_lock = bench.code_lock = 0
    bench.hooks.append(hook)


def record_ends(bench):
    """Every capture end as (report cycle, tag, periods done, context status two cycles later)."""
    ends, waiting = [], []

    def hook(cycle, out, inputs):
        for item in [item for item in waiting if item[0] == cycle]:
            waiting.remove(item)
            ends.append((item[1], item[2], item[3], out.ctx_status[item[2]]))
        if inputs.end is not None:
            waiting.append((cycle + 2, cycle, inputs.end[0], inputs.end[1]))
    bench.hooks.append(hook)
    return ends


async def tracking_start(bench):
    count = len(run_starts(bench))
    await bench.ctrl(spec.START)
    return await wait_run_start(bench, count + 1)


async def wait_state(bench, state, limit=200):
    await bench.until(lambda: bench.history[-1].state == state, limit, f"state {state}")
    return bench.history[-1].cycle


async def lock_up(bench):
    """From ACQUIRE, declare code lock, then loop lock, and return the cycle the sequencer is in RUN."""
    await bench.cycles(bench.rng.randrange(5, 30))
    set_locks(bench, acquisition=1)
    await wait_state(bench, spec.PULL_IN, 10)
    await bench.cycles(bench.rng.randrange(5, 30))
    set_locks(bench, carrier=1, code=1)
    return await wait_state(bench, spec.RUN, 10)


async def tracking_bench(dut, seed, periods=2, run_kind=spec.CONTINUOUS, count=1, use_master=True):
    bench = await start_bench(dut, seed=seed, use_master=use_master)
    bench.accumulator.correlate = 10
    locks_follow_enables(bench)
    await bench.configure(n=31, k=1, periods=periods, mode=1, stride=0x10000)
    await bench.write("RUN_CONTROL", run_kind)
    await bench.write("CAPTURE_COUNT", count)
    return bench


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def tracking_run_locks(dut):
    """A tracking run start enters ACQUIRE with the acquisition enable already high, code lock moves it to
    PULL_IN with the loops enabled, and only both loop locks move it to RUN, where captures start at the
    next bin 0. A loop lock lost in RUN ends nothing, and STOPPING keeps the loops running."""
    bench = await tracking_bench(dut, seed=61)
    start = await tracking_start(bench)
    moment = moment_at(bench, start)
    assert moment.state == spec.ACQUIRE and moment.acq_enable, f"run start {moment}"
    assert not moment.track_enable and not moment.enable, f"run start {moment}"
    assert not moment_at(bench, start - 1).acq_enable, "acquisition enabled before the run start"

    # ACQUIRE waits for code lock
    await bench.cycles(60)
    for moment in moments(bench, start, bench.cycle):
        assert moment.state == spec.ACQUIRE and moment.acq_enable and not moment.track_enable, moment
        assert not moment.enable and not moment.end_request, moment
    lock = set_locks(bench, acquisition=1)
    await bench.cycles(3)
    assert moment_at(bench, lock).state == spec.ACQUIRE
    moment = moment_at(bench, lock + 1)
    assert moment.state == spec.PULL_IN and moment.acq_enable and moment.track_enable and not moment.enable, moment
    status = await bench.status()
    assert status & spec.CODE_LOCK and not status & spec.CARRIER_LOCK, f"STATUS {status:#x}"

    # One loop lock is not enough
    for carrier, code in ((1, 0), (0, 1), (0, 0)):
        set_locks(bench, carrier=carrier, code=code)
        await bench.cycles(40)
        status = await bench.status()
        assert spec.state_of(status) == spec.PULL_IN, f"carrier {carrier}, code {code}: STATUS {status:#x}"
        assert bool(status & spec.CARRIER_LOCK) == bool(carrier), f"STATUS {status:#x}"
    assert not bench.resampler.decisions, "capture taken before RUN"
    assert not (await bench.read("IRQ_STATUS")) & spec.IRQ["LOCK_LOST"]

    # Both: RUN in the next cycle, and the first capture at the next bin 0
    both = set_locks(bench, carrier=1, code=1)
    await bench.until(lambda: bench.resampler.decisions, 100, "first capture")
    assert moment_at(bench, both).state == spec.PULL_IN
    moment = moment_at(bench, both + 1)
    assert moment.state == spec.RUN and moment.enable and moment.track_enable, moment
    boundary = start + bench.resampler.latency
    while boundary < both + 1:
        boundary += bench.resampler.period
    assert bench.resampler.decisions[0] == (boundary, 0), (
        f"first capture {bench.resampler.decisions[0]}, next bin 0 after RUN in cycle {boundary}")

    # A loop lock lost in RUN is only reported
    await bench.until(lambda: len(bench.resampler.starts) >= 2, 200, "second capture")
    mark = set_locks(bench, carrier=0)
    await bench.until(lambda: len(bench.resampler.starts) >= 6, 400, "captures after the carrier lock fell")
    status = await bench.status()
    assert spec.state_of(status) == spec.RUN and not status & spec.CARRIER_LOCK, f"STATUS {status:#x}"
    assert not any(moment.end_request for moment in moments(bench, mark, bench.cycle))
    assert not (await bench.read("IRQ_STATUS")) & spec.IRQ["LOCK_LOST"]

    # STOPPING keeps both loops on until IDLE
    await bench.ctrl(spec.STOP)
    await wait_idle(bench)
    stopping = [moment for moment in bench.history if moment.state == spec.STOPPING]
    assert stopping, "no STOPPING after STOP"
    assert all(moment.acq_enable and moment.track_enable for moment in stopping)
    idle = next(m.cycle for m in bench.history if m.cycle > stopping[-1].cycle and m.state == spec.IDLE)
    assert not moment_at(bench, idle).acq_enable and not moment_at(bench, idle).track_enable
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"]
    await wait_released(bench)
    assert len(run_starts(bench)) == 1


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def lock_lost_in_pull_in(dut):
    """Code lock lost in PULL_IN drops both enables and returns to PENDING, which starts the run again
    into ACQUIRE. Every loss sets IRQ_STATUS.LOCK_LOST, and no capture is ever taken."""
    bench = await tracking_bench(dut, seed=62)
    await tracking_start(bench)
    for loss in range(3):
        await bench.cycles(bench.rng.randrange(5, 30))
        set_locks(bench, acquisition=1)
        await wait_state(bench, spec.PULL_IN, 10)
        if loss == 2:
            set_locks(bench, carrier=1)
        await bench.cycles(bench.rng.randrange(5, 30))
        assert not (await bench.read("IRQ_STATUS")) & spec.IRQ["LOCK_LOST"], "LOCK_LOST before any loss"
        count = len(run_starts(bench))
        fall = set_locks(bench, acquisition=0)
        restart = await wait_run_start(bench, count + 1)
        assert moment_at(bench, fall).state == spec.PULL_IN
        for moment in moments(bench, fall + 1, restart - 1):
            assert moment.state == spec.PENDING and not moment.acq_enable and not moment.track_enable, moment
        moment = moment_at(bench, restart)
        assert moment.state == spec.ACQUIRE and moment.acq_enable and not moment.track_enable, moment
        assert (await bench.read("IRQ_STATUS")) & spec.IRQ["LOCK_LOST"], f"loss {loss}: no LOCK_LOST"
        await bench.write("IRQ_STATUS", spec.IRQ["LOCK_LOST"])
    assert not bench.resampler.decisions, "capture taken in a run that never reached RUN"
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def lock_lost_in_run(dut):
    """Code lock lost in RUN: the open capture ends at its next period boundary with the lock-lost flag
    and its periods done, no capture follows, and once it has ended the run goes through PENDING into a
    new ACQUIRE. The counted run then delivers the captures it still owes."""
    bench = await tracking_bench(dut, seed=63, periods=3, run_kind=spec.COUNTED, count=5)
    ends = record_ends(bench)
    await bench.write("IRQ_ENABLE", spec.IRQ["LOCK_LOST"])
    await tracking_start(bench)
    await lock_up(bench)
    await bench.until(lambda: len(bench.resampler.starts) >= 3 and bench.resampler.capture is not None
                      and bench.resampler.capture["done"] == 1, 400, "third capture in its second period")
    await bench.cycles(2)
    open_tag = bench.resampler.capture["tag"]
    fall = set_locks(bench, acquisition=0)
    end_boundary = next_decision(bench, fall + 1)
    restart = await wait_run_start(bench, 2)

    assert not moment_at(bench, fall).end_request
    pending = next(m.cycle for m in moments(bench, fall, restart) if m.state == spec.PENDING)
    for moment in moments(bench, fall + 1, pending - 1):
        assert moment.state == spec.RUN and moment.end_request and not moment.enable, moment
    assert not moment_at(bench, pending).end_request
    late = [cycle for cycle, _ in bench.resampler.decisions if cycle > fall]
    assert not late, f"captures taken after the loss in cycles {late}"
    closing = [item for item in ends if item[1] == open_tag and item[0] > fall]
    assert closing, "the open capture did not end"
    report, _, periods_done, status = closing[0]
    assert report == end_boundary + bench.resampler.report_delay, (
        f"open capture ended in cycle {report}, next period boundary after the loss in cycle {end_boundary}")
    assert periods_done == 2 and status["periods_done"] == 2, (periods_done, status)
    assert status["lock_lost"] == 1, f"open capture's status {status}"
    assert pending > report, "PENDING before the open capture ended"
    earlier = [item for item in ends if item[0] < fall]
    assert len(earlier) == 2 and not any(item[3]["lock_lost"] for item in earlier), earlier
    assert moment_at(bench, restart).acq_enable and moment_at(bench, restart).state == spec.ACQUIRE
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["LOCK_LOST"]
    assert bench.trace[-1][1].irq

    # The run still owes two captures
    await lock_up(bench)
    await wait_idle(bench)
    await wait_released(bench)
    assert len(accepted_tags(bench)) == 5, f"captures {bench.resampler.starts}"
    assert len(run_starts(bench)) == 2
    assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"]
    assert sum(item[3]["lock_lost"] for item in ends) == 1


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def lock_lost_meets_boundary(dut):
    """Code lock lost in RUN a few cycles around a period boundary: the capture open at the numberer ends
    at the next boundary with the flag and its periods, captures that ended earlier carry no flag, and
    none starts after the loss."""
    bench = await tracking_bench(dut, seed=64, periods=2, use_master=False)
    ends = record_ends(bench)
    for offset in (-3, -2, -1, 0, 1, 2, 3):
        count = len(run_starts(bench))
        await tracking_start(bench)
        run = await lock_up(bench)
        await bench.until(lambda: len([c for c, _ in bench.resampler.decisions if c > run]) >= 2, 200, "captures")
        fall = next_decision(bench, bench.cycle + 6) + offset
        snapshot = {}

        def look(cycle, out, inputs, fall=fall, snapshot=snapshot):
            if cycle == fall:
                snapshot.update(capture=dict(bench.resampler.capture or {}),
                                boundary=bench.resampler.next_boundary)
        bench.hooks.append(look)
        fall_at(bench, fall)
        restart = await wait_run_start(bench, count + 2, limit=600)
        bench.hooks.remove(look)
        capture = snapshot["capture"]
        assert capture, f"offset {offset}: stimulus problem, no capture open at the loss"
        late = [cycle for cycle, _ in bench.resampler.decisions if fall < cycle < restart]
        assert not late, f"offset {offset}: captures taken after the loss in cycles {late}"
        closing = [item for item in ends if item[1] == capture["tag"] and item[0] > fall]
        assert closing, f"offset {offset}: the capture open at the loss did not end"
        report, _, periods_done, status = closing[0]
        assert report == snapshot["boundary"] + bench.resampler.report_delay, f"offset {offset}: end in {report}"
        assert periods_done == capture["done"] + 1 == status["periods_done"], (offset, capture, status)
        assert status["lock_lost"] == 1, f"offset {offset}: status {status}"
        # A capture that ended at a boundary within the report delay before the loss is still open as
        # far as control can tell, so only earlier ones are checked
        before = [item for item in ends if run < item[0] < fall]
        assert before, f"offset {offset}: stimulus problem, no capture ended before the loss"
        assert not any(item[3]["lock_lost"] for item in before), f"offset {offset}: {before}"
        assert not moment_at(bench, fall).end_request and moment_at(bench, fall + 1).end_request
        await bench.ctrl(spec.ABORT)
        await wait_idle(bench)
        await wait_released(bench)
        set_locks(bench, carrier=0, code=0)
        await bench.write("IRQ_STATUS", spec.IRQ["LOCK_LOST"])
    lost = [item for item in ends if item[3]["lock_lost"]]
    assert len(lost) >= 7


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def tracking_ends_before_run(dut):
    """STOP or ABORT in ACQUIRE or PULL_IN ends the run in IDLE with RUN_DONE, and a committed run-level
    change there restarts the run through PENDING into a new ACQUIRE with the new loop settings."""
    bench = await tracking_bench(dut, seed=65)
    for state in (spec.ACQUIRE, spec.PULL_IN):
        for command in (spec.STOP, spec.ABORT):
            await tracking_start(bench)
            await bench.cycles(10)
            if state == spec.PULL_IN:
                set_locks(bench, acquisition=1)
                await wait_state(bench, spec.PULL_IN, 10)
                await bench.cycles(10)
            assert await bench.state() == state
            await bench.write("IRQ_STATUS", spec.IRQ["RUN_DONE"])
            mark = bench.cycle
            await bench.ctrl(command)
            await wait_state(bench, spec.IDLE, 5)
            await bench.cycles(3)
            idle = next(m.cycle for m in moments(bench, mark, bench.cycle) if m.state == spec.IDLE)
            for moment in moments(bench, idle, bench.cycle):
                assert not moment.acq_enable and not moment.track_enable, moment
            assert (await bench.read("IRQ_STATUS")) & spec.IRQ["RUN_DONE"], f"state {state} command {command:#x}"
            aborts = [moment for moment in moments(bench, mark, bench.cycle) if moment.abort]
            assert len(aborts) == int(command == spec.ABORT)
            set_locks(bench, acquisition=0)
            await bench.cycles(40)
    assert not bench.resampler.decisions
    assert not (await bench.read("IRQ_STATUS")) & spec.IRQ["LOCK_LOST"], "a STOP or ABORT counted as a loss"

    # Run-level change: RESTART with acquisition on, and the loops too after PULL_IN, then PENDING with
    # both low and a new ACQUIRE
    detect = 0x0400
    for state in (spec.ACQUIRE, spec.PULL_IN):
        count = len(run_starts(bench))
        await tracking_start(bench)
        await bench.cycles(10)
        if state == spec.PULL_IN:
            set_locks(bench, acquisition=1)
            await wait_state(bench, spec.PULL_IN, 10)
        old = bench.trace[-1][1].loop_cfg
        detect += 0x0123
        detects = []

        def watch(cycle, out, inputs, detects=detects):
            detects.append((cycle, out.loop_cfg["detect_factor"]))
        bench.hooks.append(watch)
        await bench.write("ACQ_DETECT", detect)
        await bench.ctrl(spec.COMMIT)
        restart = await wait_run_start(bench, count + 2)
        bench.hooks.remove(watch)
        assert all(value == (detect if cycle >= restart else old["detect_factor"]) for cycle, value in detects), (
            f"loop settings changed outside the restart in cycle {restart}")
        states = [moment.state for moment in moments(bench, run_starts(bench)[count].cycle, restart)]
        assert spec.RESTART in states and spec.PENDING in states, f"state {state}: states {set(states)}"
        first_restart = next(m.cycle for m in bench.history if m.cycle > run_starts(bench)[count].cycle
                             and m.state == spec.RESTART)
        for moment in moments(bench, first_restart, restart - 1):
            # The loops stay enabled in a RESTART from PULL_IN, so a capture completing there would
            # still be tracked, and stay off in one from ACQUIRE, which never pulled in
            in_restart = moment.state == spec.RESTART
            assert moment.state in (spec.RESTART, spec.PENDING), moment
            assert moment.acq_enable == in_restart, moment
            assert moment.track_enable == (in_restart and state == spec.PULL_IN), moment
        moment = moment_at(bench, restart)
        assert moment.state == spec.ACQUIRE and moment.acq_enable and not moment.track_enable
        set_locks(bench, acquisition=0)
        await bench.cycles(2)
        assert bench.trace[-1][1].loop_cfg == dict(old, detect_factor=detect), bench.trace[-1][1].loop_cfg
        await bench.ctrl(spec.ABORT)
        await wait_idle(bench)
    assert not bench.resampler.decisions


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def commit_early_in_acquire(dut):
    """A run-level commit 0 to 40 cycles into ACQUIRE, with a second commit or a STOP inside the
    RESTART that follows for some offsets, restarts the run through PENDING into a new ACQUIRE. The run
    never pulled in, so the loops stay off through RESTART and STOPPING while acquisition stays on."""
    bench = await tracking_bench(dut, seed=69, use_master=False)
    detect = 0x0400

    async def abort_and_start():
        """ABORT the run in ACQUIRE and START again at once, so the new run waits out the quiet window
        in PENDING and begins a fixed number of cycles after the ABORT."""
        if bench.history[-1].state != spec.ACQUIRE:
            count = len(run_starts(bench))
            await bench.ctrl(spec.START)
            await wait_run_start(bench, count + 1)
            await bench.cycles(40)
        count = len(run_starts(bench))
        abort = bench.cycle + 4
        await bench.write_at("CTRL", spec.ABORT, abort)
        await bench.write_at("CTRL", spec.START, abort + 4)
        return abort, count

    abort, count = await abort_and_start()
    delay = await wait_run_start(bench, count + 1) - abort
    await bench.cycles(40)

    long_restarts = followed = 0
    for offset in range(41):
        detect += 0x0011
        await bench.write("ACQ_DETECT", detect)
        abort, count = await abort_and_start()
        begin = abort + delay
        commit = begin + offset
        await bench.write_at("CTRL", spec.COMMIT, commit)
        await bench.cycles(3)
        assert run_starts(bench)[count].cycle == begin, f"offset {offset}: stimulus problem, run start moved"
        follow = offset % 3
        if not (moment_at(bench, commit + 2).state == spec.RESTART and bench.cycle + 3 < begin + 28):
            follow = 0
        if follow:
            await bench.write_at("CTRL", spec.COMMIT if follow == 1 else spec.STOP, bench.cycle + 3)
        followed += bool(follow)
        if follow == 2:
            await wait_idle(bench)
            end = bench.cycle
        else:
            end = await wait_run_start(bench, count + 2)
            assert moment_at(bench, end).state == spec.ACQUIRE
            assert bench.trace[-1][1].loop_cfg["detect_factor"] == detect
        left = [m for m in moments(bench, commit + 1, end - 1) if m.state in (spec.RESTART, spec.STOPPING)]
        assert left, f"offset {offset}: no RESTART after the commit"
        long_restarts += len(left) > 4
        for moment in left:
            assert moment.acq_enable and not moment.track_enable, f"offset {offset}: {moment}"
        await bench.cycles(40)
    assert long_restarts > 20, f"stimulus problem: only {long_restarts} restarts lasted more than 4 cycles"
    assert followed >= 10, f"stimulus problem: only {followed} second commits or STOPs inside RESTART"
    assert not (await bench.read("IRQ_STATUS")) & spec.IRQ["LOCK_LOST"]
    assert not bench.resampler.decisions


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def tracking_run_commands(dut):
    """In RUN a tracking run takes STOP, ABORT and run-level changes as a shared-reference run does, and
    its loops stay enabled exactly while it is in RUN, STOPPING or RESTART."""
    bench = await tracking_bench(dut, seed=66, periods=3)
    ends = record_ends(bench)
    for command in ("stop", "abort", "change"):
        count = len(run_starts(bench))
        await tracking_start(bench)
        await lock_up(bench)
        await bench.until(lambda: len([c for c, _ in bench.resampler.decisions
                                       if c > run_starts(bench)[count].cycle]) >= 2
                          and bench.resampler.capture is not None, 300, "captures")
        running = bench.resampler.capture["tag"]
        mark = bench.cycle
        if command == "stop":
            await bench.ctrl(spec.STOP)
            await wait_idle(bench)
            assert any(item[1] == running and item[0] > mark and not item[3]["lock_lost"] for item in ends), (
                "the capture open at STOP did not complete")
        elif command == "abort":
            await bench.ctrl(spec.ABORT)
            await wait_idle(bench)
            assert [tag for cycle, tag in bench.resampler.aborted if cycle > mark] == [running]
        else:
            await bench.write("LOCK_THRESHOLD", 0x01230045)
            await bench.ctrl(spec.COMMIT)
            restart = await wait_run_start(bench, count + 2)
            assert moment_at(bench, restart).state == spec.ACQUIRE
            assert any(item[1] == running and mark < item[0] < restart for item in ends), (
                "the capture open at the commit did not complete")
            assert bench.trace[-1][1].loop_cfg["code_threshold"] == 0x0123
            assert bench.trace[-1][1].loop_cfg["carrier_threshold"] == 0x0045
            await bench.ctrl(spec.ABORT)
            await wait_idle(bench)
        for moment in moments(bench, mark, bench.cycle):
            tracking = moment.state in (spec.PULL_IN, spec.RUN, spec.STOPPING, spec.RESTART)
            assert moment.track_enable == tracking, moment
            assert moment.acq_enable == (tracking or moment.state == spec.ACQUIRE), moment
            assert not moment.end_request
        set_locks(bench, acquisition=0, carrier=0, code=0)
        await wait_released(bench)
    assert not (await bench.read("IRQ_STATUS")) & spec.IRQ["LOCK_LOST"]


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def random_tracking(dut):
    """Random commands and commits in tracking and shared-reference mode while acquisition and the loops
    gain and lose lock at random, with the context model and the bound assertions checking throughout.
    No capture is taken between a loss and the next entry into RUN, every run ends and every context is
    released."""
    bench = await start_bench(dut, seed=67)
    rng = random.Random(67)
    bench.accumulator.correlate = 12
    bench.resampler.event_rate = 0.1
    locks_follow_enables(bench)
    losses = []

    def locks(cycle, out, inputs):
        if out.acq_enable and not bench.acquisition_lock and rng.random() < 0.02:
            bench.acquisition_lock = 1
        elif out.acq_enable and bench.acquisition_lock and rng.random() < 0.004:
            bench.acquisition_lock = 0
            losses.append(cycle)
        if out.track_enable and rng.random() < 0.03:
            bench.carrier_lock = int(rng.random() < 0.8)
            bench.code_lock = int(rng.random() < 0.8)
    bench.hooks.append(locks)
    await bench.configure(n=31, k=1, periods=2, mode=1, stride=0x10000)
    for step in range(100):
        action = rng.random()
        if action < 0.3:
            await bench.write("RUN_CONTROL", rng.choice([0, 1, 2]))
            await bench.write("CAPTURE_COUNT", rng.randrange(1, 6))
            await bench.ctrl(spec.START)
        elif action < 0.36:
            await bench.ctrl(spec.STOP)
        elif action < 0.42:
            await bench.ctrl(spec.ABORT)
        elif action < 0.55:
            await bench.write("PERIODS", rng.randrange(1, 4))
            await bench.ctrl(spec.COMMIT)
        elif action < 0.62:
            await bench.write("LOCK_THRESHOLD", rng.getrandbits(32))
            await bench.ctrl(spec.COMMIT)
        elif action < 0.66:
            await bench.write("MODE", int(rng.random() < 0.75))
            await bench.ctrl(spec.COMMIT)
        elif action < 0.74:
            bench.readout.stalled = not bench.readout.stalled
        await bench.cycles(rng.randrange(10, 120))
    bench.readout.stalled = False
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)
    await wait_released(bench)
    await bench.cycles(40)

    runs = [m.cycle for m in bench.history if m.state == spec.RUN and moment_at(bench, m.cycle - 1).state != spec.RUN]
    tracked = [cycle for cycle in losses if moment_at(bench, cycle).state in (spec.RUN, spec.STOPPING)]
    assert len(tracked) >= 3, f"only {len(tracked)} losses in RUN, too few to test"
    for cycle in tracked:
        back = next((run for run in runs if run > cycle), bench.cycle)
        late = [decision for decision, _ in bench.resampler.decisions if cycle < decision < back]
        assert not late, f"loss in cycle {cycle}: captures taken in cycles {late} before RUN again"
    model = bench.model
    assert model.started > 10, f"only {model.started} captures in the random run"
    assert await bench.read("CAPTURES_STARTED") == model.started
    assert await bench.read("CAPTURES_DROPPED") == model.dropped
    assert await bench.read("RECORDS_PUBLISHED") == model.published
    assert not (await bench.status()) & spec.READOUT_BUSY


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def counters_across_carries(dut):
    """CAPTURES_STARTED, CAPTURES_DROPPED, SLIP_TOTAL, RECORDS_PUBLISHED, RECORDS_DISCARDED and the
    capture sequence numbers count on through the carry out of their low 16 bits and through their
    wrap, and a context's clip count carries out of its low half. The counters are loaded a few
    events short of the carry as reset ends, since reaching it by events would take up to 2^32 of
    them, and the context model, loaded alike, gives the expected values."""
    bench = await start_bench(dut, seed=48)
    counters = {
        "started": dut.u_contexts.u_captures_started,
        "dropped": dut.u_contexts.u_captures_dropped,
        "slip_total": dut.u_contexts.u_slip_total,
        "published": dut.u_regs.u_records_published,
        "discarded": dut.u_regs.u_records_discarded,
    }
    model = bench.model
    discarded = {"count": 0}

    def count_discards(cycle, out, inputs):
        discarded["count"] += inputs.discarded

    bench.hooks.append(count_discards)
    for below in ((1 << 16) - 5, (1 << 32) - 5):

        def load(below=below):
            for counter in counters.values():
                counter.count_q.value = below
            model.started = model.dropped = model.slip_total = model.published = below
            discarded["count"] = below

        await bench.reset(on_release=load)
        await bench.wait_ready()
        bench.accumulator.correlate = 10
        bench.resampler.event_rate = 0.2
        await bench.configure(n=31, k=1, periods=2, stride=0x10000)
        await bench.write("RUN_CONTROL", spec.CONTINUOUS)
        await bench.ctrl(spec.START)
        await bench.until(lambda: len(bench.readout.published) >= 6, 2000, "six published records")

        # A context's clip count just short of the carry out of its low 16 bits
        await bench.until(lambda: bench.resampler.capture is not None and bench.resampler.capture["done"] == 0
                          and bench.resampler.capture["report"] < bench.cycle, 300, "a reported capture")
        await FallingEdge(dut.clk)
        await bench.cycle_event.wait()
        tag = bench.resampler.capture["tag"]
        preset_status(bench, dut, tag, clip_count=(1 << 16) - 40)
        first = bench.cycle + 2
        for offset in range(4):
            bench.resampler.forced[first + offset] = {"clip": (tag, 31)}
        await bench.cycles(8)
        assert bench.trace[-1][1].ctx_status[tag]["clip_count"] == (1 << 16) - 40 + 4 * 31

        # Drops by the accumulator and, with the readout stalled, by the numberer
        bench.accumulator.drop_next = 6
        await bench.until(lambda: len(bench.accumulator.dropped) >= 6, 2000, "accumulator drops")
        bench.readout.stalled = True
        await bench.until(lambda: len(bench.resampler.drops) >= 6, 2000, "numberer drops")
        bench.readout.stalled = False
        bench.readout_flags["discarded"] = 1
        await bench.cycles(7)
        bench.readout_flags["discarded"] = 0
        await bench.ctrl(spec.ABORT)
        await wait_idle(bench)
        await wait_released(bench)
        await bench.cycles(4)

        wrap = 1 << 32
        expected = {
            "CAPTURES_STARTED": model.started, "CAPTURES_DROPPED": model.dropped,
            "SLIP_TOTAL": model.slip_total, "RECORDS_PUBLISHED": model.published,
            "RECORDS_DISCARDED": discarded["count"],
        }
        for name, count in expected.items():
            assert count >= below + 6, f"stimulus problem: {name} counted only {count - below} events"
            observed = await bench.read(name)
            assert observed == count % wrap, f"{name} reads {observed:#x}, expected {count % wrap:#x}"
