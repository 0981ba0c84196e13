"""Tests of the resampler's scrambled-capture pattern against the pattern reference."""

import random

import cocotb

from pattern_reference import PatternReference, expected_stream, in_span, pattern, slot_index
from resampler_bench import STEP_TWO, BeatSource, ResamplerBench
from resampler_reference import ONE, Scoreboard

CODE_LENGTH = 63
LATENCY = 11
PERIODIC = 0
SCRAMBLED = 1


def report(errors):
    assert not errors, "\n".join(errors[:20])


class Run:
    """A shared-reference run at step 2.0: beat c carries chips 2(c - first) and one more."""

    def __init__(self, bench, source):
        self.bench = bench
        self.source = source
        self.first = None

    async def beats(self, cycles, hook=None):
        for _ in range(cycles):
            start = self.first is None
            if start:
                self.first = self.bench.cycle
            if hook is not None:
                hook(self)
            await self.bench.step(self.source.beat(self.bench.cycle, start))

    def period_seen(self, cycle=None):
        """Run period of the chips that the numberer takes in a cycle, and the chip's bin."""
        cycle = self.bench.cycle if cycle is None else cycle
        k = 2 * (cycle - LATENCY - self.first)
        return k // CODE_LENGTH, k % CODE_LENGTH

    async def to_mid_period(self):
        """Step to a cycle whose numbered chips lie mid-period, far from every bin 0."""
        while not 28 <= self.period_seen(self.bench.cycle + 1)[1] <= 34:
            await self.beats(1)


async def start_bench(dut, seed, cycles, pattern_set, periods=2, code_length=CODE_LENGTH):
    bench = ResamplerBench(dut, watchdog_cycles=cycles)
    bench.watch_pattern = True
    await bench.start()
    bench.set_config(mode=0, code_length=code_length, periods=periods, timing_step=STEP_TWO,
                     timing_phase=0, scramble=pattern_set)
    bench.enable = 1
    return bench, BeatSource(random.Random(seed))


async def finish(bench, run, cycles=None):
    """Stop enabling captures mid-period and let every open capture leave."""
    await run.to_mid_period()
    bench.enable = 0
    await run.beats(cycles or 40 * CODE_LENGTH)


def events_in_order(segment):
    """Capture starts and drops as control sees them, oldest first."""
    merged = [(cycle, "start", event) for cycle, event in segment.events["start"]]
    merged += [(cycle, "drop", event) for cycle, event in segment.events["dropped"]]
    return sorted(merged, key=lambda item: item[0])


