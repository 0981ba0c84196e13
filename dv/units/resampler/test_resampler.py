"""Tests of tbs_resampler against the reference of the specification's arithmetic."""

import random

import cocotb

from pattern_reference import check_run_periods
from resampler_bench import STEP_TWO, BeatSource, ResamplerBench
from resampler_reference import ONE, check_tracking, check_tracking_captures, step_from_ppm, unit_of


def report(errors):
    assert not errors, "\n".join(errors)


def check_stream(bench, segment=None, cut_short=False):
    """The tracking copy of a segment against the reference, and the capture marks of its chips
    inside ended captures, whose number it returns."""
    segment = segment or bench.segments[-1]
    report(check_tracking(bench.reference(segment), segment.tracking, cut_short))
    errors, checked = check_tracking_captures(bench.reference(segment), segment.tracking,
                                              bench.scoreboard(segment))
    report(errors)
    return checked


async def run_beats(bench, source, cycles, run_start=True, gap_rate=0.0, rng=None, hook=None):
    """Drive valid beats, with a run start on the first, and optional gaps."""
    for index in range(cycles):
        if hook is not None:
            hook(index)
        if gap_rate and index > 0 and rng.random() < gap_rate:
            await bench.step(None)
            continue
        await bench.step(source.beat(bench.cycle, run_start and index == 0))


async def drain(bench, source, cycles):
    """Keep beats flowing with captures disabled until every capture has ended and left."""
    bench.enable = 0
    for _ in range(cycles):
        await bench.step(source.beat(bench.cycle))


def drain_cycles(config):
    """Cycles for the longest capture to finish and the pipeline to empty."""
    step = config["timing_step"] / ONE
    return int(config["periods"] * config["code_length"] * step / 4) + 80


def delivered(segment):
    return [chip for _, chips in segment.outputs for chip in chips]


def pairs_around(segment, cycle, before, after):
    """Whether every cycle in [cycle - before, cycle + after] delivered two chips."""
    counts = {number: len(chips) for number, chips in segment.outputs}
    return all(counts.get(number, 0) == 2 for number in range(cycle - before, cycle + after + 1))


@cocotb.test()
async def test_passthrough(dut):
    """Step 2.0 and phase 0 in shared-reference mode pass samples 2k and 2k+1 bit for bit."""
    rng = random.Random(11)
    bench = ResamplerBench(dut, watchdog_cycles=5000)
    bench.watch_occupancy = True
    await bench.start()
    bench.set_config(mode=0, code_length=31, periods=3, timing_step=STEP_TWO, timing_phase=0)
    bench.enable = 1
    source = BeatSource(rng, full_scale=True)
    await run_beats(bench, source, 600)
    await drain(bench, source, drain_cycles(bench.config))

    segment = bench.segments[-1]
    report(bench.scoreboard().check())
    check_stream(bench)
    assert not segment.events["slip"], "slip at step 2.0"

    # Direct check against the raw samples, independent of the filter arithmetic
    samples = [sample for record in segment.cycles if record["beat"]
               for sample in record["beat"]["samples"]]
    chips = delivered(segment)
    first = segment.events["start"][0][1]
    run_beat = next(record["beat"] for record in segment.cycles if record["beat"])
    assert first["timestamp"] == run_beat["time_stamp"], "capture 0 does not start on sample 0"
    for k, chip in enumerate(chips):
        assert (chip["ontime"]["i"], chip["ontime"]["q"]) == samples[2 * k], f"chip {k} on-time"
        assert (chip["midchip"]["i"], chip["midchip"]["q"]) == samples[2 * k + 1], f"chip {k} mid"
        assert chip["bin"] == k % 31
    assert len(chips) >= 1000
    assert max(segment.occupancy) <= 2, f"occupancy {max(segment.occupancy)} at step 2.0"


