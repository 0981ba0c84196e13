"""Missed periods of tbs_control: each record's count of periods that missed the bit threshold and
its flag for a capture that closed during a run of misses, from the acquisition's decisions."""

import random

import cocotb

import control_spec as spec
from test_control_sequencer import (lock_up, locks_follow_enables, preset_status, start_bench, tracking_start,
                                    wait_idle, wait_released)

MISSED_MAX = (1 << 15) - 1


def record_copies(bench):
    """Status of every context as the readout takes it, (release cycle, tag, status)."""
    copies = []

    def hook(cycle, out, inputs):
        if inputs.release is not None:
            copies.append((cycle, inputs.release, dict(out.ctx_status[inputs.release])))
    bench.hooks.append(hook)
    return copies


def record_chip_ends(bench):
    """Cycle, miss and decision flag of every tracking period's last chip while decisions are on."""
    chips = []
    periods = bench.periods
    original = periods.step

    def step(cycle, owner_before, inputs):
        count = periods.index
        original(cycle, owner_before, inputs)
        if periods.index != count:
            chips.append((cycle, int(bool(periods.miss(count)))))
    periods.step = step
    return chips


def expected_records(bench, chips, offset):
    """Count and flag of every capture that took a context, from the specification's rule: a period
    belongs to the capture that holds its last chip. With offset 0 that chip is the last chip of a
    capture period, so the capture starting at boundary s with its last period ending at boundary e
    owns the periods ending at s + period .. e. Otherwise it owns those ending in s .. e - 1."""
    period = bench.resampler.period
    records = {}
    for (boundary, tag), end in zip_captures(bench):
        last = end if end is not None else float("inf")
        if offset == 0:
            owned = [miss for cycle, miss in chips if boundary < cycle <= last]
        else:
            owned = [miss for cycle, miss in chips if boundary <= cycle < last]
        assert len(owned) <= (last - boundary) // period, f"capture at {boundary} owns {len(owned)} periods"
        records[(boundary, tag)] = (min(sum(owned), MISSED_MAX), owned[-1] if owned else 0)
    return records


def zip_captures(bench):
    """(start boundary, tag) and end boundary of every capture that took a context."""
    delay = bench.resampler.report_delay
    ends = {}
    for cycle, tag in bench.resampler.ends:
        ends.setdefault(tag, []).append(cycle - delay)
    result = []
    for boundary, tag in bench.resampler.decisions:
        if tag is None:
            continue
        later = [cycle for cycle in ends.get(tag, []) if cycle > boundary]
        result.append(((boundary, tag), min(later) if later else None))
    return result


def compare_records(bench, copies, expected):
    """Every released record against the expected count and flag of its capture."""
    delay = bench.resampler.report_delay
    starts = sorted((cycle - delay, tag) for cycle, tag in bench.resampler.starts)
    checked = 0
    for cycle, tag, status in copies:
        boundary = max(start for start, start_tag in starts if start_tag == tag and start + delay < cycle)
        count, flag = expected[(boundary, tag)]
        got = (status["missed_periods"], status["miss_run"])
        assert got == (count, flag), (
            f"capture on tag {tag} from cycle {boundary}: missed periods and flag {got}, expected {(count, flag)}")
        checked += 1
    return checked


