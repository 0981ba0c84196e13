"""Run arming of the chip numberer, and capture ends past the 16-bit wrap of the checker's counts."""

import random

import cocotb
from cocotb.triggers import FallingEdge

import resampler_fields as fields
from pattern_reference import PatternReference, pattern
from resampler_bench import STEP_TWO, BeatSource, ResamplerBench
from test_resampler import drain, report
from test_resampler_pattern import CODE_LENGTH, check_pattern, finish
from test_resampler_pattern import Run as PatternRun
from test_resampler_pattern import start_bench as start_pattern_bench


async def beats(bench, source, count, run_start=False):
    """Drive count valid beats, the first a run start when asked."""
    for index in range(count):
        await bench.step(source.beat(bench.cycle, run_start and index == 0))


async def open_ahead_of_beat(bench, source):
    """Open a run with capture enable high 30 cycles before its run-start beat, as a shared-reference
    run is, then drive 120 beats from that beat on."""
    bench.run_open = 1
    bench.enable = 1
    await beats(bench, source, 30)
    await beats(bench, source, 120, run_start=True)


def first_capture_of_run(scoreboard, run):
    return next((capture for capture in scoreboard.captures if capture.run == run), None)


@cocotb.test()
async def test_stale_run_start_beat(dut):
    """A run that closes before or after its run-start beat arrives leaves no arming behind. The next
    run raises capture enable well ahead of its own run-start beat, as a shared-reference run does,
    and its first capture still starts on chip 0 of that run, with nothing aborted."""
    rng = random.Random(7)
    bench = ResamplerBench(dut, watchdog_cycles=5000)
    await bench.start()
    bench.follow_runs = False
    source = BeatSource(rng)
    bench.set_config(mode=0, code_length=31, periods=2, timing_step=STEP_TWO, timing_phase=0)

    # Run 0 opens with enable high, and STOP closes it a cycle later, long before its run-start
    # beat has passed the filter
    bench.run_open = 1
    bench.enable = 1
    await beats(bench, source, 1, run_start=True)
    bench.run_open = 0
    bench.enable = 0
    await beats(bench, source, 80)

    # Run 1 opens as the next shared-reference run does
    await open_ahead_of_beat(bench, source)

    # STOP ends run 1. Run 2 is a tracking run stopped in ACQUIRE: its beat arrives with the run
    # open, capture enable never rises, and the run closes.
    bench.enable = 0
    bench.run_open = 0
    await beats(bench, source, 60)
    bench.run_open = 1
    await beats(bench, source, 1, run_start=True)
    await beats(bench, source, 60)
    bench.run_open = 0
    await beats(bench, source, 60)

    # Run 3 again raises enable ahead of its beat
    await open_ahead_of_beat(bench, source)
    await drain(bench, source, 120)

    segment = bench.segments[-1]
    scoreboard = bench.scoreboard()
    report(scoreboard.check())
    assert not segment.events["aborted"], f"captures aborted with no abort: {segment.events['aborted']}"
    runs = [index for index, record in enumerate(segment.cycles)
            if record["beat"] is not None and record["beat"]["run_start"]]
    assert len(runs) == 4, runs
    for run in (0, 2):
        assert first_capture_of_run(scoreboard, run) is None, f"a capture started in closed run {run}"
    for run in (1, 3):
        capture = first_capture_of_run(scoreboard, run)
        assert capture is not None, f"no capture in run {run}"
        assert capture.first == 0, f"run {run} began capturing on chip {capture.first}, not chip 0"
    started_runs = sorted({capture.run for capture in scoreboard.captures})
    assert started_runs == [1, 3], f"captures in runs {started_runs}"
    if bench.has_run_open:
        assert len(bench.run_started) == len(runs), \
            f"{len(bench.run_started)} run-start beats reported for {len(runs)} run starts"