@cocotb.test()
async def test_random_steps(dut):
    """Random steps from 1.5 to 7.9 samples and random phases, bit-exact against the reference."""
    rng = random.Random(23)
    bench = ResamplerBench(dut, watchdog_cycles=40000)
    await bench.start()
    source = BeatSource(rng, full_scale=True, clip_rate=0.2)
    steps = [int(1.5 * ONE) + 1, int(7.9 * ONE), STEP_TWO + 12345]
    steps += [rng.randint(int(1.5 * ONE), int(7.9 * ONE)) for _ in range(5)]
    for step in steps:
        bench.set_config(mode=0, code_length=rng.choice((15, 16, 31, 40, 63)),
                         periods=rng.randint(1, 3), timing_step=step,
                         timing_phase=rng.randint(0, ONE - 1))
        bench.enable = 1
        await run_beats(bench, source, 260)
        await drain(bench, source, drain_cycles(bench.config))
    scoreboard = bench.scoreboard()
    report(scoreboard.check())
    assert check_stream(bench) > 0, "no tracking chip inside an ended capture was checked"
    gaps, clips, _ = scoreboard.expected_beat_events()
    segment = bench.segments[-1]
    assert [(event["tag"], event["count"]) for _, event in segment.events["clip"]] == clips
    assert len(scoreboard.captures) >= 10
    assert any(capture.slipped for capture in scoreboard.captures), "no slip below step 2"


@cocotb.test()
async def test_offsets(dut):
    """Offsets of 0, +/-40 and +/-200 ppm from an empty buffer: exact values and no slip."""
    rng = random.Random(37)
    bench = ResamplerBench(dut, watchdog_cycles=40000)
    await bench.start()
    source = BeatSource(rng)
    for ppm in (0, 40, 200, -40, -200):
        bench.set_config(mode=0, code_length=127, periods=6, timing_step=step_from_ppm(ppm),
                         timing_phase=rng.randint(0, ONE - 1))
        bench.enable = 1
        await run_beats(bench, source, 1800)
        await drain(bench, source, drain_cycles(bench.config))
    segment = bench.segments[-1]
    report(bench.scoreboard().check())
    check_stream(bench)
    assert not segment.events["slip"], "slip with a buffer that never filled"


async def offset_slips(dut, ppm, cycles, seed):
    """A full buffer at a negative offset slips whole units once per extra chip.

    An open capture at step 1.5 fills the buffer first, which is where a long capture at this
    offset would be after some 400,000 cycles, and the new run starts at phase 0, so its first
    beat already carries a third chip.
    """
    rng = random.Random(seed)
    bench = ResamplerBench(dut, watchdog_cycles=cycles + 2000)
    await bench.start()
    source = BeatSource(rng)
    bench.set_config(mode=0, code_length=1000, periods=1, timing_step=int(1.5 * ONE),
                     timing_phase=0)
    bench.enable = 1
    await run_beats(bench, source, 150)
    bench.set_config(mode=0, code_length=127, periods=200, timing_step=step_from_ppm(ppm),
                     timing_phase=0)
    await run_beats(bench, source, cycles)
    await drain(bench, source, 0)
    bench.set_config(periods=1)
    bench.enable = 0
    for _ in range(80):
        await bench.step(source.beat(bench.cycle))
    segment = bench.segments[-1]
    scoreboard = bench.scoreboard()
    scoreboard.cut_short = True
    report(scoreboard.check())
    first_tag = segment.events["start"][0][1]["tag"]
    offset_run_slips = [(cycle, slip) for cycle, slip in segment.events["slip"]
                        if slip["tag"] != first_tag]
    assert offset_run_slips, f"no slip at {ppm} ppm with a full buffer"
    for cycle, slip in offset_run_slips:
        assert pairs_around(segment, cycle, 6, 6), f"slip at cycle {cycle} with the buffer not full"
    return segment, scoreboard


@cocotb.test()
async def test_offset_slips_minus_200(dut):
    """-200 ppm on a full buffer: a slip every 2,500 cycles, every chip accounted for."""
    segment, _ = await offset_slips(dut, -200, 5200, 41)
    first_tag = segment.events["start"][0][1]["tag"]
    late = [cycle for cycle, slip in segment.events["slip"] if slip["tag"] != first_tag]
    assert len(late) >= 2 and late[-1] - late[0] > 2000, f"slips at {late}"


@cocotb.test()
async def test_offset_slips_minus_40(dut):
    """-40 ppm on a full buffer: the extra chip of the first beat slips a unit."""
    await offset_slips(dut, -40, 1500, 43)


