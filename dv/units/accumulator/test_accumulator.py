"""cocotb tests of tbs_accumulator with a stand-in post-correlator."""

import collections
import dataclasses
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from accumulator_reference import (
    CHIP_BITS, CONTEXTS, READ_LATENCY, READY_CYCLE, AccumulatorReference, StreamBuilder,
    decode_bins, make_rng, pair_count, read_plan,
)

CLOCK_NS = 10
DEBUG = bool(os.environ.get("TBS_ACCUMULATOR_DEBUG"))
CODE_LEN_W = 11


@dataclasses.dataclass
class StandInConfig:
    accept_delay: tuple = (0, 0)
    gap: float = 0.0
    passes: tuple = None
    release_delay: tuple = (0, 0)
    reverse_clear: float = 0.0
    read_at_earliest: float = 0.5
    final_request_at: object = None


# The first read of a job comes no earlier than two cycles after the job was taken
FIRST_READ_DISTANCE = 2


class StandIn:
    """Post-correlator stand-in: takes jobs, reads every pair with the last pass clearing, and
    releases the buffer. Each request is checked against the reference when its data returns."""

    def __init__(self, rng, config):
        self.rng = rng
        self.config = config
        self.reset()

    def reset(self):
        self.job = None
        self.plan = []
        self.wait = None
        self.first_read_at = None
        self.release_in = None
        self.jobs_taken = 0
        self.clear_only_taken = 0
        self.expected = collections.deque()

    def idle(self):
        return self.job is None and not self.expected

    def step(self, cycle, job_valid, job_fields, reference, log):
        """Inputs of this cycle: (job_ready, read request or None, release buffer or None)."""
        config = self.config
        job_ready = False
        request = None
        release = None

        # Job offer
        if self.job is None:
            if not job_valid:
                self.wait = None
                return job_ready, request, release
            if self.wait is None:
                self.wait = self.rng.randint(*config.accept_delay)
            if self.wait > 0:
                self.wait -= 1
                return job_ready, request, release
            self.wait = None
            job_ready = True
            self._take(cycle, job_fields, reference, log)
            self.first_read_at = cycle + FIRST_READ_DISTANCE
            if self.rng.random() >= config.read_at_earliest:
                self.first_read_at += self.rng.randint(1, 3)
            return job_ready, request, release

        # Reads, the last pass clearing
        if self.plan:
            hold = (cycle < self.first_read_at
                    or (len(self.plan) == 1 and config.final_request_at is not None
                        and cycle < config.final_request_at(self.job)))
            if not hold and self.rng.random() >= config.gap:
                pair, clear = self.plan.pop(0)
                request = (self.job.buffer, pair, clear)
                self.expected.append((cycle + READ_LATENCY, self.job, pair))
                if not self.plan:
                    self.release_in = self.rng.randint(*config.release_delay)
            if self.plan or request is not None:
                return job_ready, request, release

        # Release, at the earliest in the cycle after the last read
        if self.release_in == 0:
            release = self.job.buffer
            self.job = None
            self.release_in = None
        else:
            self.release_in -= 1
        return job_ready, request, release

    def _take(self, cycle, fields, reference, log):
        buffer, tag, clear_only = fields
        assert reference.jobs, f"cycle {cycle}: job offered (buffer {buffer}, tag {tag}) " \
                               "that the reference does not expect"
        job = reference.jobs.popleft()
        assert (buffer, tag, clear_only) == (job.buffer, job.tag, job.clear_only), \
            f"cycle {cycle}: job (buffer {buffer}, tag {tag}, clear_only {clear_only}), " \
            f"expected (buffer {job.buffer}, tag {job.tag}, clear_only {job.clear_only})"
        self.job = job
        self.jobs_taken += 1
        self.clear_only_taken += int(job.clear_only)
        if self.config.passes is None:
            passes = -(-job.record.code_length // 128)
        else:
            passes = self.rng.randint(*self.config.passes)
        self.plan = read_plan(job, passes, self.rng.random() < self.config.reverse_clear)
        log.debug(f"cycle {cycle}: took job buffer {buffer} tag {tag} clear_only {clear_only}")


class Bench:
    def __init__(self, dut, seed, config=None):
        self.dut = dut
        self.rng = make_rng(seed)
        self.reference = AccumulatorReference()
        self.stand_in = StandIn(self.rng, config or StandInConfig())
        self.cycle = 0
        self.lengths = [15] * CONTEXTS
        self.expect_clean = False
        self.expect_correlating = False
        self.reads_checked = 0
        self.clock_started = False
        self.at_edge = False

    async def reset(self, hold_cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        dut.chips.value = 0
        dut.requests.value = 0
        dut.code_length.value = self._packed_lengths()
        if not self.clock_started:
            cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
            self.clock_started = True
            await RisingEdge(dut.clk)
        for _ in range(hold_cycles):
            await FallingEdge(dut.clk)
            status = dut.status.value.to_unsigned()
            assert status == 0, f"outputs active during reset: status {status:#x}"
        self.reference.reset()
        self.stand_in.reset()
        self.cycle = 0
        self.expect_clean = False
        self.expect_correlating = False
        self.at_edge = True
        dut.rst_n.value = 1

    def _packed_lengths(self):
        value = 0
        for tag, length in enumerate(self.lengths):
            value |= length << (CODE_LEN_W * tag)
        return value

    async def run(self, cycles, max_cycles=200000, drain=True, stop_after=None,
                  first_cycle_inputs=False):
        """Drive the packed stream, then run on until every job has been read and released.

        With first_cycle_inputs the stream starts at once, in the cycle of the reset release
        when called right after a reset; otherwise it starts once the unit is ready."""
        dut = self.dut
        reference = self.reference
        stand_in = self.stand_in
        index = 0 if first_cycle_inputs else None
        start_cycle = self.cycle
        while True:
            if not self.at_edge:
                await FallingEdge(dut.clk)
            self.at_edge = False
            if self.cycle - start_cycle > max_cycles:
                raise AssertionError(f"watchdog: {max_cycles} cycles without finishing")
            self._check_outputs()

            status = dut.status.value.to_unsigned()
            job_valid = bool(status >> 7 & 1)
            job_fields = (status >> 8 & 1, status >> 9 & 7, bool(status >> 12 & 1))
            job_ready, request, release = stand_in.step(self.cycle, job_valid, job_fields,
                                                        reference, dut._log)

            if index is None and self.cycle >= READY_CYCLE:
                index = 0
            chips = []
            abort = None
            if index is not None and index < len(cycles):
                entry = cycles[index]
                chips = entry["chips"]
                abort = entry["abort"]
                if entry["lengths"]:
                    for tag, length in entry["lengths"].items():
                        self.lengths[tag] = length
                    dut.code_length.value = self._packed_lengths()
                index += 1

            if DEBUG:
                flags = [(c.bin, c.tag, int(c.capture_start), int(c.capture_end)) for c in chips
                         if c.capture_start or c.capture_end]
                dut._log.info(f"cycle {self.cycle}: status {status:#06x} flags {flags} "
                              f"abort {abort} ready {int(job_ready)} request {request} "
                              f"release {release}")
            self.expect_clean, self.expect_correlating = reference.step(
                self.cycle, chips, abort, release)

            self._drive(chips, abort, job_ready, request, release)
            self.cycle += 1

            if stop_after is not None and index is not None and index >= stop_after:
                return
            if index is not None and index >= len(cycles):
                if not drain:
                    return
                if (not reference.jobs and stand_in.idle() and not reference.drops
                        and reference.walked()):
                    break

        # Settle and check that the unit has gone quiet
        for _ in range(8):
            await FallingEdge(dut.clk)
            self._check_outputs()
            self.expect_clean, self.expect_correlating = reference.step(
                self.cycle, [], None, None)
            self._drive([], None, False, None, None)
            self.cycle += 1
        status = dut.status.value.to_unsigned()
        assert not status >> 2 & 1, "correlating still high after every job was released"
        assert status >> 1 & 1, "no clean buffer after every job was released"

    def _check_outputs(self):
        dut = self.dut
        status = dut.status.value.to_unsigned()
        cycle = self.cycle
        ready = status & 1
        assert ready == int(cycle >= READY_CYCLE), f"cycle {cycle}: ready {ready}"
        clean = status >> 1 & 1
        assert clean == int(self.expect_clean), \
            f"cycle {cycle}: clean {clean}, expected {int(self.expect_clean)}"
        correlating = status >> 2 & 1
        assert correlating == int(self.expect_correlating), \
            f"cycle {cycle}: correlating {correlating}, expected {int(self.expect_correlating)}"

        drops = self.reference.drops
        dropped = status >> 3 & 1
        if drops and drops[0][0] == cycle:
            _, tag = drops.popleft()
            assert dropped, f"cycle {cycle}: capture with tag {tag} not reported dropped"
            assert status >> 4 & 7 == tag, \
                f"cycle {cycle}: dropped tag {status >> 4 & 7}, expected {tag}"
        else:
            assert not dropped, f"cycle {cycle}: unexpected drop of tag {status >> 4 & 7}"
        assert not drops or drops[0][0] > cycle, f"cycle {cycle}: drop report missed"

        expected = self.stand_in.expected
        data_valid = status >> 13 & 1
        if expected and expected[0][0] == cycle:
            _, job, pair = expected.popleft()
            assert data_valid, f"cycle {cycle}: read data of pair {pair} missing"
            ontime = decode_bins(dut.data_ontime.value.to_unsigned())
            midchip = decode_bins(dut.data_midchip.value.to_unsigned())
            want = job.record.pair(pair)
            got = (ontime[0], ontime[1], midchip[0], midchip[1])
            assert got == want, \
                f"cycle {cycle}: buffer {job.buffer} tag {job.tag} N {job.record.code_length} " \
                f"pair {pair}: read {got}, expected {want}"
            self.reads_checked += 1
        else:
            assert not data_valid, f"cycle {cycle}: read data without a request"

    def _drive(self, chips, abort, job_ready, request, release):
        dut = self.dut
        chip_word = 0
        for lane, chip in enumerate(chips):
            chip_word |= chip.pack() << (CHIP_BITS * lane)
        chip_word |= ((1 << len(chips)) - 1) << (2 * CHIP_BITS)
        dut.chips.value = chip_word
        word = 0
        if abort is not None:
            word |= 1 | abort << 1
        if job_ready:
            word |= 1 << 4
        if request is not None:
            buffer, pair, clear = request
            word |= 1 << 5 | buffer << 6 | pair << 7 | int(clear) << 16
        if release is not None:
            word |= 1 << 17 | release << 18
        dut.requests.value = word


def log_summary(bench, label):
    reference = bench.reference
    bench.dut._log.info(
        f"{label}: {reference.accepted_count} captures accumulated, {reference.dropped_count} "
        f"dropped, {reference.discarded_count} discarded by abort, "
        f"{bench.stand_in.jobs_taken} jobs, {bench.reads_checked} reads checked, "
        f"{reference.close_distances} bins met within three cycles")


# Tests

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def reset_clear_and_first_cycle(dut):
    """Ready after exactly 512 cycles, and a capture offered in the first cycle is dropped."""
    bench = Bench(dut, seed=11)
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    builder.capture(15, 8)
    builder.gap(600)
    builder.capture(16, 4)
    builder.capture(15, 3)
    await bench.run(builder.pack(), first_cycle_inputs=True)
    reference = bench.reference
    assert reference.dropped_count == 1 and reference.accepted_count == 2
    log_summary(bench, "first cycle")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def back_to_back_full_rate(dut):
    """Two chips every cycle, captures back to back, every length of the regression set."""
    bench = Bench(dut, seed=21, config=StandInConfig())
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    for n, periods in ((15, 64), (15, 2), (16, 2), (31, 4), (127, 2), (128, 2), (255, 4),
                       (15, 5), (16, 7), (255, 5), (31, 2)):
        for _ in range(3):
            builder.capture(n, periods)
        # A new N restarts the run only after the back end has finished the old one
        builder.gap(2 * pair_count(n) * -(-n // 128) + 16)
    await bench.run(builder.pack())
    reference = bench.reference
    log_summary(bench, "full rate")
    assert reference.dropped_count == 0, "a capture was dropped at the gap-free limit"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def gaps_and_slips(dut):
    """Chips with gaps and slipped units, odd and even N, P from 1 to 16."""
    bench = Bench(dut, seed=31, config=StandInConfig(accept_delay=(0, 5), gap=0.2,
                                                      passes=(1, 3), release_delay=(0, 3),
                                                      reverse_clear=0.3))
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    for _ in range(14):
        n = bench.rng.choice((15, 16, 31, 127, 128))
        periods = bench.rng.randint(1, 16)
        builder.capture(n, periods, rate="gaps", slip=0.08, full_scale=0.05)
        if bench.rng.random() < 0.3:
            builder.outside(bench.rng.randint(1, 9), n, builder.last_tag(), rate="gaps")
    await bench.run(builder.pack())
    log_summary(bench, "gaps and slips")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def forwarding(dut):
    """Bins recur while their update is still in the pipeline."""
    bench = Bench(dut, seed=41, config=StandInConfig(passes=(1, 2)))
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    for n in (15, 16, 15, 16):
        for keep in (1, 2, 3):
            builder.capture(n, 40, keep_units=keep)
            builder.capture(n, 40, keep_units=keep, rate="gaps")
    await bench.run(builder.pack())
    log_summary(bench, "forwarding")
    assert bench.reference.close_distances > 200, "too few bins met inside the pipeline"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def drop_when_busy(dut):
    """A slow post-correlator leaves no clean buffer, so whole captures are dropped."""
    bench = Bench(dut, seed=51, config=StandInConfig(accept_delay=(10, 60), gap=0.5,
                                                      passes=(2, 3), release_delay=(0, 10)))
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    for _ in range(30):
        n = bench.rng.choice((15, 16, 31))
        builder.capture(n, bench.rng.randint(1, 3),
                        rate=bench.rng.choice(("full", "gaps")))
    await bench.run(builder.pack())
    log_summary(bench, "drops")
    reference = bench.reference
    assert reference.dropped_count >= 5, "the slow post-correlator caused too few drops"
    assert reference.accepted_count >= 5


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def abort_and_clear_only(dut):
    """Aborts during, before and at the end of a capture, and of a dropped capture."""
    bench = Bench(dut, seed=61, config=StandInConfig(accept_delay=(0, 4), passes=(1, 2),
                                                      reverse_clear=0.5))
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    builder.capture(31, 4)
    # Abort in the middle, chips of the capture still flowing after it
    builder.capture(31, 6, abort_after=50, chips_after_abort=7)
    builder.outside(12, 31, builder.last_tag())
    builder.gap(20)
    builder.capture(16, 3)
    builder.gap(600)
    # Abort that reaches the unit before the capture's first chip
    builder.capture(15, 4, abort_after=0, abort_lead=3, chips_after_abort=20)
    builder.gap(30)
    builder.capture(15, 4)
    # Abort in the cycle of the end mark
    builder.capture(127, 2, abort_after=126, chips_after_abort=0, end_with_abort=True)
    builder.gap(40)
    builder.capture(127, 2)
    builder.gap(600)
    builder.capture(16, 2)
    builder.capture(31, 2)
    await bench.run(builder.pack())
    log_summary(bench, "aborts")
    reference = bench.reference
    assert reference.discarded_count == 1, "the early abort did not discard its capture"
    assert bench.stand_in.jobs_taken == reference.accepted_count, "a job went missing"
    assert bench.stand_in.clear_only_taken == 2, "aborted captures did not come back clear-only"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def abort_of_dropped_capture(dut):
    """An abort of a capture that found no buffer leaves nothing to clear."""
    bench = Bench(dut, seed=71, config=StandInConfig(accept_delay=(200, 200), passes=(1, 1)))
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    builder.capture(15, 2)
    builder.capture(15, 2)
    builder.capture(15, 4, abort_after=20, chips_after_abort=4)
    builder.gap(10)
    builder.capture(15, 2)
    await bench.run(builder.pack())
    log_summary(bench, "abort of a dropped capture")
    reference = bench.reference
    assert reference.dropped_count >= 1


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def reset_in_traffic(dut):
    """Reset with both buffers dirty and a job half read, then exact captures afterwards."""
    bench = Bench(dut, seed=81, config=StandInConfig(accept_delay=(0, 2), gap=0.3,
                                                      passes=(2, 2)))
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    for _ in range(4):
        builder.capture(255, 3, full_scale=0.5)
    cycles = builder.pack()
    await bench.run(cycles, stop_after=len(cycles) - 40)
    assert bench.stand_in.job is not None or bench.reference.jobs, "no job in flight at reset"
    await bench.reset(hold_cycles=4)

    builder = StreamBuilder(bench.rng)
    builder.capture(255, 2)
    builder.gap(400)
    builder.capture(254, 2)
    builder.capture(15, 3)
    await bench.run(builder.pack(), first_cycle_inputs=True)
    log_summary(bench, "after reset")
    assert bench.reference.dropped_count == 1 and bench.reference.accepted_count == 2


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def handover_race(dut):
    """The next capture's start meets the release of the buffer it needs, with the first bin
    it writes cleared by the last read before the release. A release in the start's own cycle
    still hands the buffer over, one a cycle later drops the capture."""
    schedule = {}

    def final_request_at(job):
        return schedule.get(job.record.start_cycle, 0)

    bench = Bench(dut, seed=91, config=StandInConfig(reverse_clear=1.0, read_at_earliest=1.0,
                                                      final_request_at=final_request_at))
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    leads = (3, 2, 1, 0, -1, 1, 2, 1, 0)
    for _ in leads:
        builder.capture(16, 12)
        builder.capture(16, 12)
    builder.capture(16, 12)
    cycles = builder.pack()
    starts = [READY_CYCLE + k for k, entry in enumerate(cycles)
              if any(chip.capture_start for chip in entry["chips"])]
    # The last read of capture k's buffer is placed just before the start of capture k + 2,
    # which needs that buffer because capture k + 1 holds the other one. The release follows the
    # last read by a cycle and meets the start when the lead is 0.
    for number, lead in enumerate(leads):
        schedule[starts[number]] = starts[number + 2] - lead
    await bench.run(cycles)
    log_summary(bench, "hand-over race")
    reference = bench.reference
    assert reference.dropped_count == 1 and reference.accepted_count == 18


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def long_codes(dut):
    """N = 1023 and 1024 at two chips a cycle, across period and capture boundaries."""
    bench = Bench(dut, seed=101, config=StandInConfig(passes=(1, 1), gap=0.1))
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    builder.capture(1023, 2, full_scale=0.3)
    builder.capture(1023, 2)
    builder.gap(10)
    builder.capture(1024, 2, slip=0.01)
    await bench.run(builder.pack())
    log_summary(bench, "long codes")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def end_marks(dut):
    """Lock lost before P periods, the last units of a capture slipped, an end mark on a bare
    zero chip, and a capture whose end mark never came."""
    bench = Bench(dut, seed=111)
    await bench.reset()
    builder = StreamBuilder(bench.rng)
    builder.capture(31, 8, periods_done=3)
    builder.capture(15, 3, trim_last=1)
    builder.capture(15, 3, trim_last=2)
    builder.capture(16, 3, trim_last=1)
    builder.capture(16, 4, trim_last=3, rate="gaps")
    builder.capture(31, 4, marker_end="repeat")
    builder.capture(16, 4, marker_end="repeat", rate="gaps")
    builder.capture(15, 4, marker_end="repeat", slip=0.2)
    for n in (16, 15, 31, 16):
        builder.capture(n, 3, marker_end="zero")
    builder.capture(16, 3, marker_end="zero", trim_last=1)
    builder.capture(16, 3, no_end=True)
    builder.capture(16, 3)
    builder.capture(255, 1)
    await bench.run(builder.pack())
    log_summary(bench, "end marks")
    assert bench.reference.accepted_count == 16


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def random_mix(dut):
    """Random lengths, periods, rates, slips and aborts against a post-correlator whose speed
    changes from phase to phase."""
    bench = Bench(dut, seed=121)
    await bench.reset()
    rng = bench.rng
    for phase in range(4):
        bench.stand_in.config = StandInConfig(
            accept_delay=(0, rng.choice((0, 5, 40))), gap=rng.choice((0.0, 0.2, 0.6)),
            passes=(1, rng.randint(1, 3)), release_delay=(0, rng.randint(0, 6)),
            reverse_clear=0.5)
        builder = StreamBuilder(rng)
        builder.next_tag = rng.randrange(CONTEXTS)
        for _ in range(10):
            n = rng.choice((15, 16, 31, 127, 128, 255))
            periods = rng.choice((1, 2, 3, 8, 64 if n <= 31 else 4))
            if rng.random() < 0.1:
                builder.capture(n, periods + 1, abort_after=rng.randint(0, n),
                                chips_after_abort=rng.randint(0, 8))
                builder.gap(rng.randint(0, 20))
            else:
                builder.capture(n, periods, rate=rng.choice(("full", "gaps")),
                                slip=rng.choice((0.0, 0.02, 0.1)))
        await bench.run(builder.pack())
    log_summary(bench, "random mix")
