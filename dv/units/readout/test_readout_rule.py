"""Readout at the gap-free limit with wready and B at the edges of the specification's rule."""

import bisect
import math
from collections import deque

import cocotb

from record_model import (BLOCK_FLOAT, CHIP, HALF_CHIP, RAW, TAP_FLOAT, beats_per_code, gap_free_limit,
                          record_beats)
from test_readout import Bench, paced_captures

WINDOW = 256
PAGE = 4096
# Cycles from the edge that takes a payload beat into the readout to the first edge at which W
# can carry it: the payload FIFO, the burst plan, the fetch register and the W queue
BEAT_TO_W = 4
# Cycles from the edge that completes a header's build to the first edge at which W can carry
# its first beat: the header entry, the pairing with its done-queue entry, the sizing cycle, the
# plan, the fetch with its header read and the W queue
BUILT_TO_W = 6
# Cycles from the edge that takes the last B response of a record's payload to the first edge at
# which W can carry the record's header: the B register, the burst count, the done queue and its
# hold register, then the pairing, sizing, plan, fetch and W queue as above
DONE_TO_W = 9
# Growth of the delay to publication over a long run's second half, in cycles a record. At case
# B's share, W idle in half a ready cycle of every 256 makes it grow by about 0.17, while a
# backlog that does not grow gives a few hundredths either way.
MAX_TREND = 0.05
FORMAT_NAMES = {RAW: "raw", TAP_FLOAT: "tap float", BLOCK_FLOAT: "block float"}