def check_pattern(bench, plan, slipped_events=True):
    """Starts, drops, ends, live starts, the chip pair and the tracking copy against the plan."""
    segment = bench.segments[-1]
    reference = bench.reference()
    scoreboard = Scoreboard(reference, segment.outputs, segment.events, segment.periods_at)
    errors = []
    planned = plan.captures

    # Starts and drops, in order, with their kinds and positions
    order = events_in_order(segment)
    if len(order) < len(planned):
        errors.append(f"{len(order)} starts and drops, {len(planned)} captures planned")
    started = {}
    for index, (capture, (cycle, what, event)) in enumerate(zip(planned, order)):
        if what != ("start" if capture.context else "drop"):
            errors.append(f"capture {index} ({capture.kind} at chip {capture.first}): {what} "
                          f"at cycle {cycle}, context {capture.context} planned")
            break
        if what == "start":
            chip = scoreboard.run_of_time(event["timestamp"])
            got = (chip.run, chip.k) if chip else None
            kind = "scrambled" if event["kind"] else "periodic"
            if got != (capture.run, capture.first) or kind != capture.kind or \
                    event["position"] != capture.position:
                errors.append(f"capture {index}: start on {got} {kind} position "
                              f"{event['position']}, planned {(capture.run, capture.first)} "
                              f"{capture.kind} position {capture.position}")
                break
            started[index] = (cycle, event["tag"])
    report(errors)

    # Ends of the captures with a context
    ends = [event["periods_done"] for _, event in segment.events["end"]]
    wanted = [c.periods_done for c in planned if c.context]
    if ends[:len(wanted)] != wanted:
        errors.append(f"periods done {ends[:len(wanted)]}, planned {wanted}")

    # Live starts: every scrambled capture, kept or not
    live = [(event["position"], event["no_context"], event["code_length"],
             event["window_start"], event["burst_chips"]) for _, event in segment.live_starts]
    wanted = []
    for capture in planned:
        if capture.kind == "scrambled":
            scramble = bench.config["scramble"]
            wanted.append((capture.position, int(not capture.context),
                           reference.runs[capture.run].code_length, scramble["window_start"],
                           scramble["burst_chips"]))
    if live[:len(wanted)] != wanted:
        errors.append(f"live starts {live[:len(wanted)]}, planned {wanted}")
    report(errors)

    # Chips on the pair, with the slips that were logged for a capture with a context
    slipped = {}
    if slipped_events:
        # Slips of captures after the plan's end are left out
        every_start = [(cycle, event["tag"], index) for index, (cycle, what, event)
                       in enumerate(order) if what == "start"]
        for cycle, slip in segment.events["slip"]:
            owners = [index for start_cycle, tag, index in every_start
                      if tag == slip["tag"] and start_cycle < cycle]
            if not owners:
                errors.append(f"slip at cycle {cycle} names no capture")
                continue
            if owners[-1] >= len(planned):
                continue
            capture = planned[owners[-1]]
            length = reference.runs[capture.run].code_length
            k = capture.first + slip["period"] * length + slip["bin"]
            size = 1 if length % 2 and slip["bin"] == length - 1 else 2
            slipped.setdefault(owners[-1], set()).update(range(k, k + size))
    stream = expected_stream(plan, reference, slipped)
    pairs = segment.pairs
    index = 0
    spare = 0
    for cycle, got, where in pairs:
        if index >= len(stream):
            break
        want = stream[index]
        capture = planned[want["capture"]]
        chip = want["chip"]
        if got["capture_end"] and got["ontime"] == {"i": 0, "q": 0} and \
                got["midchip"] == {"i": 0, "q": 0} and index > 0 and \
                stream[index - 1]["capture"] != want["capture"] and \
                want["capture"] - 1 in slipped:
            # A spare end entry of the previous capture, whose last unit slipped
            spare += 1
            continue
        flags = (got["scrambled"], got["no_context"], where)
        wanted_flags = (int(capture.kind == "scrambled"), int(not capture.context),
                        "live" if capture.kind == "scrambled" else "accumulator")
        values = (got["bin"], (got["ontime"]["i"], got["ontime"]["q"]),
                  (got["midchip"]["i"], got["midchip"]["q"]))
        wanted_values = (chip.bin, chip.ontime, chip.midchip)
        marks = (got["capture_start"], got["period_start"])
        wanted_marks = (int(want["start"]), int(want["period_start"]))
        tag_ok = not capture.context or got["tag"] == started[want["capture"]][1]
        end_ok = got["capture_end"] == int(want["end"]) or \
            (want["end"] and want["capture"] in slipped)
        if flags != wanted_flags or values != wanted_values or marks != wanted_marks or \
                not tag_ok or not end_ok:
            errors.append(f"cycle {cycle}: chip {index} of the stream, capture "
                          f"{want['capture']} ({capture.kind}) chip {chip.k}: got {flags} "
                          f"{values} marks {marks} end {got['capture_end']} tag {got['tag']}, "
                          f"expected {wanted_flags} {wanted_values} marks {wanted_marks} "
                          f"end {int(want['end'])}")
            break
        want["cycle"] = cycle
        index += 1
    if index < len(stream) and not errors:
        errors.append(f"{index} of {len(stream)} planned chips left the buffer")
    report(errors)

    # Every live start leads its capture's first chip by at least three cycles
    firsts = [entry["cycle"] for entry in stream[:index]
              if entry["start"] and planned[entry["capture"]].kind == "scrambled"]
    for (cycle, _), first in zip(segment.live_starts, firsts):
        if first - cycle < 3:
            errors.append(f"live start at cycle {cycle}, first chip at cycle {first}")
    report(errors)

    # Tracking copy: run period, pattern and capture of every chip
    owner = {}
    for number, capture in enumerate(planned):
        for k in capture.chips:
            owner[(capture.run, k)] = (number, capture)
    checked = 0
    for (cycle, got), beat in zip(segment.tracking, reference.complete_beats()):
        for lane, (chip_got, chip) in enumerate(zip(got, beat.chips)):
            period = plan.run_period(chip.run, chip.k) if (chip.run, chip.k) in plan.periods \
                else None
            if period is None:
                continue
            number, capture = owner.get((chip.run, chip.k), (None, None))
            if capture is not None and capture.context:
                mark = {"valid": 1, "tag": started[number][1]}
            else:
                mark = None
            got_mark = chip_got["capture"] if chip_got["capture"]["valid"] else None
            wanted = (period % 256, int(plan.scrambled_period(chip.run, period)), mark)
            seen = (chip_got["run_period_low"], chip_got["scrambled"], got_mark)
            if seen != wanted:
                errors.append(f"cycle {cycle} lane {lane}: run {chip.run} chip {chip.k} "
                              f"tracking {seen}, expected {wanted}")
                break
            checked += 1
        if errors:
            break
    report(errors)
    assert checked > 100, "too few tracking chips checked"
    return stream, slipped


