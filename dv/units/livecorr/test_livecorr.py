"""cocotb tests of tbs_livecorr with a stand-in keystream and post-correlator."""

import collections
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from livecorr_reference import PAIRS, Capture, Periodic, Schedule, make_rng, slip_units
from tbs_structs import (
    CHIP_FIELDS, SCRAMBLED_START_FIELDS, STATUS_FIELDS, pack, unpack, unpack_taps, width,
)

CLOCK_NS = 10
DEBUG = bool(os.environ.get("TBS_LIVECORR_DEBUG"))
CHIP_BITS = width(CHIP_FIELDS)
STREAM_TAIL = 256

# Cycles from a chip at the port to its keystream take. The stall mode of the stand-in keystream
# uses it to hold back every chip that is not needed, so a take later than this starves.
TAKE_LATENCY = 3

# Cycles from a capture's last chip at the port to the rise of its job with the bank free, and to
# the drop report with the bank full. Job pending rises in the cycle after the last chip and
# falls with either.
JOB_LATENCY = 7
DROP_LATENCY = 5


def seeded(value):
    """A generator for one test, moved by the run's seed so that --seed gives other cases."""
    return make_rng(value + 1000 * (int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1))


def chip_word(chip):
    return pack(CHIP_FIELDS, {
        "ontime_i": chip["ontime"][0], "ontime_q": chip["ontime"][1],
        "midchip_i": chip["midchip"][0], "midchip_q": chip["midchip"][1],
        "bin": chip["bin"], "period_start": chip["period_start"],
        "capture_start": chip["capture_start"], "capture_end": chip["capture_end"],
        "scrambled": chip.get("scrambled", 0), "no_context": chip.get("no_context", 0),
        "tag": chip.get("tag", 0),
    })


class Keystream:
    """Stand-in keystream: each start pulse switches, from the next cycle, to the stream of the
    next scrambled capture, which is its burst followed by chips that no sum may use. A lost
    capture (a start with no chips) may be passed over, since it can be retired before its
    stream is asked for."""

    def __init__(self, rng, captures, stall=False):
        self.rng = rng
        self.stall = stall
        self.pending = collections.deque(captures)
        self.stream = [rng.choice((1, -1)) for _ in range(STREAM_TAIL)]
        self.capture = None
        self.pointer = 0
        self.taken = {}
        self.switch = False
        self.starts = 0
        self.passed_over = []
        self.start_cycles = {}

    def present(self, need):
        """Count and chips of this cycle. In stall mode the count is random but never below
        what the reference says the line needs in this cycle."""
        available = len(self.stream) - self.pointer
        count = min(4, available)
        if self.stall:
            count = min(count, self.rng.randint(need, 4)) if need <= count else count
        chips = 0
        for index in range(min(count, 4)):
            if self.stream[self.pointer + index] < 0:
                chips |= 1 << index
        for index in range(count, 4):
            chips |= self.rng.randrange(2) << index
        return count, chips

    def consume(self, take, start, name=None, cycle=None):
        """Chips taken this cycle, and a start with the stream it names as (position, epoch),
        which must be that of the next scrambled capture in start order."""
        self.pointer += take
        if self.capture is not None:
            self.taken[self.capture] += take
        elif take:
            raise AssertionError(f"{take} keystream chips taken before any start")
        if start:
            self.starts += 1
            if not self.pending:
                raise AssertionError("keystream start with no scrambled capture left")
            capture = self.pending.popleft()
            while capture.lost and name != (capture.position, capture.epoch) and self.pending:
                self.passed_over.append(capture)
                capture = self.pending.popleft()
            assert name == (capture.position, capture.epoch), \
                f"tag {capture.tag}: start names position {name[0]} epoch {name[1]}, expected " \
                f"position {capture.position} epoch {capture.epoch}"
            tail = [self.rng.choice((1, -1)) for _ in range(STREAM_TAIL)]
            self.stream = list(capture.keystream) + tail
            self.pointer = 0
            self.capture = capture
            self.taken[capture] = 0
            self.start_cycles[capture] = cycle