class RuleBench(Bench):
    """The common bench with payload offered at the compressor's pace and a count of the ready
    W cycles that carry nothing while a beat could legally go: a payload beat that has waited
    BEAT_TO_W cycles or more, or a header whose build is done and whose record's payload, and
    that of every earlier record, has all its B responses."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        # Cycles from a capture's start to each of its payload beats at the compressor's pace
        self.beat_times = None
        # Extra cycles between a code's last beat and the next code's first, drawn per code
        self.code_pause = (0, 0)
        self.next_offer = 0
        self.waiting_beats = deque()   # (data, cycle taken) of payload beats not yet on W
        self.lost = 0
        self.lost_cycles = []
        self.idle_ready = []           # ready W cycles that carried nothing
        self.idle_inside = set()       # those of them inside a W burst that waits for payload
        self.w_beats = 0
        self.w_burst_first = []        # first and last W cycle of each burst, in W order
        self.w_burst_last = []
        self.w_open = False
        self.aw_bursts = []            # bursts in AW order
        self.allocated = []            # records in allocation order
        self.built = []                # cycles of header builds, in build order
        self.acked = {}                # sequence -> payload beats with their B response
        self.peak_outstanding = 0
        self.fifo_peak = 0
        sample = self.slave.sample
        take_aw = self.slave._take_aw

        def take_aw_and_log(dut, cycle):
            take_aw(dut, cycle)
            self.aw_bursts.append(self.slave.outstanding[int(dut.m_axi_awid.value)])

        def sample_and_count(dut, cycle):
            if self.slave.w_ready:
                if int(dut.m_axi_wvalid.value):
                    self.w_beats += 1
                    if not self.w_open:
                        self.w_burst_first.append(cycle)
                        self.w_open = True
                    if int(dut.m_axi_wlast.value):
                        self.w_burst_last.append(cycle)
                        self.w_open = False
                    data = int(dut.m_axi_wdata.value)
                    if self.waiting_beats and self.waiting_beats[0][0] == data:
                        self.waiting_beats.popleft()
                else:
                    self.idle_ready.append(cycle)
                    if self.w_open:
                        self.idle_inside.add(cycle)
                    if self.waiting_beats and cycle - self.waiting_beats[0][1] >= BEAT_TO_W:
                        self.lost += 1
                        self.lost_cycles.append(cycle)
            if int(dut.header_done.value):
                self.built.append(cycle)
            self.fifo_peak = max(self.fifo_peak, int(dut.payload_count.value))
            self.peak_outstanding = max(self.peak_outstanding, len(self.slave.outstanding))
            sent = sample(dut, cycle)
            if sent is not None and sent.capture is not None and not sent.header:
                capture = sent.capture
                self.acked[capture.sequence] = self.acked.get(capture.sequence, 0) + sent.length
                if self.acked[capture.sequence] == capture.payload_beats:
                    capture.payload_done_at = cycle
            return sent

        self.slave.sample = sample_and_count
        self.slave._take_aw = take_aw_and_log

    def add(self, capture):
        capture.data_flat = [word for code in capture.data for word in code]
        # Extra cycles ahead of each code, added up
        pauses = [self.rng.randint(*self.code_pause) if code else 0 for code in range(capture.codes)]
        capture.pauses = [sum(pauses[:code + 1]) for code in range(capture.codes)]
        super().add(capture)

    def _drive_stream(self):
        if not self.presenting and self.current is not None and self.cycle < self.next_offer:
            self.dut.compressor_readout_valid.value = 0
            return
        super()._drive_stream()

    def _sample_stream(self):
        capture, index = self.current, getattr(self, "beat_index", 0)
        super()._sample_stream()
        if capture is not None and (self.current is not capture or self.beat_index != index):
            self.next_offer = self.cycle + 1
            if self.current is capture:
                times = self.beat_times(capture)
                self.next_offer = max(self.next_offer, self.started_at[capture.sequence]
                                      + times[index + 1] - times[0]
                                      + capture.pauses[self.beats[index + 1]["code"]])
            if index == 0 and capture.fate == "allocated":
                self.allocated.append(capture)
            if capture.fate == "allocated":
                self.waiting_beats.append((capture.data_flat[index], self.cycle))

    def _check_publication(self, producer):
        before = len(self.published)
        super()._check_publication(producer)
        if len(self.published) > before:
            self.published[-1].published_at = self.cycle

    def header_lost(self):
        """Ready W cycles that carried nothing while a header could go, not counting those that
        a waiting payload beat already counts. Every allocated record's header must have been
        built and written."""
        headers = {}
        for number, burst in enumerate(self.aw_bursts):
            if burst.header and burst.capture is not None:
                headers.setdefault(burst.capture.sequence, []).append(number)
        assert len(self.built) == len(self.allocated), (
            f"{len(self.built)} headers built for {len(self.allocated)} records")
        spans = []
        done = 0
        for capture, built in zip(self.allocated, self.built):
            bursts = headers.get(capture.sequence)
            assert bursts and max(bursts) < len(self.w_burst_last), (
                f"header of record {capture.sequence} not written")
            done = max(done, capture.payload_done_at)
            ready = max(built + BUILT_TO_W, done + DONE_TO_W)
            gone = self.w_burst_last[max(bursts)]
            capture.header_ready_at = ready
            capture.header_first_at = self.w_burst_first[min(bursts)]
            if gone > ready:
                spans.append((ready, gone))
        counted = set(self.lost_cycles)
        lost = []
        span = 0
        for cycle in self.idle_ready:
            while span < len(spans) and spans[span][1] <= cycle:
                span += 1
            # Spans start in order, so only the open ones ahead of this cycle can hold it
            probe = span
            while probe < len(spans) and spans[probe][0] <= cycle:
                if cycle < spans[probe][1] and cycle not in counted:
                    lost.append(cycle)
                    break
                probe += 1
        return lost

    def after_short_header(self, cycle):
        """Whether the last W burst before this cycle was a piece of a header cut at a 4 KB
        boundary, one or two beats long, that ended at most two cycles before."""
        last = bisect.bisect_left(self.w_burst_last, cycle) - 1
        if last < 0:
            return False
        burst = self.aw_bursts[last]
        return burst.header and burst.length < 3 and cycle - self.w_burst_last[last] <= 2

    def delays(self):
        """Cycles from each record's last payload beat to its publication, in record order."""
        return [c.published_at - c.last_beat_at for c in self.published]