@cocotb.test()
async def test_pattern_counts(dut):
    """A = 0, 1 and 3 from an anchor ahead of the run start: kinds, cuts, lengths, positions."""
    bench = None
    for count, seed in ((0, 3), (1, 5), (3, 7)):
        scramble = pattern(count, 2, 10, CODE_LENGTH, 2, anchor=3)
        if bench is None:
            bench, source = await start_bench(dut, seed, 60000, scramble)
        else:
            bench.set_config(scramble=scramble)
            bench.enable = 1
            await bench.reset()
        run = Run(bench, source)
        await run.beats(scramble["pattern_periods"] * 4 * CODE_LENGTH // 2 + 200)
        await finish(bench, run)
        plan = PatternReference(bench.reference(), bench.segments[-1].cycles)
        check_pattern(bench, plan)
        kinds = [c.kind for c in plan.captures]
        scrambled = [c for c in plan.captures if c.kind == "scrambled"]
        assert len(scrambled) >= 3, f"A = {count}: {kinds}"
        assert [c.position for c in scrambled] == \
            [m * scramble["burst_chips"] for m in range(len(scrambled))]
        assert all(c.periods_done == 4 for c in scrambled), "scrambled length not P_S + G"
        if count:
            # The periodic capture of periods 2 and 3 is cut at the slot of period 3
            assert plan.captures[1].kind == "periodic" and plan.captures[1].periods_done == 1
            between = kinds[kinds.index("scrambled") + 1:]
            assert between[:count] == ["periodic"] * count
        else:
            assert kinds[2:] == ["scrambled"] * (len(kinds) - 2)


@cocotb.test()
async def test_anchor_commits(dut):
    """Anchors committed mid-run ahead of, at and behind the current run period."""
    base = pattern(1, 1, 0, CODE_LENGTH, 3, anchor=0, enable=0)
    bench, source = await start_bench(dut, 11, 80000, base, periods=3)
    run = Run(bench, source)
    await run.beats(12 * CODE_LENGTH // 2)
    commits = []
    for where in ("ahead", "current", "behind"):
        await run.to_mid_period()
        current, _ = run.period_seen()
        period = base["pattern_periods"]
        anchor = {"ahead": current + 3, "current": current,
                  "behind": max(0, current - 2 * period - 1)}[where]
        bench.set_config(scramble=pattern(1, 1, 0, CODE_LENGTH, 3, anchor=anchor))
        commits.append((where, current, anchor))
        await run.beats(4 * period * CODE_LENGTH // 2)
    await finish(bench, run)
    plan = PatternReference(bench.reference(), bench.segments[-1].cycles)
    check_pattern(bench, plan)
    scrambled = [c for c in plan.captures if c.kind == "scrambled"]
    assert len(scrambled) >= 6, f"{commits}: {[c.kind for c in plan.captures]}"
    bursts = pattern(1, 1, 0, CODE_LENGTH, 3, 0)["burst_chips"]
    # Each commit restarts m: the first slot after "current" and "behind" has m > 0
    for where, current, anchor in commits:
        first = next(c for c in scrambled if c.period > current)
        m = (first.period - anchor) // base["pattern_periods"]
        assert first.position == m * bursts, f"{where}: position {first.position}, m = {m}"
        if where == "ahead":
            assert m == 0
        else:
            assert m >= 1, f"{where}: slot of the current period started"


@cocotb.test()
async def test_no_context_positions(dut):
    """A scrambled capture with no context still runs, and positions go on across it."""
    scramble = pattern(1, 1, 20, CODE_LENGTH, 2, anchor=2)
    bench, source = await start_bench(dut, 13, 60000, scramble)
    run = Run(bench, source)
    refused = []

    def control(state):
        # Control has no context from mid-period before the second and the fourth slot to
        # mid-period after them
        period, bin_index = state.period_seen(bench.cycle + 1)
        chip = period * CODE_LENGTH + bin_index
        slots = [scramble["anchor"] + m * scramble["pattern_periods"] for m in (1, 3)]
        near = any(abs(chip - slot * CODE_LENGTH) < 30 for slot in slots)
        bench.tag_valid = 0 if near else 1
        if near:
            refused.append(period)

    await run.beats(6 * scramble["pattern_periods"] * CODE_LENGTH // 2, hook=control)
    bench.tag_valid = 1
    await finish(bench, run)
    plan = PatternReference(bench.reference(), bench.segments[-1].cycles)
    stream, _ = check_pattern(bench, plan)
    scrambled = [c for c in plan.captures if c.kind == "scrambled"]
    assert [c.context for c in scrambled[:5]] == [True, False, True, False, True], \
        [(c.period, c.context) for c in scrambled]
    assert [c.position for c in scrambled] == \
        [m * scramble["burst_chips"] for m in range(len(scrambled))]
    assert refused
    assert any(not plan.captures[entry["capture"]].context for entry in stream)
    segment = bench.segments[-1]
    no_context_chips = [chip for _, chip, where in segment.pairs if chip["no_context"]]
    assert no_context_chips and all(chip["scrambled"] for chip in no_context_chips)


@cocotb.test()
async def test_keystream_next(dut):
    """The next slot's position for the keystream: after a load, and at every slot start."""
    scramble = pattern(1, 2, 0, CODE_LENGTH, 2, anchor=4)
    bench, source = await start_bench(dut, 17, 60000, scramble)
    bench.scramble_next = dict(scramble)
    run = Run(bench, source)
    await run.beats(3 * scramble["pattern_periods"] * CODE_LENGTH // 2)
    segment = bench.segments[-1]

    # A load of a new set for the next capture: valid within 40 cycles at its next slot
    await run.to_mid_period()
    current, _ = run.period_seen()
    moved = pattern(1, 2, 0, CODE_LENGTH, 2, anchor=current - 3)
    load_cycle = len(segment.cycles)
    bench.scramble_next = dict(moved)
    bench.scramble_load = 1
    await run.beats(60)
    upcoming = current + 1
    m = -(-(upcoming - moved["anchor"]) // moved["pattern_periods"])
    wanted = m * moved["burst_chips"]
    after = segment.keystream[load_cycle + 1:load_cycle + 41]
    settled = [index for index, value in enumerate(after)
               if value == {"valid": 1, "position": wanted}]
    assert settled, f"no position {wanted} within 40 cycles of the load: {after}"
    assert all(value == {"valid": 1, "position": wanted} for value in after[settled[0]:]), after
    assert all(not value["valid"] or value["position"] == wanted for value in after)

    # Back to the set in force: the keystream shows each live start's own position in the
    # start's cycle and the next one, and moves on by P_S N before the next slot
    await run.to_mid_period()
    bench.scramble_next = dict(scramble)
    bench.scramble_load = 1
    first_live = len(segment.live_starts)
    await run.beats(4 * scramble["pattern_periods"] * CODE_LENGTH // 2)
    starts = segment.live_starts[first_live:]
    assert len(starts) >= 3
    for cycle, start in starts:
        for offset in (0, 1):
            assert segment.keystream[cycle + offset] == {"valid": 1, "position":
                                                         start["position"]}, \
                f"keystream at cycle {cycle + offset}: {segment.keystream[cycle + offset]}"
        later = segment.keystream[cycle + 2:cycle + CODE_LENGTH]
        assert {"valid": 1, "position": start["position"] + scramble["burst_chips"]} in later
    await finish(bench, run)
    plan = PatternReference(bench.reference(), segment.cycles)
    check_pattern(bench, plan)


@cocotb.test()
async def test_keystream_next_before_run(dut):
    """Between runs the keystream sees position 0 of the committed set, valid, and control sees
    the kind of the run's first capture. The position stays valid and at 0 across the run start
    until the first slot's live start and the cycle after it, with the anchor at 0 and later."""
    first_set = pattern(1, 2, 0, CODE_LENGTH, 2, anchor=0)
    later_set = pattern(1, 2, 0, CODE_LENGTH, 2, anchor=5)
    bench, source = await start_bench(dut, 37, 60000, first_set)
    bench.enable = 0
    segment = bench.segments[-1]
    zero = {"valid": 1, "position": 0}
    for number, (scramble, kind) in enumerate(((first_set, SCRAMBLED), (later_set, PERIODIC))):
        # A commit between runs: the run will load the committed set
        bench.scramble_next = dict(scramble)
        bench.scramble_load = 1
        await bench.step()
        idle_from = len(segment.keystream)
        for _ in range(20):
            await bench.step()
        bench.set_config(scramble=scramble)
        for _ in range(4):
            await bench.step()
        assert all(value == zero for value in segment.keystream[idle_from + 6:]), \
            f"run {number}: idle positions {segment.keystream[idle_from:]}"
        assert all(value == kind for value in segment.next_kind[idle_from + 6:]), \
            f"run {number}: idle kinds {segment.next_kind[idle_from:]}"

        bench.enable = 1
        run = Run(bench, source)
        first_live = len(segment.live_starts)
        await run.beats((scramble["anchor"] + scramble["pattern_periods"] + 2) * CODE_LENGTH // 2)
        starts = segment.live_starts[first_live:]
        assert len(starts) >= 2, f"run {number}: live starts {starts}"
        cycle, start = starts[0]
        assert start["position"] == 0
        held = segment.keystream[idle_from + 6:cycle + 2]
        assert all(value == zero for value in held), f"run {number}: positions up to the start {held}"
        later = segment.keystream[cycle + 2:starts[1][0]]
        assert all(value["valid"] for value in later), f"run {number}: position lost in the run"
        assert {"valid": 1, "position": scramble["burst_chips"]} in later
        assert starts[1][1]["position"] == scramble["burst_chips"]
        await finish(bench, run)


@cocotb.test()
async def test_keystream_next_far_anchor(dut):
    """A load that keeps the pattern fields and changes only the counter and the epoch, 60
    patterns after the anchor: the slot count goes on, so the next slot's position is valid
    within 40 cycles of the load, as after any load."""
    scramble = pattern(1, 2, 0, CODE_LENGTH, 2, anchor=1)
    period_count = scramble["pattern_periods"]
    bench, source = await start_bench(dut, 29, 80000, scramble)
    bench.scramble_next = dict(scramble, epoch=0, counter=0x1234)
    run = Run(bench, source)
    await run.beats(60 * period_count * CODE_LENGTH // 2)
    segment = bench.segments[-1]

    # Mid-period, with the next slot at least three periods ahead
    while True:
        await run.to_mid_period()
        current, _ = run.period_seen()
        if (current + 1 - scramble["anchor"]) % period_count in (1, 2, 3):
            break
        await run.beats(CODE_LENGTH // 2)
    upcoming = current + 1
    m = -(-(upcoming - scramble["anchor"]) // period_count)
    assert m >= 60
    wanted = {"valid": 1, "position": m * scramble["burst_chips"]}

    load_cycle = len(segment.cycles)
    bench.scramble_next = dict(scramble, epoch=1, counter=0xABCDEF)
    bench.scramble_load = 1
    await run.beats(60)
    after = segment.keystream[load_cycle + 1:load_cycle + 41]
    settled = [index for index, value in enumerate(after) if value == wanted]
    assert settled, f"no position {wanted['position']} within 40 cycles of the load: {after}"
    assert all(value == wanted for value in after[settled[0]:]), after
    assert all(not value["valid"] or value == wanted for value in after), after
    await finish(bench, run)
    plan = PatternReference(bench.reference(), segment.cycles)
    check_pattern(bench, plan)


@cocotb.test()
async def test_scrambled_slip(dut):
    """Chips faster than two a cycle fill the buffer, and scrambled captures slip whole units."""
    code_length = 31
    scramble = pattern(1, 6, 0, code_length, 2, anchor=1)
    bench = ResamplerBench(dut, watchdog_cycles=40000)
    bench.watch_pattern = True
    await bench.start()
    bench.set_config(mode=0, code_length=code_length, periods=2, timing_step=int(1.9 * ONE),
                     timing_phase=0, scramble=scramble)
    bench.enable = 1
    source = BeatSource(random.Random(19))
    for index in range(5 * scramble["pattern_periods"] * code_length // 2):
        await bench.step(source.beat(bench.cycle, index == 0))
    bench.enable = 0
    for _ in range(30 * code_length):
        await bench.step(source.beat(bench.cycle))
    plan = PatternReference(bench.reference(), bench.segments[-1].cycles)
    _, slipped = check_pattern(bench, plan)
    scrambled = [index for index, c in enumerate(plan.captures) if c.kind == "scrambled"
                 and c.periods_done is not None]
    assert any(index in slipped for index in scrambled), \
        f"no slip inside a scrambled capture: {sorted(slipped)} of {scrambled}"


@cocotb.test()
async def test_hold_handover(dut):
    """Sets whose slots coincide take over from each other at the end of a hold, swept from 30
    cycles before a slot's bin-0 chip to 10 after it: every slot still starts a scrambled
    capture, at the position of the one set or the other, and no span holds a start."""
    first_set = pattern(1, 1, 0, CODE_LENGTH, 2, anchor=2)
    period = first_set["pattern_periods"]
    second_set = pattern(1, 1, 0, CODE_LENGTH, 2, anchor=2 + 2 * period)
    bench, source = await start_bench(dut, 23, 60000, first_set)
    bench.scramble_next = dict(first_set)
    run = Run(bench, source)
    offsets = list(range(-30, 11, 2))
    schedule = {}
    for index, offset in enumerate(offsets):
        slot = 2 + (index + 3) * period
        switch = (slot * CODE_LENGTH) // 2 + LATENCY + offset
        new = second_set if index % 2 == 0 else first_set
        schedule[switch - 96] = ("load", new)
        schedule[switch] = ("switch", new)

    def control(state):
        action = schedule.get(bench.cycle + 1 - state.first)
        if action is None:
            return
        kind, new = action
        if kind == "load":
            bench.scramble_next = dict(new)
            bench.scramble_load = 1
        else:
            bench.set_config(scramble=new)

    last = max(schedule) + 3 * period * CODE_LENGTH // 2
    await run.beats(last, hook=control)
    await finish(bench, run)

    segment = bench.segments[-1]
    reference = bench.reference()
    scoreboard = Scoreboard(reference, segment.outputs, segment.events, segment.periods_at)
    slots_seen = set()
    for cycle, event in segment.events["start"]:
        chip = scoreboard.run_of_time(event["timestamp"])
        assert chip is not None and chip.bin == 0, f"start at cycle {cycle} off bin 0"
        start_period = chip.k // CODE_LENGTH
        into = (start_period - 2) % period if start_period >= 2 else None
        if into == 0:
            slots_seen.add(start_period)
            positions = {((start_period - s["anchor"]) // period) * s["burst_chips"]
                         for s in (first_set, second_set) if start_period >= s["anchor"]}
            assert event["kind"] == 1 and event["position"] in positions, \
                f"slot at period {start_period}: kind {event['kind']} position " \
                f"{event['position']}, positions {positions}"
        else:
            assert event["kind"] == 0, f"scrambled capture at period {start_period}"
            assert into is None or into >= first_set["burst_periods"] + \
                first_set["guard_periods"], f"capture starts inside a span at {start_period}"
    wanted = {2 + m * period for m in range(3, 3 + len(offsets))}
    assert wanted <= slots_seen, f"slots with no scrambled capture: {sorted(wanted - slots_seen)}"


@cocotb.test()
async def test_hold_decision_set(dut):
    """The set in force switches, as at the end of a hold, from about 8 cycles before to 8 after
    the numbering of the bin-0 chip of a slot or of one of the two periods after its span. Both
    sets have the same slots but differ in every field a start takes, so each start must name
    one set whole: the kind and the position of its decision, the window, burst chips and epoch
    of its live start, the epoch of its control start and a periodic capture's length."""
    first_set = dict(pattern(2, 1, 0, CODE_LENGTH, 2, anchor=2), epoch=0)
    period = first_set["pattern_periods"]
    second_set = dict(pattern(1, 2, 40, CODE_LENGTH, 3, anchor=2 + 2 * period), epoch=1)
    assert second_set["pattern_periods"] == period
    sets = {0: (first_set, 2), 1: (second_set, 3)}
    bench, source = await start_bench(dut, 37, 60000, first_set, periods=2)
    bench.scramble_next = dict(first_set)
    run = Run(bench, source)

    # One switch every other pattern, the load well before it so that the handover applies
    offsets = range(-2, 13)
    plan = [(target, offset) for offset in offsets for target in (0, 3, 4)]
    schedule = {}
    switches = []
    for index, (target, offset) in enumerate(plan):
        slot = 2 + (3 + 2 * index) * period
        switch = ((slot + target) * CODE_LENGTH) // 2 + LATENCY + offset
        new = 1 if index % 2 == 0 else 0
        schedule[switch - 150] = ("load", new)
        schedule[switch] = ("switch", new)
        switches.append((slot, target, new))

    def control(state):
        action = schedule.get(bench.cycle + 1 - state.first)
        if action is None:
            return
        kind, epoch = action
        scramble, periods = sets[epoch]
        if kind == "load":
            bench.scramble_next = dict(scramble)
            bench.scramble_load = 1
        else:
            bench.set_config(scramble=scramble, periods=periods)

    last = max(schedule) + 3 * period * CODE_LENGTH // 2
    await run.beats(last, hook=control)
    await finish(bench, run)

    segment = bench.segments[-1]
    scoreboard = Scoreboard(bench.reference(), segment.outputs, segment.events,
                            segment.periods_at)
    live = dict(segment.live_starts)
    ends = list(segment.events["end"])
    starts = []
    for cycle, event in segment.events["start"]:
        chip = scoreboard.run_of_time(event["timestamp"])
        assert chip is not None and chip.bin == 0, f"start at cycle {cycle} off bin 0"
        starts.append((cycle, event, chip.k // CODE_LENGTH))
    scrambled_periods = {p for _, event, p in starts if event["kind"] == SCRAMBLED}

    errors = []
    for cycle, event, start_period in starts:
        scramble, periods = sets[event["epoch"]]
        slot = slot_index(scramble, start_period)
        if event["kind"] == SCRAMBLED:
            got = live.get(cycle)
            if got is None:
                errors.append(f"scrambled start at cycle {cycle} without a live start")
                continue
            seen = (got["epoch"], got["window_start"], got["burst_chips"], event["position"],
                    got["position"])
            position = None if slot is None else slot * scramble["burst_chips"]
            wanted = (event["epoch"], scramble["window_start"], scramble["burst_chips"],
                      position, position)
            if seen != wanted:
                errors.append(f"slot at period {start_period}: epoch, window, burst chips, "
                              f"position and live position {seen}, set {event['epoch']} "
                              f"gives {wanted}")
            continue
        if slot is not None or in_span(scramble, start_period):
            errors.append(f"periodic start at period {start_period} in a span of set "
                          f"{event['epoch']}")
        end = next((e for c, e in ends if c > cycle and e["tag"] == event["tag"]), None)
        if end is None:
            errors.append(f"periodic start at period {start_period} never ended")
            continue
        # A periodic capture is cut short only by the slot that follows it
        done = end["periods_done"]
        cut = done < periods and start_period + done in scrambled_periods
        if done != periods and not cut:
            errors.append(f"periodic start at period {start_period} under set "
                          f"{event['epoch']} lasted {done} periods, P is {periods}")
    scrambled = sum(1 for _, event, _ in starts if event["kind"] == SCRAMBLED)
    if len(live) != scrambled:
        errors.append(f"{len(live)} live starts for {scrambled} scrambled starts")
    report(errors)

    # The sweep must reach both sides of the decision at every target
    for target in (0, 3, 4):
        sides = set()
        for slot, switch_target, new in switches:
            if switch_target == target:
                sides |= {"new" if event["epoch"] == new else "old" for _, event, start_period
                          in starts if slot + target <= start_period <= slot + target + 1}
        assert sides == {"old", "new"}, f"switches at slot + {target} gave only {sides} sets"


@cocotb.test()
async def test_anchor_at_run_start(dut):
    """An anchor of 0: the run's first capture is scrambled, on chip 0, at position 0."""
    scramble = pattern(1, 2, 30, CODE_LENGTH, 3, anchor=0)
    bench, source = await start_bench(dut, 29, 40000, scramble, periods=3)
    run = Run(bench, source)
    await run.beats(3 * scramble["pattern_periods"] * CODE_LENGTH // 2)
    await finish(bench, run)
    plan = PatternReference(bench.reference(), bench.segments[-1].cycles)
    check_pattern(bench, plan)
    first = plan.captures[0]
    assert (first.kind, first.first, first.position) == ("scrambled", 0, 0)
    assert [c.kind for c in plan.captures[:4]] == ["scrambled", "periodic"] * 2


@cocotb.test()
async def test_wait_in_span(dut):
    """Captures enabled inside a slot's span wait for its end, and a periodic capture follows."""
    scramble = pattern(1, 3, 0, CODE_LENGTH, 2, anchor=2)
    bench, source = await start_bench(dut, 31, 40000, scramble)
    bench.enable = 0
    run = Run(bench, source)
    while run.first is None or run.period_seen(bench.cycle + 1) < (4, 30):
        await run.beats(1)
    bench.enable = 1
    await run.beats(3 * scramble["pattern_periods"] * CODE_LENGTH // 2)
    await finish(bench, run)
    plan = PatternReference(bench.reference(), bench.segments[-1].cycles)
    check_pattern(bench, plan)
    span_end = scramble["anchor"] + scramble["burst_periods"] + scramble["guard_periods"]
    first = plan.captures[0]
    assert (first.kind, first.period) == ("periodic", span_end), \
        [(c.kind, c.period) for c in plan.captures]
    assert plan.captures[1].kind == "scrambled"