class PostCorrelator:
    """Stand-in post-correlator: takes each job, reads its 32 pairs in ascending or random order
    with gaps, checks every pair against the reference, and releases the bank."""

    def __init__(self, rng, expected_jobs, accept_delay=(0, 3), gap=0.2, shuffle=False,
                 release_delay=(0, 3), hold=None):
        self.rng = rng
        self.expected_jobs = collections.deque(expected_jobs)
        self.accept_delay = accept_delay
        self.gap = gap
        self.shuffle = shuffle
        self.release_delay = release_delay
        self.hold = hold or (lambda capture, cycle: False)
        self.job = None
        self.wait = None
        self.plan = []
        self.pending_read = None
        self.release_in = None
        self.done = []

    def idle(self):
        return self.job is None and not self.expected_jobs

    def step(self, cycle, status, ontime, midchip):
        job_ready = 0
        read = None
        release = 0

        # Data of the read issued a cycle ago
        if status["data_valid"]:
            assert self.pending_read is not None, f"cycle {cycle}: read data with no read"
            pair = self.pending_read
            expected_ontime, expected_midchip = self.job["expected"]
            for index in range(2):
                tap = 2 * pair + index
                assert ontime[index] == expected_ontime[tap], \
                    f"cycle {cycle}: tag {self.job['capture'].tag} R[{tap}] = {ontime[index]}, " \
                    f"expected {expected_ontime[tap]}"
                assert midchip[index] == expected_midchip[tap], \
                    f"cycle {cycle}: tag {self.job['capture'].tag} M[{tap}] = {midchip[index]}, " \
                    f"expected {expected_midchip[tap]}"
            self.job["checked"] += 1
            self.pending_read = None
        else:
            assert self.pending_read is None, f"cycle {cycle}: read data missing"

        if self.job is None:
            if not status["job_valid"]:
                return job_ready, read, release
            assert self.expected_jobs, f"cycle {cycle}: job tag {status['job_tag']} unexpected"
            capture = self.expected_jobs[0]
            assert status["job_tag"] == capture.tag, \
                f"cycle {cycle}: job tag {status['job_tag']}, expected {capture.tag}"
            if self.hold(capture, cycle):
                return job_ready, read, release
            if self.wait is None:
                self.wait = self.rng.randint(*self.accept_delay)
            if self.wait > 0:
                self.wait -= 1
                return job_ready, read, release
            self.wait = None
            self.expected_jobs.popleft()
            self.job = {"capture": capture, "expected": capture.expected(), "checked": 0,
                        "taken": cycle}
            self.plan = list(range(PAIRS))
            if self.shuffle:
                self.rng.shuffle(self.plan)
            return 1, read, release

        if self.plan:
            if cycle > self.job["taken"] and self.rng.random() >= self.gap:
                pair = self.plan.pop(0)
                read = pair
                self.pending_read = pair
                if not self.plan:
                    self.release_in = self.rng.randint(*self.release_delay)
            return job_ready, read, release

        # Release once the last data is in
        if self.pending_read is None:
            if self.release_in == 0:
                assert self.job["checked"] == PAIRS
                self.done.append(self.job["capture"])
                self.job = None
                self.release_in = None
                release = 1
            else:
                self.release_in -= 1
        return job_ready, read, release