def delay_trend(delays):
    """Least-squares growth in cycles a record over the second half of the run, where any
    start-up has settled."""
    half = delays[len(delays) // 2:]
    count = len(half)
    if count < 2:
        return 0.0
    mean_x = (count - 1) / 2
    mean_y = sum(half) / count
    spread = sum((x - mean_x) ** 2 for x in range(count))
    return sum((x - mean_x) * (y - mean_y) for x, y in enumerate(half)) / spread


def beat_times(fmt, length, codes, spacing):
    """Cycles from a capture's first tap transfer to each of its payload beats at the compressor's
    pace, with the correlator's passes back to back so that a code's ceil(N/2) transfers follow
    the last code's at one a cycle. A per-tap float beat in chip spacing holds two transfers and
    leaves with its last one. A block-float block in chip spacing is eight transfers and leaves
    as four beats back to back once its last transfer is in, and no sooner than the previous
    block's last beat. Everything else comes a beat a cycle."""
    per_code = beats_per_code(fmt, length, spacing)
    if spacing != CHIP or fmt == RAW:
        return list(range(codes * per_code))
    transfers = (length + 1) // 2
    times = []
    for code in range(codes):
        first = code * transfers
        if fmt == TAP_FLOAT:
            times += [first + min(2 * beat + 1, transfers - 1) for beat in range(per_code)]
        else:
            for block in range(per_code // 4):
                ready = first + min(8 * block + 7, transfers - 1)
                start = max(ready, times[-1] + 1) if times else ready
                times += [start + beat for beat in range(4)]
    return times


async def run_rule(dut, seed, base, fmt, length, codes, spacing, captures, b_cycles=64, low=None,
                   code_pause=(0, 0), stride=None, slots=100):
    """Captures of one shape at P_min, each lasting P_min x N / 2 cycles and offering its payload
    from its start at the compressor's pace, with `code_pause` extra cycles drawn between one
    code's beats and the next. W is ready for ceil(256 f) cycles and refused for the rest of
    every 256, in one stretch (or `low` cycles), and every B response comes `b_cycles` after its
    burst's last W beat. Software takes every record as soon as it is published. Returns the
    bench, a log line and the problems found.

    W must never be ready and idle while a payload beat or a header could go, with two
    exceptions, which are counted apart. Once 16 bursts are planned and unanswered, the readout
    plans a payload burst on its first beat to spare IDs, and W then waits inside that burst for
    the rest of its beats while a header that has become ready waits behind it. And the header
    scheduler takes three cycles from one header burst to the next, so a piece of one or two
    beats, where a 4 KB boundary cuts a header, can leave W idle for up to two cycles after it.
    Such cycles are few and the long runs show that they do not add up."""
    periods, share = gap_free_limit(fmt, length, codes, spacing)
    high = math.ceil(WINDOW * share - 1e-9)
    low = WINDOW - high if low is None else low
    assert low + high >= WINDOW, f"{low} low and {high} high is less than the rule's share"
    bench = RuleBench(dut, seed)
    await bench.start()
    beats = record_beats(fmt, length, codes, spacing)
    bench.ring_init(base, stride or 16 * beats, slots)
    phase = bench.rng.randrange(low + high)
    bench.slave.w_ready_pattern = lambda cycle: (cycle + phase) % (low + high) >= low
    # The slave counts from the cycle of the last W beat and answers on the next edge
    bench.slave.b_delay = (b_cycles - 1, b_cycles - 1)
    bench.consume_delay = (0, 0)
    times = beat_times(fmt, length, codes, spacing)
    bench.beat_times = lambda capture: times
    bench.code_pause = code_pause
    # A capture lasts P_min x N / 2 cycles, so at odd P_min x N they take turns at the two whole
    # numbers around it
    pace = periods * length // 2

    def capture_cycles(number):
        return (periods * length * (number + 1)) // 2 - (periods * length * number) // 2

    late = await paced_captures(bench, captures, capture_cycles, fmt=fmt, codes=codes, length=length,
                                spacing=spacing)
    header_lost = bench.header_lost()
    inside = [cycle for cycle in header_lost if cycle in bench.idle_inside]
    behind = [cycle for cycle in header_lost if cycle not in bench.idle_inside
              and bench.after_short_header(cycle)]
    header_lost = [cycle for cycle in header_lost if cycle not in bench.idle_inside
                   and cycle not in behind]
    delays = bench.delays()
    trend = delay_trend(delays)
    line = (f"{FORMAT_NAMES[fmt]}, {'half chip' if spacing else 'chip'}, N = {length}, K = {codes}: "
            f"P_min {periods}, {beats} beats in {periods * length / 2:g} cycles, W {high} of {low + high}, B {b_cycles}, "
            f"pauses {code_pause[0]} to {code_pause[1]}, {slots} slots; {captures} captures, W lost "
            f"{bench.lost} cycles with payload and {len(header_lost)} with a header waiting, "
            f"{len(inside)} more inside an early burst and {len(behind)} after a header piece, stream "
            f"held {bench.held} ({bench.held_with_room} with room), {len(late)} late, "
            f"{bench.events['discarded']} discarded, up to {bench.peak_outstanding} bursts "
            f"outstanding and {bench.fifo_peak} beats in the FIFO, delay {min(delays)} to "
            f"{max(delays)} cycles, trend {trend:+.3f} a record")
    problems = []
    if len(bench.published) != captures:
        problems.append(f"{len(bench.published)} of {captures} published")
    if bench.lost:
        problems.append(f"W idle in {bench.lost} ready cycles with a payload beat waiting, first at "
                        f"{bench.lost_cycles[:6]}")
    if header_lost:
        problems.append(f"W idle in {len(header_lost)} ready cycles with a header waiting, first at "
                        f"{header_lost[:6]}")
    if bench.held_with_room:
        problems.append(f"stream held {bench.held_with_room} cycles with room in the FIFO, first at "
                        f"{bench.held_cycles[:6]}")
    if late:
        problems.append(f"captures {late[:8]} started late, so the readout held a capture past its time")
    return bench, line, problems


async def expect_rule(dut, *args, **kwargs):
    _, line, problems = await run_rule(dut, *args, **kwargs)
    dut._log.info(line)
    assert not problems, "; ".join(problems)


def rule_shapes(spacing):
    """Every N of 15 to 34 with K, format and record size taking turns, where a bus can carry
    the record at P_min (f at most 1)."""
    shapes = []
    formats = (RAW, TAP_FLOAT, BLOCK_FLOAT)
    for index, length in enumerate(range(15, 35)):
        for step in range(2):
            codes = 1 + (index + 2 * step) % 4
            fmt = formats[(index + step) % 3]
            _, share = gap_free_limit(fmt, length, codes, spacing)
            if share > 1:
                fmt = TAP_FLOAT
            shapes.append((fmt, length, codes))
    return shapes


async def sweep(dut, spacing, seed_base):
    failures = []
    shapes = rule_shapes(spacing)
    for number, (fmt, length, codes) in enumerate(shapes):
        periods, _ = gap_free_limit(fmt, length, codes, spacing)
        pace = periods * length // 2
        captures = max(8, 3000 // pace)
        b_cycles = 64 if number % 2 == 0 else 4
        pause = (0, 4) if number % 4 < 2 else (0, 0)
        _, line, problems = await run_rule(dut, seed_base + number, 0x20_0000_0000 + (number << 28), fmt,
                                           length, codes, spacing, captures, b_cycles=b_cycles,
                                           code_pause=pause)
        dut._log.info(line)
        if problems:
            failures.append(f"{line}: {'; '.join(problems)}")
    assert not failures, f"{len(failures)} of {len(shapes)} shapes failed: " + " | ".join(failures[:4])


@cocotb.test()
async def rule_raw_15_four_codes(dut):
    """Raw N = 15, K = 4 at P = 8: W low 76 and high 180 cycles, B 64 cycles after the last beat."""
    await expect_rule(dut, 3101, 0x21_0000_0000, RAW, 15, 4, CHIP, 400, b_cycles=64)


@cocotb.test()
async def rule_raw_15_four_codes_b32(dut):
    """The same with B 32 cycles after the last beat."""
    await expect_rule(dut, 3102, 0x22_0000_0000, RAW, 15, 4, CHIP, 400, b_cycles=32)


@cocotb.test()
async def rule_block_float_16_one_code(dut):
    """Block float N = 16, K = 1 at P = 2: W low 144 and high 112 cycles, B 4 cycles after."""
    await expect_rule(dut, 3103, 0x23_0000_0000, BLOCK_FLOAT, 16, 1, CHIP, 375, b_cycles=4)


@cocotb.test()
async def rule_block_float_16_one_code_b64(dut):
    """The same with B 64 cycles after the last beat, where the short bursts need the most IDs."""
    await expect_rule(dut, 3104, 0x24_0000_0000, BLOCK_FLOAT, 16, 1, CHIP, 375, b_cycles=64)


@cocotb.test()
async def rule_tap_float_15_four_codes_paused(dut):
    """Per-tap float N = 15, K = 4 at P = 8 (f = 22/60): a beat every other cycle with up to four
    cycles between codes, W high 94 and low 162 cycles, B 64 cycles after the last beat."""
    await expect_rule(dut, 3105, 0x25_0000_0000, TAP_FLOAT, 15, 4, CHIP, 400, code_pause=(0, 4))


@cocotb.test()
@cocotb.parametrize(shape=[(RAW, 15, 1, CHIP), (TAP_FLOAT, 15, 1, CHIP), (RAW, 15, 4, HALF_CHIP)])
async def rule_budget_shapes(dut, shape):
    """The other rows of the readout's budget table, 400 captures each with B 64 cycles after
    the last beat."""
    fmt, length, codes, spacing = shape
    await expect_rule(dut, 3110 + length + codes, 0x26_0000_0000, fmt, length, codes, spacing, 400)


@cocotb.test()
async def rule_sweep_chip(dut):
    """N = 15 to 34, K = 1 to 4, raw, per-tap and block float in chip spacing, B at 64 or 4, with
    pauses between codes in half the shapes."""
    await sweep(dut, CHIP, 3200)


@cocotb.test()
async def rule_sweep_half_chip(dut):
    """The same shapes in half-chip spacing, at their own P_min and share."""
    await sweep(dut, HALF_CHIP, 3300)


async def long_run(dut, seed, base, fmt, length, codes, captures, stride=None, pause=(0, 4)):
    """A run of `captures` at the limit in chip spacing with a ring of the specification's size,
    as many slots as captures finish in 1,600 cycles for K = 1, 2,200 for K = 2 and 2,700 for
    K = 3 or 4 (Records and the ring). The delay from a capture's end to its
    publication must stay bounded: it is logged at every tenth of the run, and over the second
    half it may grow by no more than MAX_TREND cycles a record."""
    periods, _ = gap_free_limit(fmt, length, codes, CHIP)
    window = {1: 1600, 2: 2200}.get(codes, 2700)
    slots = -(-window // (periods * length // 2))
    bench, line, problems = await run_rule(dut, seed, base, fmt, length, codes, CHIP, captures,
                                           code_pause=pause, stride=stride, slots=slots)
    delays = bench.delays()
    step = max(1, len(delays) // 10)
    dut._log.info("delay at records " + ", ".join(f"{n}: {delays[n]}" for n in range(0, len(delays), step)))
    dut._log.info(line)
    trend = delay_trend(delays)
    if trend > MAX_TREND:
        problems.append(f"delay grows by {trend:.3f} cycles a record")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def rule_long_tap_float_15_four_codes(dut):
    """4,000 captures of per-tap float N = 15, K = 4 at P = 8, with pauses between codes, W high
    94 of every 256 cycles in one stretch and B 64 cycles after the last beat, into a ring of 25
    slots."""
    await long_run(dut, 3401, 0x20_0000_0000, TAP_FLOAT, 15, 4, 4000)


@cocotb.test()
async def rule_long_page_end(dut):
    """The same shape with every slot starting two beats before a 4 KB page end, so every
    header is split at the page, for 1,000 captures."""
    await long_run(dut, 3402, 0x20_0000_0000 + PAGE - 32, TAP_FLOAT, 15, 4, 1000, stride=PAGE)


@cocotb.test()
async def rule_long_block_float_16_one_code(dut):
    """6,000 captures of block float N = 16, K = 1 at P = 2 (case B), where W must carry a beat
    in every one of its 112 ready cycles of 256, with B 64 cycles after the last beat."""
    await long_run(dut, 3403, 0x20_0000_0000, BLOCK_FLOAT, 16, 1, 6000, pause=(0, 0))