async def missed_run(dut, seed, offset, miss, periods=4, captures=12, period=8, latency=20, hooks=()):
    bench = await start_bench(dut, seed=seed, period=period)
    bench.periods.offset = offset
    bench.periods.latency = latency
    bench.hooks.extend(hooks)
    bench.periods.miss = miss
    locks_follow_enables(bench)
    await bench.configure(n=31, k=1, periods=periods, mode=1, stride=0x10000)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    copies = record_copies(bench)
    chips = record_chip_ends(bench)
    await tracking_start(bench)
    # Decisions start in PULL_IN, with lock, and count nowhere until the first capture
    await bench.cycles(bench.rng.randrange(5, 30))
    bench.acquisition_lock = 1
    bench.periods.active = True
    await bench.cycles(3)
    await bench.cycles(bench.rng.randrange(20, 60))
    bench.carrier_lock = bench.code_lock = 1
    await bench.until(lambda: len(bench.resampler.starts) >= captures, 200 * captures, "captures")
    await bench.ctrl(spec.STOP)
    await wait_idle(bench)
    bench.periods.active = False
    await wait_released(bench)
    expected = expected_records(bench, chips, offset)
    checked = compare_records(bench, copies, expected)
    assert checked >= captures // 2, f"only {checked} records checked"
    return bench, copies, expected


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def missed_run_across_boundary(dut):
    """A run of misses that starts in the last periods of one capture and goes on into the next: the first
    record counts its own misses and carries flag 8, the next counts the rest, and its flag follows its
    own last decided period. With D = 0 a period is the capture's own; the decisions of a capture's
    last period arrive after its end and still reach its record."""
    misses = set(range(10, 15)) | set(range(22, 24)) | {29, 31}
    bench, copies, expected = await missed_run(dut, 71, 0, lambda index: index in misses)
    flagged = [key for key, (count, flag) in expected.items() if flag]
    straddled = [key for key, (count, flag) in expected.items() if count and not flag]
    assert flagged and straddled, f"the pattern left no flagged or no unflagged record with misses: {expected}"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def missed_with_bin_offset(dut):
    """With D > 0 each tracking period ends D chips into a capture period, so the period that straddles a
    capture start belongs to the new capture and the one that straddles its end to the next."""
    rng = random.Random(72)
    pattern = [rng.random() < 0.4 for _ in range(400)]
    await missed_run(dut, 72, 3, lambda index: pattern[index % len(pattern)])


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def missed_decision_before_other_release(dut):
    """A decision of the running capture is counted in the copy cycle of the capture before it, the cycle
    before that capture's release, while the release bus still holds the tag of the previous release,
    which is the running capture's tag. The decision must neither count in the released record nor trip
    the checker. With 16-cycle periods and a latency of 16 the first decision of every capture arrives
    32 cycles after the end report of the one before and is counted a cycle later, the cycle before the
    earliest release."""
    events = []

    def hook(cycle, out, inputs):
        if inputs.period is not None:
            events.append((cycle, "period", inputs.period[0]))
        if inputs.release is not None:
            events.append((cycle, "release", inputs.release))

    rng = random.Random(77)
    pattern = [rng.random() < 0.5 for _ in range(400)]
    bench, copies, expected = await missed_run(dut, 77, 0, lambda index: pattern[index % len(pattern)],
                                               periods=4, captures=12, period=16, latency=16, hooks=[hook])
    decisions = {cycle: tag for cycle, kind, tag in events if kind == "period"}
    releases = [(cycle, tag) for cycle, kind, tag in events if kind == "release"]
    cases = [(cycle, tag) for (cycle, tag), (_, previous) in zip(releases[1:], releases)
             if decisions.get(cycle - 2) == previous and previous != tag]
    assert len(cases) >= 3, f"decisions {sorted(decisions.items())}, releases {releases}"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def missed_long_runs(dut):
    """Long runs of misses over two-period captures, with the period ending five cycles into each capture
    period: most records close during a run and carry flag 8."""
    rng = random.Random(73)
    pattern = [rng.random() < 0.8 for _ in range(400)]
    bench, copies, expected = await missed_run(dut, 73, 5, lambda index: pattern[index % len(pattern)],
                                               periods=2, captures=16)
    assert sum(flag for _, flag in expected.values()) > len(expected) // 2, expected


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def missed_count_saturates(dut):
    """The count saturates at 32,767, and flag 8 still follows the last decision."""
    bench = await start_bench(dut, seed=74)
    locks_follow_enables(bench)
    bench.periods.miss = lambda index: index % 3 != 2
    await bench.configure(n=31, k=1, periods=40, mode=1, stride=0x10000)
    await bench.write("RUN_CONTROL", spec.SINGLE)
    copies = record_copies(bench)
    await tracking_start(bench)
    await lock_up(bench)
    bench.periods.active = True
    await bench.until(lambda: bench.resampler.starts, 200, "capture")
    tag = bench.resampler.starts[-1][1]
    await bench.cycles(3)
    preset_status(bench, dut, tag, missed_periods=MISSED_MAX - 2)
    await wait_idle(bench)
    bench.periods.active = False
    await wait_released(bench)
    assert len(copies) == 1, copies
    status = copies[0][2]
    last_miss = bench.periods.log[-1][2]
    assert status["missed_periods"] == MISSED_MAX, f"count {status['missed_periods']}"
    assert status["miss_run"] == last_miss, f"flag {status['miss_run']}, last decision missed {last_miss}"


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def missed_dropped_and_aborted(dut):
    """A capture the accumulator drops takes no decision, and its tag is offered again only once a late
    decision can no longer arrive. Decisions for an aborted capture land nowhere. The model checks every
    context every cycle and the checker every decision."""
    bench = await start_bench(dut, seed=75, period=16)
    locks_follow_enables(bench)
    bench.periods.miss = lambda index: index % 2 == 0
    await bench.configure(n=31, k=1, periods=1, mode=1, stride=0x10000)
    await bench.write("RUN_CONTROL", spec.CONTINUOUS)
    await tracking_start(bench)
    await lock_up(bench)
    bench.periods.active = True
    await bench.until(lambda: len(bench.resampler.starts) >= 3, 400, "captures")
    bench.accumulator.drop_next = 3
    await bench.until(lambda: len(bench.accumulator.dropped) >= 3, 600, "dropped captures")
    cooled = {}
    for cycle, tag in bench.accumulator.dropped:
        later = [start for start, start_tag in bench.resampler.starts if start_tag == tag and start > cycle]
        cooled[tag] = later
    await bench.until(lambda: len(bench.resampler.starts) >= 12, 1200, "captures after the drops")
    dropped_decisions = [entry for entry in bench.periods.log
                         if any(entry[1] == tag for _, tag in bench.accumulator.dropped)]
    assert dropped_decisions, "no decision named a dropped capture"
    for cycle, tag in bench.accumulator.dropped:
        ends = [end for end, end_tag in bench.resampler.ends if end_tag == tag and end > cycle]
        starts = [start for start, start_tag in bench.resampler.starts if start_tag == tag and start > cycle]
        if ends and starts:
            assert starts[0] - ends[0] > 32, f"dropped tag {tag} restarted {starts[0] - ends[0]} cycles after its end"
    await bench.ctrl(spec.ABORT)
    await wait_idle(bench)
    await bench.cycles(40)
    bench.periods.active = False
    await wait_released(bench)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def shared_reference_counts_nothing(dut):
    """With no decisions, as in shared-reference mode, every record carries a count of 0 and no flag."""
    bench = await start_bench(dut, seed=76)
    await bench.configure(n=31, k=1, periods=2, mode=0, stride=0x10000)
    await bench.write("RUN_CONTROL", spec.COUNTED)
    await bench.write("CAPTURE_COUNT", 4)
    copies = record_copies(bench)
    await bench.ctrl(spec.START)
    await wait_idle(bench)
    await wait_released(bench)
    assert len(copies) == 4, copies
    assert all(status["missed_periods"] == 0 and status["miss_run"] == 0 for _, _, status in copies), copies