class Bench:
    def __init__(self, dut, seed, captures, schedule=None, stall=False, postcorr=None):
        self.dut = dut
        self.rng = seeded(seed)
        self.schedule = schedule or Schedule(self.rng, captures)
        scrambled = [c for c in captures if isinstance(c, Capture)]
        self.captures = scrambled
        self.keystream = Keystream(self.rng, scrambled, stall=stall)
        jobs = [c for c in scrambled if not c.no_context and not c.dropped and not c.abandoned]
        self.postcorr = postcorr or PostCorrelator(self.rng, jobs)
        if postcorr is not None:
            self.postcorr.expected_jobs = collections.deque(jobs)
        self.expected_drops = collections.deque(c.tag for c in scrambled if c.dropped)
        self.cycle = 0
        # Job pending: the capture whose last chip came and whose job or drop has not, and what
        # each such capture saw as (tag, slot of the last chip, "job" or "drop", cycles)
        self.pending_open = None
        self.job_valid_before = 0
        self.pending_log = []
        self.queue_peak = 0

    async def reset(self, start_clock=True):
        dut = self.dut
        if start_clock:
            cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        else:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.chips.value = 0
        dut.start.value = 0
        dut.keystream.value = 0
        dut.requests.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, drain=400, max_cycles=200000, stop_at=None):
        dut = self.dut
        cycles = self.schedule.cycles
        needs = self.schedule.needs
        idle_since = None
        while True:
            await FallingEdge(dut.clk)
            cycle = self.cycle
            if cycle == stop_at:
                return
            status_value = dut.status.value
            assert status_value.is_resolvable, f"cycle {cycle}: unknown value on the status outputs"
            status = unpack(STATUS_FIELDS, status_value.to_unsigned())
            ontime = midchip = None
            if status["data_valid"]:
                ontime = unpack_taps(dut.data_ontime.value.to_unsigned())
                midchip = unpack_taps(dut.data_midchip.value.to_unsigned())

            self.check_pending(cycle, status)

            # Drops
            if status["dropped_valid"]:
                assert self.expected_drops, \
                    f"cycle {cycle}: capture tag {status['dropped_tag']} dropped unexpectedly"
                tag = self.expected_drops.popleft()
                assert status["dropped_tag"] == tag, \
                    f"cycle {cycle}: dropped tag {status['dropped_tag']}, expected {tag}"

            # Keystream of this cycle, then the switch that a start pulse asks for
            need = needs[cycle - TAKE_LATENCY] if 0 <= cycle - TAKE_LATENCY < len(needs) else 0
            count, chips = self.keystream.present(need)
            assert status["take"] <= count, \
                f"cycle {cycle}: take {status['take']} beyond the count {count}"
            name = None
            if status["keystream_start"]:
                word = dut.keystream_name.value.to_unsigned()
                name = (word & ((1 << 64) - 1), word >> 64)
            self.keystream.consume(status["take"], status["keystream_start"], name, cycle)
            self.queue_peak = max(self.queue_peak,
                                  dut.u_livecorr.u_front.queue_count_q.value.to_unsigned())

            job_ready, read, release = self.postcorr.step(cycle, status, ontime, midchip)

            # Chips and starts of this cycle
            if cycle < len(cycles):
                valid, pair = cycles[cycle]
                periodic = self.schedule.periodic[cycle]
                word = (periodic[1] << 3 | periodic[0] << 2 | valid[1] << 1 | valid[0]) \
                    << (2 * CHIP_BITS)
                word |= chip_word(pair[1]) << CHIP_BITS | chip_word(pair[0])
            else:
                word = 0
            dut.chips.value = word
            if cycle < len(cycles):
                self.note_end(cycle, *cycles[cycle])
            capture = self.schedule.starts.get(cycle)
            dut.start.value = pack(SCRAMBLED_START_FIELDS, capture.start_fields()) if capture \
                else 0
            dut.keystream.value = count << 4 | chips
            dut.requests.value = (job_ready << 7 | int(read is not None) << 6
                                  | (read or 0) << 1 | release)

            self.cycle += 1
            if cycle >= len(cycles) and self.postcorr.idle():
                idle_since = cycle if idle_since is None else idle_since
                if cycle - idle_since >= drain:
                    break
            assert cycle < max_cycles, "test ran out of cycles"

    def note_end(self, cycle, valid, pair):
        for slot in range(2):
            chip = pair[slot]
            if valid[slot] and chip["capture_end"] and not chip.get("no_context", 0):
                assert self.pending_open is None, \
                    f"cycle {cycle}: capture {chip['tag']} ends with a job still pending"
                self.pending_open = (chip["tag"], slot, cycle)

    def check_pending(self, cycle, status):
        """Pending from the cycle after a kept capture's last chip until the cycle in which its
        job rises or its drop is reported, and low at every other time."""
        job_rose = status["job_valid"] and not self.job_valid_before
        self.job_valid_before = status["job_valid"]
        if self.pending_open is None:
            assert not status["job_pending"], f"cycle {cycle}: job pending with no capture ended"
            assert not job_rose, f"cycle {cycle}: job offered with no capture ended"
            return
        tag, slot, end = self.pending_open
        if job_rose or status["dropped_valid"]:
            assert not status["job_pending"], \
                f"cycle {cycle}: tag {tag} job pending still high with its job or drop"
            self.pending_log.append((tag, slot, "job" if job_rose else "drop", cycle - end))
            self.pending_open = None
        else:
            assert status["job_pending"], \
                f"cycle {cycle}: tag {tag} job pending low {cycle - end} cycles after its last chip"

    def finish(self):
        assert self.pending_open is None, f"job or drop of tag {self.pending_open[0]} never came"

        assert not self.expected_drops, f"drops never came for tags {list(self.expected_drops)}"
        assert self.postcorr.idle(), "jobs left over"
        passed_over = len(self.keystream.passed_over)
        assert self.keystream.starts + passed_over == len(self.captures), \
            f"{self.keystream.starts} keystream starts and {passed_over} passed over for " \
            f"{len(self.captures)} captures"
        for capture in self.captures:
            taken = self.keystream.taken.get(capture, 0)
            expected = self.schedule.expected_takes(capture) if capture.abandoned \
                else capture.burst_chips
            assert taken == expected, \
                f"tag {capture.tag}: {taken} keystream chips taken, expected {expected}"
        cocotb.log.info(f"{len(self.captures)} captures, {len(self.postcorr.done)} checked jobs, "
                        f"{self.cycle} cycles")