@cocotb.test()
async def test_slips_every_bin(dut):
    """Slips at every bin position of odd and even N, at period and capture boundaries."""
    rng = random.Random(53)
    bench = ResamplerBench(dut, watchdog_cycles=60000)
    await bench.start()
    source = BeatSource(rng)
    for code_length in (15, 16):
        seen = set()
        for periods, step in ((1, 1.82), (2, 1.86), (1, 1.79), (3, 1.9)):
            bench.set_config(mode=0, code_length=code_length, periods=periods,
                             timing_step=int(step * ONE), timing_phase=rng.randint(0, ONE - 1))
            bench.enable = 1
            await run_beats(bench, source, 1400, gap_rate=0.01, rng=rng)
            await drain(bench, source, drain_cycles(bench.config))
        scoreboard = bench.scoreboard()
        report(scoreboard.check())
        for cycle, slip in bench.segments[-1].events["slip"]:
            capture = [c for c in scoreboard.captures if c.tag == slip["tag"]
                       and c.start_cycle < cycle][-1]
            last_period = capture.periods_done is not None and \
                slip["period"] == capture.periods_done - 1
            seen.add((slip["bin"], slip["period"] == 0, last_period))
        bins = {entry[0] for entry in seen}
        firsts = {unit_of(b, code_length)[0] for b in range(code_length)}
        assert bins == firsts, f"N={code_length}: units never slipped {sorted(firsts - bins)}"
        assert (0, True, False) in seen or (0, True, True) in seen, "no slip on a capture start"
        assert any(entry[0] == 0 and not entry[1] for entry in seen), \
            "no slip at a period boundary inside a capture"
        end_unit = unit_of(code_length - 1, code_length)[0]
        assert any(entry[0] == end_unit and entry[2] for entry in seen), \
            "no slip of a capture's last unit"
        bench.segments[-1].outputs.clear()
        await bench.reset()


@cocotb.test()
async def test_capture_control(dut):
    """Captures of P periods, tags, P changes, drop without a tag, end request, abort, stop."""
    rng = random.Random(61)
    bench = ResamplerBench(dut, watchdog_cycles=20000)
    await bench.start()
    source = BeatSource(rng)
    code_length = 31
    bench.set_config(mode=0, code_length=code_length, periods=2, timing_step=STEP_TWO,
                     timing_phase=0)
    bench.enable = 1
    segment = bench.segments[-1]
    phase = {"starts": 0, "dropped_at": None, "end_request_at": None, "abort_at": None}
    pending = {}

    # Control takes P into the context in the cycle it sees a start, so a new P set from
    # the next cycle on belongs to the following capture.
    def control(index):
        starts = len(segment.events["start"])
        if starts != phase["starts"]:
            phase["starts"] = starts
            pending[index + 1] = {1: 1, 2: 3, 3: 4}.get(starts, 2)
            if starts == 3:
                bench.tag_valid = 0
        if index in pending:
            bench.set_config(periods=pending.pop(index))
        if segment.events["dropped"] and phase["dropped_at"] is None:
            phase["dropped_at"] = segment.events["dropped"][0][0]
            bench.tag_valid = 1
        if starts == 5 and phase["end_request_at"] is None:
            phase["end_request_at"] = index + 40
        if index == phase["end_request_at"]:
            bench.end_request = 1
        if starts == 7 and phase["abort_at"] is None:
            phase["abort_at"] = index + 25
        if index == phase["abort_at"]:
            bench.abort = 1
            bench.enable = 0
        if phase["abort_at"] is not None and index == phase["abort_at"] + 60:
            bench.enable = 1
            pending[index + 1] = 3
        if phase["abort_at"] is not None and index == phase["abort_at"] + 100:
            bench.enable = 0

    await run_beats(bench, source, 1400, hook=control)
    await drain(bench, source, 200)
    scoreboard = bench.scoreboard()
    report(scoreboard.check())
    captures = scoreboard.captures
    done = [capture.periods_done for capture in captures]
    assert done[:3] == [2, 1, 3], f"periods done {done}"
    assert len(segment.events["dropped"]) == 1
    # The dropped capture ran its P = 4 periods right after capture 2
    assert captures[3].first == captures[2].first + 3 * code_length + 4 * code_length, \
        "capture after the drop does not start P periods later"
    assert captures[3].tag != captures[2].tag
    ended_early = [capture for capture in captures if capture.periods_done is not None
                   and capture.periods_done < capture.periods]
    assert len(ended_early) == 1, f"end request: {done}"
    request = phase["end_request_at"]
    assert request + 2 <= ended_early[0].end_cycle <= request + code_length // 2 + 6
    aborted = [capture for capture in captures if capture.aborted]
    assert len(aborted) == 1, "abort did not close exactly one capture"
    report_cycle = aborted[0].abort_cycle
    assert phase["abort_at"] < report_cycle <= phase["abort_at"] + 4, \
        f"abort at cycle {phase['abort_at']} reported at {report_cycle}"
    assert report_cycle >= aborted[0].start_cycle
    last_chip_cycle = max(cycle for cycle, chips in segment.outputs
                          if any(chip["tag"] == aborted[0].tag for chip in chips)
                          and cycle > aborted[0].start_cycle)
    assert last_chip_cycle <= phase["abort_at"] + 6, "chips numbered after the abort delivered"
    # Enable rises again 60 cycles after the abort with no new run start. A run is armed only
    # by its run-start beat, so no capture may start until the next run.
    after = [capture for capture in captures if capture.start_cycle > phase["abort_at"]]
    assert not after, "a capture started with no run start after the abort"