@cocotb.test()
async def test_enable_returns_in_open_run(dut):
    """Capture enable falls when a counted run has started its last capture and rises again when a
    dropped capture is given back. The run is still open, so the next bin 0 starts a capture with no
    new run-start beat, on the period boundary after enable rose."""
    rng = random.Random(8)
    bench = ResamplerBench(dut, watchdog_cycles=5000)
    await bench.start()
    bench.follow_runs = False
    source = BeatSource(rng)
    code_length = 31
    bench.set_config(mode=0, code_length=code_length, periods=2, timing_step=STEP_TWO, timing_phase=0)
    segment = bench.segments[-1]

    async def beats_until(condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await bench.step(source.beat(bench.cycle))
        assert condition(), f"{what} not within {limit} cycles"

    bench.run_open = 1
    bench.enable = 1
    await beats(bench, source, 1, run_start=True)
    await beats_until(lambda: len(segment.events["start"]) == 3, 200, "three captures")
    bench.enable = 0
    await beats(bench, source, 45)
    assert len(segment.events["start"]) == 3
    returned = len(segment.cycles)
    bench.enable = 1
    await beats_until(lambda: len(segment.events["start"]) == 4, 60, "a fourth capture after enable rose")
    bench.enable = 0
    await beats(bench, source, 60)
    bench.run_open = 0
    await drain(bench, source, 60)

    scoreboard = bench.scoreboard()
    report(scoreboard.check())
    captures = scoreboard.captures
    assert len(captures) == 4 and all(capture.run == 0 for capture in captures), \
        f"captures {[(capture.run, capture.first) for capture in captures]}"
    assert all(capture.periods_done == 2 for capture in captures), \
        f"periods done {[capture.periods_done for capture in captures]}"
    # The fourth capture starts on the first period boundary whose decision saw enable high
    fourth = captures[3]
    assert fourth.first % code_length == 0
    assert fourth.start_cycle - returned <= code_length // 2 + 6, \
        f"fourth capture reported {fourth.start_cycle - returned} cycles after enable rose"
    assert not segment.events["aborted"]



@cocotb.test()
async def test_pattern_enable_returns(dut):
    """With a pattern committed (A = 1, P_S = 2), capture enable falls for a few periods inside an
    open run and rises again, as in a counted run that gets dropped captures back. The numberer stays
    armed, so the slots go on from the run start, and the captures after enable rose, scrambled ones
    among them, take the kinds and keystream positions of the plan."""
    scramble = pattern(1, 2, 10, CODE_LENGTH, 2, anchor=3)
    bench, source = await start_pattern_bench(dut, 11, 20000, scramble)
    bench.follow_runs = False
    bench.run_open = 1
    run = PatternRun(bench, source)
    await run.beats(scramble["pattern_periods"] * CODE_LENGTH)
    await run.to_mid_period()
    bench.enable = 0
    await run.beats(3 * CODE_LENGTH)
    await run.to_mid_period()
    returned = bench.cycle
    bench.enable = 1
    await run.beats(2 * scramble["pattern_periods"] * CODE_LENGTH)
    await finish(bench, run)
    plan = PatternReference(bench.reference(), bench.segments[-1].cycles)
    check_pattern(bench, plan)
    later = [capture for capture in plan.captures
             if bench.reference().beats[capture_beat(bench, capture)].cycle > returned]
    assert any(capture.kind == "scrambled" for capture in later), \
        f"no scrambled capture planned after enable rose: {[c.kind for c in later]}"
    assert len(bench.segments[-1].events["start"]) >= len([c for c in plan.captures if c.context])


def capture_beat(bench, capture):
    """Beat of a planned capture's first chip."""
    return bench.reference().runs[capture.run].chips[capture.first].beat

# Capture ends beyond the wrap of a 16-bit count
ENDS_PAST_WRAP = 65_536 + 2_000


@cocotb.test()
async def test_capture_ends_wrap(dut):
    """N = 15 and P = 1 in a continuous shared-reference run end a capture every 7.5 cycles. The
    checker counts the capture ends that enter and leave the elastic buffer in 16 bits, and must
    go on checking that every end delivered has entered once those counts wrap. The beat is held
    constant after the run start, so the simulator runs on its own between the end reports."""
    bench = ResamplerBench(dut, watchdog_cycles=1000)
    await bench.start()
    bench.tag_follow = False
    bench.set_config(mode=0, code_length=15, periods=1, timing_step=STEP_TWO, timing_phase=0)
    source = BeatSource(random.Random(9))
    bench.enable = 1
    await beats(bench, source, 1, run_start=True)
    await beats(bench, source, 40)
    assert bench.segments[-1].events["start"], "no capture started"

    # Count end reports from value changes of the end port only
    ends = 0
    top_bit = fields.width(fields.END) - 1
    handle = dut.resampler_control_end
    while ends < ENDS_PAST_WRAP:
        await handle.value_change
        if int(handle.value) >> top_bit:
            ends += 1
    await FallingEdge(dut.clk)
    assert ends >= ENDS_PAST_WRAP