def prompt_postcorr(rng):
    """A post-correlator that drains the bank in 32 cycles, so that captures of the shortest kind
    (N = 15, P_S = 1, D0 = 0: 90 chips) still find it free."""
    return PostCorrelator(rng, [], accept_delay=(0, 0), gap=0.0, release_delay=(0, 0))


def sweep_captures(rng, slips):
    captures = []
    index = 0
    for code_length in (15, 31, 127, 255):
        windows = [0, 5, 100, 1023]
        rng.shuffle(windows)
        for window_start in windows:
            burst_periods = 1 + (index * 3) % 8
            captures.append(Capture(rng, index % 8, code_length, burst_periods, window_start,
                                    slips=slips, slip_first=bool(slips) and index % 3 == 0))
            index += 1
    return captures


@cocotb.test()
async def lengths_and_windows(dut):
    rng = seeded(11)
    captures = sweep_captures(rng, 0)
    bench = Bench(dut, 12, captures, postcorr=prompt_postcorr(rng))
    await bench.reset()
    await bench.run()
    bench.finish()


@cocotb.test()
async def slipped_units(dut):
    rng = seeded(21)
    captures = sweep_captures(rng, 4)
    assert all(c.slipped_units for c in captures)
    schedule = Schedule(seeded(23), captures, tight=0.3, beside=1.0)
    bench = Bench(dut, 22, captures, schedule=schedule, postcorr=prompt_postcorr(rng))
    # The cases this run must hold: a capture whose first unit slipped, a slip of the lone
    # unit N - 1, and a capture that starts in chip slot 1 beside a periodic chip
    lone_units = sum(1 for c in captures for u in c.slipped_units
                     if (u + 1) % len(slip_units(c.code_length)) == 0)
    beside_periodic = sum(1 for valid, _ in bench.schedule.cycles if valid == [0, 1])
    assert any(c.slipped_units[0] == 0 for c in captures)
    assert lone_units and beside_periodic, (lone_units, beside_periodic)
    await bench.reset()
    await bench.run()
    bench.finish()


@cocotb.test()
async def back_to_back(dut):
    rng = seeded(31)
    captures = []
    for index in range(16):
        code_length = rng.choice((15, 31, 127))
        captures.append(Capture(rng, index % 8, code_length, rng.randint(1, 4),
                                rng.choice((0, 5, 100)), slips=rng.randint(0, 2)))
    schedule = Schedule(rng, captures, tight=1.0, single_rate=0.0, empty_rate=0.0)
    boundaries = sum(1 for valid, pair in schedule.cycles
                     if valid == [1, 1] and pair[0]["capture_end"] and pair[1]["capture_start"])
    assert boundaries >= 1, "no cycle holds the chips of two captures"
    bench = Bench(dut, 32, captures, schedule=schedule, postcorr=prompt_postcorr(rng))
    await bench.reset()
    await bench.run()
    bench.finish()