@cocotb.test()
async def test_gaps_and_clips(dut):
    """Sample gaps and clip counts reach the capture that owns the beat."""
    rng = random.Random(71)
    bench = ResamplerBench(dut, watchdog_cycles=20000)
    await bench.start()
    source = BeatSource(rng, full_scale=True, clip_rate=0.3)
    bench.set_config(mode=0, code_length=31, periods=2, timing_step=STEP_TWO,
                     timing_phase=ONE // 2 + 12345)
    bench.enable = 1
    await run_beats(bench, source, 2000, gap_rate=0.05, rng=rng)
    await drain(bench, source, drain_cycles(bench.config))
    scoreboard = bench.scoreboard()
    report(scoreboard.check())
    gaps, clips, _ = scoreboard.expected_beat_events()
    segment = bench.segments[-1]
    assert [event["tag"] for _, event in segment.events["gap"]] == gaps
    assert [(event["tag"], event["count"]) for _, event in segment.events["clip"]] == clips
    assert len(gaps) > 20 and len(clips) > 100
    farrow_clamps = sum(chip.clamps for chip in scoreboard.chips)
    assert farrow_clamps > 0, "the Farrow clamp was never exercised"
    saturated = [beat for beat in scoreboard.reference.beats
                 if beat.clip_count + sum(chip.clamps for chip in beat.chips) > 31]
    assert saturated, "no beat saturated the clip count"


@cocotb.test()
async def test_tracking_corrections(dut):
    """Tracking mode with a bin offset, and rate and phase corrections from the loop inputs."""
    rng = random.Random(83)
    bench = ResamplerBench(dut, watchdog_cycles=20000)
    await bench.start()
    source = BeatSource(rng)
    bench.set_config(mode=1, code_length=24, periods=2, bin_offset=7,
                     timing_step=STEP_TWO + 4000, timing_phase=rng.randint(0, ONE - 1))
    bench.enable = 1
    updates = {50: (3000, 0), 51: (3000, ONE // 5), 200: (-90000, -(ONE // 3)),
               330: (-90000, ONE // 2 - 1), 331: (0, 12345), 500: (70000, -(ONE // 2))}

    def corrections(index):
        if index in updates:
            rate, phase = updates[index]
            bench.update = {"rate": rate, "phase": phase}

    await run_beats(bench, source, 1200, gap_rate=0.1, rng=rng, hook=corrections)
    # A phase correction with no beat to take it waits for the next beat
    bench.update = {"rate": 0, "phase": ONE // 4}
    await bench.step(None)
    await bench.step(None)
    await run_beats(bench, source, 200, run_start=False)
    await drain(bench, source, drain_cycles(bench.config))
    scoreboard = bench.scoreboard()
    report(scoreboard.check())
    check_stream(bench)
    chips = delivered(bench.segments[-1])
    assert chips[0]["bin"] == 0 and scoreboard.captures[0].first == 24 - 7


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset while beats flow, then a run start in the first cycle after reset."""
    rng = random.Random(97)
    bench = ResamplerBench(dut, watchdog_cycles=20000)
    await bench.start()
    source = BeatSource(rng)
    bench.set_config(mode=0, code_length=40, periods=3, timing_step=int(1.93 * ONE),
                     timing_phase=rng.randint(0, ONE - 1))
    bench.enable = 1
    await run_beats(bench, source, 500)
    first = bench.segments[-1]
    await bench.reset(cycles=4)
    bench.set_config(code_length=33, periods=2, timing_step=STEP_TWO - 77777)
    await run_beats(bench, source, 600)
    await drain(bench, source, drain_cycles(bench.config))

    before = bench.scoreboard(first)
    before.cut_short = True
    report(before.check())
    check_stream(bench, first, cut_short=True)
    report(bench.scoreboard().check())
    check_stream(bench)
    second = bench.segments[-1]
    assert second.cycles[0]["beat"]["run_start"], "first cycle after reset had no run start"
    assert second.events["start"], "no capture after reset"
    assert len(delivered(second)) > 900


@cocotb.test()
async def test_shared_reference_long(dut):
    """A long back-to-back shared-reference run never slips and holds at most one pair."""
    rng = random.Random(101)
    bench = ResamplerBench(dut, watchdog_cycles=30000)
    bench.watch_occupancy = True
    await bench.start()
    source = BeatSource(rng)
    bench.set_config(mode=0, code_length=63, periods=4, timing_step=STEP_TWO, timing_phase=0)
    bench.enable = 1
    await run_beats(bench, source, 16000)
    await drain(bench, source, drain_cycles(bench.config))
    segment = bench.segments[-1]
    report(bench.scoreboard().check())
    check_stream(bench)
    assert not any(chip["aligned"] for _, chips in segment.tracking for chip in chips)
    assert not segment.events["slip"]
    assert max(segment.occupancy) <= 2, f"occupancy reached {max(segment.occupancy)}"
    first = segment.outputs[0][0]
    counts = {cycle: len(chips) for cycle, chips in segment.outputs}
    assert all(counts.get(cycle) == 2 for cycle in range(first, first + 15990)), \
        "the buffer did not deliver two chips every cycle"
    assert len(segment.events["start"]) >= 120


# Beats from the alignment pulse to capture enable, more than the pipeline from the port to the
# numberer, so that no capture is open when the aligned beat is numbered, as in RUN
ENABLE_AFTER_ALIGN = 40


def alignment_of(phase, code_length):
    """The specification's alignment for an acquired half-chip phase p."""
    return {"half_sample": phase % 2, "bin_delta": (code_length - phase // 2) % code_length}


async def aligned_run(bench, source, beats, align_at, align, enable_at, gap_at_align=False):
    """A tracking run: run start, an alignment pulse, then captures enabled as in RUN."""
    bench.enable = 0
    for index in range(beats):
        if index == align_at and align is not None:
            bench.align = align
        if index == enable_at:
            bench.enable = 1
        if index == align_at and gap_at_align:
            await bench.step(None)
        await bench.step(source.beat(bench.cycle, index == 0))


def code_chip_under(reference, chip, phase, code_length):
    """Code chip under a chip's on-time instant for acquired phase p, from the sample index.

    Samples count from the run-start beat over valid beats, and code chip 0 begins at every
    sample n with n mod 2N = p.
    """
    run = reference.runs[chip.run]
    assert chip.instant % ONE == 0, "instant off the sample grid"
    sample = 4 * (chip.beat - run.first_beat) + (chip.instant >> 32)
    return ((sample - phase) // 2) % code_length


@cocotb.test()
async def test_alignment(dut):
    """Acquired alignments at step 2.0: half_sample 0 and 1, bin deltas, a pulse in a gap, a
    pulse dropped by a run start, and the bins the specification promises."""
    rng = random.Random(107)
    bench = ResamplerBench(dut, watchdog_cycles=20000)
    await bench.start()
    source = BeatSource(rng)
    code_length = 31
    offset = 5
    bench.set_config(mode=1, code_length=code_length, periods=2, bin_offset=offset,
                     timing_step=STEP_TWO, timing_phase=0)
    # (phase p, beat of the pulse, pulse in a gap cycle)
    cases = [(37, 30, False), (20, 41, True), (0, 25, False), (2 * code_length - 1, 33, True),
             (13, 1, False)]
    for phase, align_at, gap in cases:
        await aligned_run(bench, source, 420, align_at, alignment_of(phase, code_length),
                          enable_at=align_at + ENABLE_AFTER_ALIGN, gap_at_align=gap)
        await drain(bench, source, drain_cycles(bench.config))

    # A pulse in a gap whose next beat starts a run is dropped with the old run
    bench.align = alignment_of(9, code_length)
    await bench.step(None)
    await aligned_run(bench, source, 300, None, None, enable_at=10)
    await drain(bench, source, drain_cycles(bench.config))

    segment = bench.segments[-1]
    scoreboard = bench.scoreboard()
    report(scoreboard.check())
    check_stream(bench)
    reference = scoreboard.reference
    assert len(reference.runs) == len(cases) + 1

    for run, (phase, align_at, _) in zip(reference.runs, cases):
        aligned = [chip for chip in run.chips if chip.aligned]
        assert aligned and aligned[0].k > 0, f"run {run.index}: no alignment taken"
        assert all(chip.aligned for chip in run.chips[aligned[0].k:])
        taken = [beat for beat in reference.beats if beat.align is not None
                 and beat.index >= run.first_beat and beat.chips and beat.chips[0].run == run.index]
        assert len(taken) == 1 and aligned[0].beat == taken[0].index
        assert taken[0].align == (phase % 2, (code_length - phase // 2) % code_length)
        for chip in aligned:
            want = code_chip_under(reference, chip, phase, code_length)
            assert chip.code_phase == want, \
                f"run {run.index} chip {chip.k}: code phase {chip.code_phase}, chip {want} under it"
            assert chip.bin == (want + offset) % code_length
    last = reference.runs[-1]
    assert not any(chip.aligned for chip in last.chips), "a dropped alignment was applied"
    assert all(chip.code_phase == chip.k % code_length for chip in last.chips)

    # Captures run on the aligned bins
    runs_with_captures = {capture.run for capture in scoreboard.captures}
    assert runs_with_captures == set(range(len(cases) + 1)), f"captures in {runs_with_captures}"
    assert all(capture.periods_done == 2 for capture in scoreboard.captures)
    gap_cycles = [number for number, record in enumerate(segment.cycles)
                  if record["align"] is not None and record["beat"] is None]
    assert len(gap_cycles) == 3, f"pulses in gap cycles: {gap_cycles}"

    # Run periods go on across the alignment, counting the bin-0 chips as numbered
    errors, checked = check_run_periods(reference, segment.tracking)
    report(errors)
    assert checked > 1000
    crossed = []
    for run in reference.runs[:len(cases)]:
        first = next(chip for chip in run.chips if chip.aligned)
        before = run.chips[first.k - 1].bin
        if first.bin <= before and first.bin != (before + 1) % code_length:
            crossed.append(run.index)
    assert crossed, "no alignment shifted the bins across bin 0"


@cocotb.test()
async def test_alignment_offsets(dut):
    """Alignments at +/-200 ppm, with beats of one and of three chips after them. The tracking
    copy carries every chip and the captures run on the aligned bins."""
    rng = random.Random(109)
    bench = ResamplerBench(dut, watchdog_cycles=20000)
    await bench.start()
    source = BeatSource(rng)
    code_length = 63
    # (ppm, first instant, p, beat of the pulse, pulse in a gap cycle)
    cases = [
        # The half-sample move lifts the instant past S - 2 at once: a beat of one chip
        (200, ONE - 5000, 77, 20, False),
        # The instant falls below 4 - 2S some 40 beats in: a beat of three chips
        (-200, int(0.033 * ONE), 96, 20, False),
        (-200, 1000, 125, 10, True),
        (200, rng.randint(0, ONE - 1), 4, 15, True),
    ]
    for ppm, first, phase, align_at, gap in cases:
        bench.set_config(mode=1, code_length=code_length, periods=3,
                         bin_offset=rng.randint(0, code_length - 1),
                         timing_step=step_from_ppm(ppm), timing_phase=first)
        await aligned_run(bench, source, 900, align_at, alignment_of(phase, code_length),
                          enable_at=align_at + ENABLE_AFTER_ALIGN, gap_at_align=gap)
        await drain(bench, source, drain_cycles(bench.config))

    scoreboard = bench.scoreboard()
    report(scoreboard.check())
    check_stream(bench)
    reference = scoreboard.reference
    widths = {(len(beat.chips), beat.chips[0].aligned) for beat in reference.complete_beats()}
    assert (1, True) in widths, f"no aligned beat of one chip: {sorted(widths)}"
    assert (3, True) in widths, f"no aligned beat of three chips: {sorted(widths)}"
    assert {capture.run for capture in scoreboard.captures} == set(range(len(cases)))
    assert not bench.segments[-1].events["slip"]