@cocotb.test()
async def no_context_and_drop(dut):
    rng = seeded(41)
    specs = [(31, 2, 5, False), (15, 3, 0, False), (15, 1, 5, True), (31, 1, 100, False),
             (127, 1, 0, True), (31, 2, 0, False), (15, 4, 5, False)]
    captures = [Capture(rng, index, n, p, d, no_context=nc)
                for index, (n, p, d, nc) in enumerate(specs)]
    # The first job is held until the second capture and the third (no context) have ended, so
    # the second finds the bank full and is dropped, and the third is discarded without a drop.
    # The fourth ends after the release and is kept.
    captures[1].dropped = True
    schedule = Schedule(rng, captures, tight=0.0, gap=(2, 4))
    ends = {}
    for cycle, (valid, pair) in enumerate(schedule.cycles):
        for slot in range(2):
            if valid[slot] and pair[slot]["capture_end"]:
                ends[pair[slot]["tag"]] = cycle
    hold_until = ends[2] + 10
    assert hold_until + 80 < ends[3], "the fourth capture ends too early for this case"
    # A later no-context capture (tag 4) ends while the job of tag 3 is still held
    hold_second = ends[4] + 10

    def hold(capture, cycle):
        if capture.tag == 0:
            return cycle < hold_until
        if capture.tag == 3:
            return cycle < hold_second
        return False

    postcorr = PostCorrelator(rng, [], hold=hold)
    bench = Bench(dut, 42, captures, schedule=schedule, postcorr=postcorr)
    await bench.reset()
    await bench.run()
    bench.finish()


@cocotb.test()
async def keystream_stalls(dut):
    rng = seeded(51)
    captures = []
    for index in range(10):
        captures.append(Capture(rng, index % 8, rng.choice((15, 31, 127, 255)), rng.randint(1, 3),
                                rng.choice((0, 5, 100)), slips=rng.randint(0, 3),
                                slip_first=index % 4 == 1))
    bench = Bench(dut, 52, captures, stall=True, postcorr=prompt_postcorr(rng))
    await bench.reset()
    await bench.run()
    bench.finish()


@cocotb.test()
async def readout_order(dut):
    rng = seeded(61)
    # At least 186 chips a capture, so the slow read-out below still frees the bank in time
    captures = [Capture(rng, index % 8, rng.choice((31, 127)), rng.randint(3, 5), 5 * index,
                        slips=1) for index in range(8)]
    postcorr = PostCorrelator(rng, [], accept_delay=(0, 6), gap=0.4, shuffle=True,
                              release_delay=(0, 6))
    bench = Bench(dut, 62, captures, postcorr=postcorr)
    await bench.reset()
    await bench.run()
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    rng = seeded(71)
    first = [Capture(rng, index, 31, 2, 5, slips=1) for index in range(3)]
    bench = Bench(dut, 72, first, postcorr=prompt_postcorr(rng))
    await bench.reset()
    # Stop in the middle of the second capture, with the first one's job open
    stop = next(cycle for cycle, (valid, pair) in enumerate(bench.schedule.cycles)
                if valid[0] and pair[0].get("tag") == 1 and pair[0]["k"] >= 40)
    await bench.run(stop_at=stop)
    assert bench.postcorr.job is not None or bench.postcorr.done, "no job reached before reset"

    # After the reset a start comes in the first cycle and the chips right after it
    second = [Capture(rng, (index + 5) % 8, rng.choice((15, 127)), rng.randint(1, 4),
                      rng.choice((0, 100)), slips=1) for index in range(4)]
    schedule = Schedule(rng, second, idle_first=1, start_lead=(1, 1))
    assert 0 in schedule.starts
    bench = Bench(dut, 73, second, schedule=schedule, postcorr=prompt_postcorr(rng))
    await bench.reset(start_clock=False)
    await bench.run()
    bench.finish()


@cocotb.test()
async def queued_starts(dut):
    """Starts that arrive long before their first chip, while the capture before still takes its
    keystream, so that they wait in the queue and each start names its own capture's stream."""
    rng = seeded(81)
    captures = [Capture(rng, index % 8, rng.choice((15, 31)), rng.randint(2, 4),
                        rng.choice((0, 5)), slips=rng.randint(0, 1)) for index in range(12)]
    schedule = Schedule(rng, captures, tight=1.0, single_rate=0.0, empty_rate=0.0,
                        start_lead=(40, 90))
    start_cycles = sorted(schedule.starts)
    first_chips = [cycle for cycle, (valid, pair) in enumerate(schedule.cycles)
                   for slot in range(2) if valid[slot] and pair[slot]["capture_start"]]
    queued = sum(1 for index in range(1, len(captures))
                 if start_cycles[index] < first_chips[index - 1]
                 + (captures[index - 1].burst_chips + captures[index - 1].window_start) // 2)
    assert queued >= 4, f"only {queued} starts arrive while the capture before takes its stream"
    bench = Bench(dut, 82, captures, schedule=schedule, postcorr=prompt_postcorr(rng))
    await bench.reset()
    await bench.run()
    bench.finish()


@cocotb.test()
async def job_pending(dut):
    """Job pending for kept, discarded and dropped captures: it rises in the cycle after the last
    chip, whichever chip slot that chip is in, and falls in the cycle in which the job rises,
    seven cycles after the last chip, or the drop is reported, five cycles after. A capture
    without a context never raises it."""
    rng = seeded(91)
    specs = [(15, 1, 0, False), (31, 2, 5, False), (15, 1, 0, False), (15, 3, 0, True),
             (31, 1, 100, False), (127, 1, 0, True), (15, 2, 5, False), (15, 1, 0, False)]
    captures = [Capture(rng, index, n, p, d, no_context=nc)
                for index, (n, p, d, nc) in enumerate(specs)]
    # The job of tag 1 is held until tag 2 has ended, so tag 2 is dropped, and the job of tag 4
    # is held over tags 5 (no context) and 6, which is dropped
    captures[2].dropped = True
    captures[6].dropped = True
    schedule = Schedule(rng, captures, tight=0.6, gap=(2, 4), beside=0.5)
    ends = {}
    for cycle, (valid, pair) in enumerate(schedule.cycles):
        for slot in range(2):
            if valid[slot] and pair[slot]["capture_end"]:
                ends[pair[slot]["tag"]] = cycle

    def hold(capture, cycle):
        if capture.tag == 1:
            return cycle < ends[2] + 10
        if capture.tag == 4:
            return cycle < ends[6] + 10
        return False

    # Each held job is drained in about 35 cycles, before the next kept capture ends
    assert ends[2] + 50 < ends[4] and ends[6] + 50 < ends[7], \
        f"captures too close for this case: ends {ends}"
    postcorr = PostCorrelator(rng, [], accept_delay=(0, 0), gap=0.0, release_delay=(0, 0),
                              hold=hold)
    bench = Bench(dut, 92, captures, schedule=schedule, postcorr=postcorr)
    await bench.reset()
    await bench.run()
    bench.finish()

    kept = [entry for entry in bench.pending_log if entry[2] == "job"]
    dropped = [entry for entry in bench.pending_log if entry[2] == "drop"]
    assert [entry[0] for entry in kept] == [c.tag for c in captures
                                            if not c.no_context and not c.dropped]
    assert [entry[0] for entry in dropped] == [c.tag for c in captures if c.dropped]
    for tag, slot, kind, latency in bench.pending_log:
        expected = JOB_LATENCY if kind == "job" else DROP_LATENCY
        assert latency == expected, \
            f"tag {tag}: pending ended with its {kind} {latency} cycles after the last chip " \
            f"(slot {slot}), expected {expected}"
    slots = {slot for _, slot, _, _ in bench.pending_log}
    assert slots == {0, 1}, f"last chips seen only in slots {slots}"
    cocotb.log.info(f"pending: {len(kept)} jobs at +{JOB_LATENCY}, {len(dropped)} drops at "
                    f"+{DROP_LATENCY}, last chips in slots {sorted(slots)}")


def abandonment_slots(schedule):
    """Chip slot of every chip that abandons an open scrambled capture, with the kind of capture
    it starts, as ("scrambled" or "periodic", slot)."""
    found = []
    open_capture = None
    for (valid, pair), periodic in zip(schedule.cycles, schedule.periodic):
        for slot in range(2):
            chip = pair[slot]
            if (valid[slot] or periodic[slot]) and chip["capture_start"]:
                if open_capture is not None:
                    found.append(("scrambled" if valid[slot] else "periodic", slot))
                open_capture = chip["owner"] if valid[slot] else None
            if valid[slot] and chip["capture_end"]:
                open_capture = None
    return found


def cut_point(rng, capture, inside_burst):
    """Chips kept by a capture cut off inside its burst, or inside its guard periods. Two capture
    starts are at least five cycles apart at the numberer, so a cut capture keeps at least a few
    chips and its first chip never shares a cycle with the next capture's first chip."""
    if inside_burst:
        return rng.randint(4, max(4, capture.burst_chips + capture.window_start - 4))
    return rng.randint(capture.burst_chips + capture.window_start + 2, len(capture.chips) - 2)


def cut(rng, tag, code_length, burst_periods, window_start, inside_burst, parity=None,
        **options):
    """A capture cut off by an abort or a run start, with the same draws as a whole one. With
    parity, the number of chips kept has that parity."""
    whole = Capture(rng, tag, code_length, burst_periods, window_start, **options)
    keep = cut_point(rng, whole, inside_burst)
    if parity is not None and keep % 2 != parity:
        keep += 1 if keep < 5 else -1
    whole.chips = whole.chips[:keep]
    whole.abandoned = True
    return whole


def chip_count(item):
    return len(item.chips)


@cocotb.test()
async def abandoned_then_scrambled(dut):
    """A scrambled capture cut off inside its burst or its guard is followed by a whole one: the
    second's sums are exact, and the first raises no job, no drop and no pending. The next
    capture starts beside the cut one's last chip (chip slot 1) or in a later cycle."""
    rng = seeded(101)
    captures = []
    chips = 0
    for index in range(8):
        # With no gaps the chips fill the slots in turn, so an odd chip count ahead of the next
        # start puts that start in chip slot 1
        code_length = rng.choice((15, 31, 127))
        captures.append(cut(rng, (2 * index) % 8, code_length, rng.randint(1, 3),
                            rng.choice((0, 5, 100)), inside_burst=index % 2 == 0,
                            parity=(chips + index // 2) % 2, slips=rng.randint(0, 2)))
        captures.append(Capture(rng, (2 * index + 1) % 8, rng.choice((15, 31, 127)),
                                rng.randint(1, 3), rng.choice((0, 5, 100)),
                                slips=rng.randint(0, 2)))
        chips += chip_count(captures[-2]) + chip_count(captures[-1])
    schedule = Schedule(rng, captures, tight=1.0, single_rate=0.0, empty_rate=0.0)
    slots = abandonment_slots(schedule)
    assert len(slots) == 8 and {slot for _, slot in slots} == {0, 1}, slots
    bench = Bench(dut, 102, captures, schedule=schedule, postcorr=prompt_postcorr(rng))
    await bench.reset()
    await bench.run()
    bench.finish()
    assert [c.tag for c in bench.postcorr.done] == [c.tag for c in captures[1::2]]
    assert all(entry[0] in {c.tag for c in captures[1::2]} for entry in bench.pending_log)


@cocotb.test()
async def abandoned_by_periodic(dut):
    """An abort in the middle of a scrambled capture and a new run whose first capture is
    periodic, then scrambled. The periodic capture's first chip closes the cut one, so the next
    scrambled start asks for its keystream at once and its sums are exact."""
    rng = seeded(111)
    captures = []
    chips = 0
    for index in range(6):
        captures.append(cut(rng, (2 * index) % 8, rng.choice((15, 31, 127)), rng.randint(1, 3),
                            rng.choice((0, 5, 100)), inside_burst=index % 3 != 2,
                            parity=(chips + index) % 2, no_context=index == 4,
                            slips=rng.randint(0, 1)))
        captures.append(Periodic(rng, rng.randint(20, 40)))
        captures.append(Capture(rng, (2 * index + 1) % 8, rng.choice((15, 31, 127)),
                                rng.randint(1, 3), rng.choice((0, 5, 100)),
                                slips=rng.randint(0, 1)))
        chips += sum(chip_count(item) for item in captures[-3:])
    schedule = Schedule(rng, captures, tight=1.0, single_rate=0.0, empty_rate=0.0,
                        start_lead=(3, 6))
    slots = abandonment_slots(schedule)
    assert len(slots) == 6 and all(kind == "periodic" for kind, _ in slots), slots
    assert {slot for _, slot in slots} == {0, 1}, slots
    bench = Bench(dut, 112, captures, schedule=schedule, postcorr=prompt_postcorr(rng))
    await bench.reset()
    await bench.run()
    bench.finish()

    whole = [c for c in captures if isinstance(c, Capture) and not c.abandoned]
    assert [c.tag for c in bench.postcorr.done] == [c.tag for c in whole]
    # A start that had to wait for the first chip would pulse two cycles after it
    firsts = schedule.first_chips()
    for capture in whole:
        started = bench.keystream.start_cycles[capture]
        assert started <= firsts[capture], \
            f"tag {capture.tag}: keystream start in cycle {started}, first chip in " \
            f"{firsts[capture]}"


@cocotb.test()
async def no_context_abandoned(dut):
    """Captures without a context cut off by a scrambled start and by a periodic one, and a cut
    capture with a context while the bank is full: none raises a job, a drop or pending, and the
    whole captures after them are exact."""
    rng = seeded(121)
    captures = [
        Capture(rng, 0, 31, 2, 5),
        cut(rng, 0, 15, 3, 0, inside_burst=True, no_context=True),
        cut(rng, 1, 31, 2, 100, inside_burst=True),
        Capture(rng, 2, 15, 2, 0),
        cut(rng, 2, 127, 1, 5, inside_burst=False, no_context=True),
        Periodic(rng, 25),
        Capture(rng, 3, 31, 1, 0, slips=1),
        cut(rng, 3, 15, 2, 0, inside_burst=True, no_context=True, slip_first=True),
        Capture(rng, 4, 15, 3, 5),
    ]
    schedule = Schedule(rng, captures, tight=0.5, single_rate=0.0, empty_rate=0.0, gap=(2, 4))
    assert len(abandonment_slots(schedule)) == 4
    firsts = schedule.first_chips()
    # The first job is held until the cut capture with a context has been abandoned, so that
    # capture would find the bank full if it were taken for ended
    hold_until = firsts[captures[3]] + 10

    def hold(capture, cycle):
        return capture.tag == 0 and cycle < hold_until

    assert hold_until + 60 < firsts[captures[6]]
    postcorr = PostCorrelator(rng, [], accept_delay=(0, 0), gap=0.0, release_delay=(0, 0),
                              hold=hold)
    bench = Bench(dut, 122, captures, schedule=schedule, postcorr=postcorr)
    await bench.reset()
    await bench.run()
    bench.finish()
    assert [c.tag for c in bench.postcorr.done] == [0, 2, 3, 4]
    assert [entry[0] for entry in bench.pending_log] == [0, 2, 3, 4]


@cocotb.test()
async def repeated_abandonment(dut):
    """Cut captures over and over, of every kind: starts whose first chip never comes, captures
    of a few chips, captures cut by periodic starts, with whole captures between them. The start
    queue never holds more than two entries, and every whole capture is exact."""
    rng = seeded(131)
    captures = []
    tag = 0
    for index in range(24):
        kind = index % 6
        code_length = rng.choice((15, 31))
        if kind in (0, 3):
            captures.append(Capture(rng, tag, code_length, rng.randint(1, 2), rng.choice((0, 5)),
                                    lost=True, no_context=kind == 3))
        elif kind == 1:
            captures.append(cut(rng, tag, code_length, 2, 0, inside_burst=True,
                                slips=rng.randint(0, 1)))
            captures.append(Periodic(rng, rng.randint(16, 30)))
        elif kind == 2:
            captures.append(cut(rng, tag, code_length, 1, 5, inside_burst=rng.random() < 0.5,
                                no_context=rng.random() < 0.3))
        else:
            captures.append(Capture(rng, tag, code_length, rng.randint(1, 2), rng.choice((0, 5)),
                                    slips=rng.randint(0, 1)))
        tag = (tag + 1) % 8
    schedule = Schedule(rng, captures, tight=0.6, single_rate=0.0, empty_rate=0.0)
    bench = Bench(dut, 132, captures, schedule=schedule, postcorr=prompt_postcorr(rng))
    await bench.reset()
    await bench.run()
    bench.finish()

    whole = [c for c in captures if isinstance(c, Capture) and not c.abandoned]
    lost = [c for c in captures if isinstance(c, Capture) and c.lost]
    assert [c.tag for c in bench.postcorr.done] == [c.tag for c in whole]
    assert bench.queue_peak <= 2, f"start queue held {bench.queue_peak} entries"
    cocotb.log.info(f"{len(lost)} lost starts, {len(bench.keystream.passed_over)} passed over by "
                    f"the keystream, queue peak {bench.queue_peak}")
