"""Readout at the gap-free limit over thousands of captures, fed at the pace of the block."""

import json
import math
from pathlib import Path

import cocotb
from cocotb.triggers import SimTimeoutError

from axi_write_slave import OKAY, PAGE
from record_model import BLOCK_FLOAT, CHIP, TAP_FLOAT, Capture, gap_free_limit, record_beats
from test_readout import CONTEXTS, late_starts, stream_at_pace
from test_readout_rule import BEAT_TO_W, BUILT_TO_W, DONE_TO_W, FORMAT_NAMES, WINDOW, RuleBench

# First-path answers as tbs_top gives them at these shapes, per code after its code's last beat
ESTIMATOR_DELAYS = Path(__file__).with_name("estimator_delays.json")

# Records per block of the reported delay trend. The delay is called unbounded when the worst
# delay of the last third of the records exceeds that of the middle third by TREND_MARGIN. Each
# third must span the estimator trace, so that both hold its slowest answers; shorter runs are
# judged by their discards and holds alone. Without a trace the answers come within
# SHORT_ANSWER cycles and a third of SHORT_THIRD records is enough.
TREND_BLOCK = 500
TREND_MARGIN = 100
SHORT_THIRD = 100

RING_BASE = 0x20_0000_0000
REPORT_STRIDE = 352
# Latest answer after a code's last beat for shapes with no estimator trace
SHORT_ANSWER = 20


def beat_cycles(fmt, length, codes, spacing=CHIP):
    """Cycle of every payload beat of a capture after its first, as the compressor offers them in
    chip spacing. The correlator gives two taps a cycle and starts each code on a fresh cycle. A
    per-tap float beat goes once its four taps are in, a block float block of four beats once its
    16 taps are in, and a raw record is held back by its nine beats per 16 taps, so it comes a
    beat a cycle. No two beats share a cycle."""
    if spacing != CHIP:
        raise ValueError("the compressor's pace is modelled in chip spacing only")
    code_cycles = (length + 1) // 2
    ready = []
    for code in range(codes):
        start = code * code_cycles
        if fmt == TAP_FLOAT:
            for beat in range((length + 3) // 4):
                ready.append(start + min(4 * beat + 3, length - 1) // 2)
        elif fmt == BLOCK_FLOAT:
            for block in range((length + 15) // 16):
                ready += [start + min(16 * block + 15, length - 1) // 2] * 4
        else:
            ready += [0] * (9 * ((length + 15) // 16))
    cycles = []
    for time in ready:
        cycles.append(time if not cycles else max(cycles[-1] + 1, time))
    return [cycle - cycles[0] for cycle in cycles]


def estimator_trace(fmt, length, codes, required=True):
    """Delays (after the code's last beat, as the bench counts them) and computed flags of every
    code of a few hundred consecutive captures, replayed in turn. A shape with no trace gets None
    unless the trace is required."""
    traces = json.loads(ESTIMATOR_DELAYS.read_text())["shapes"]
    key = f"{FORMAT_NAMES[fmt]} N={length} K={codes}"
    if key not in traces:
        if required:
            raise KeyError(f"no estimator trace for {key}")
        return None
    return traces[key]


def header_cuts(base, stride, header_bytes, slots=4096):
    """Slots of the first `slots` whose header crosses a 4 KB boundary."""
    return sum(1 for slot in range(slots)
               if (base + slot * stride) % PAGE > PAGE - header_bytes)


def worst_base(stride, header_bytes, page_end=2):
    """The lowest ring base above RING_BASE whose slots cut the most headers at a 4 KB boundary.
    The slots' offsets in a page step by the stride's greatest common divisor with 4 KB, so a
    base at `page_end` beats before a page end, less a multiple of it, puts one slot in every
    4096 / gcd there. A gcd under the header's length would cut more, which no stride of a
    whole record does."""
    step = math.gcd(stride, PAGE)
    if step < header_bytes:
        raise ValueError(f"stride {stride} steps by {step} bytes, under a header of {header_bytes}")
    return RING_BASE + (PAGE - 16 * page_end) % step


class PaceBench(RuleBench):
    """The rule bench with each payload beat offered when the compressor would give it, first-path
    answers replayed from tbs_top, and counts of what W leaves unused and how long records wait
    for publication.

    A ready W cycle is lost when it carries nothing while a payload beat has been in the readout
    for BEAT_TO_W cycles, or while a header is legal. A header is legal BUILT_TO_W cycles after
    it is built (the rule bench's build cycles, in allocation order) and DONE_TO_W cycles after
    the last payload B response of its record. W beats are told apart by their data: a payload
    beat matches the oldest payload beat not yet on W, and any other beat belongs to the oldest
    record whose header is not all on W. The rule bench paces the payload from beat_times and
    keeps the records, header builds, payload beats on their way and publication cycles, which
    this bench reads. Its own counts have names of their own."""

    def __init__(self, dut, seed, fmt, length, codes, trace):
        super().__init__(dut, seed)
        self.result_delay = (0, SHORT_ANSWER)
        cycles = beat_cycles(fmt, length, codes)
        self.beat_times = lambda capture: cycles
        self.trace = trace
        self.headers = []           # allocated records whose header is not all on W, in order
        self.builds_matched = 0     # header builds given to their records
        self.lost_payload = 0
        self.lost_header = 0
        self.lost_lead_bound = 0    # lost cycles in which the tracker had no lead room
        self.lost_at = []
        self.header_latency = []    # cycles from legal to the first header beat on W
        self.w_ready_cycles = 0
        self.stream_end = None      # first cycle after the last capture's span
        counted = self.slave.sample

        # W is classified ahead of the rule bench's hook, which takes a payload beat off
        # waiting_beats once it is on W
        def sample_and_classify(dut, cycle):
            self._count_w(dut, cycle)
            sent = counted(dut, cycle)
            self._match_builds(cycle)
            return sent

        self.slave.sample = sample_and_classify

    # Stimulus
    def _sample_stream(self):
        allocated = len(self.allocated)
        super()._sample_stream()
        for capture in self.allocated[allocated:]:
            capture.header_sent = 0
            self.headers.append(capture)

    def _schedule_results(self, capture):
        """Each code's answer comes the traced number of cycles after the code's last beat, with
        the traced computed flag, and the estimator keeps capture and code order. Shapes with no
        trace get the common bench's short answers."""
        if self.trace is None:
            super()._schedule_results(capture)
            return
        entry = self.trace["captures"][capture.sequence % len(self.trace["captures"])]
        capture.results = [(computed, toa) for (_, computed), (_, toa) in zip(entry, capture.results)]
        # The trace counts edges from the beat to the answer, the bench one less
        for code, (delay, _) in enumerate(entry):
            self.results.append({"capture": capture, "code": code, "delay": max(delay - 1, 0),
                                 "due": None})

    def _respond(self, burst):
        # Records are never failed here, so the common hook's scan of every earlier response,
        # which grows with the run, is not needed
        return OKAY

    # W accounting
    def _match_builds(self, cycle):
        for number in range(self.builds_matched, len(self.built)):
            if number < len(self.allocated):
                self.allocated[number].built_at = self.built[number]
            else:
                self.errors.append(f"header built in cycle {cycle} with no allocated record left")
        self.builds_matched = len(self.built)

    def _header_legal_at(self, capture):
        built = getattr(capture, "built_at", None)
        answered = getattr(capture, "payload_done_at", None)
        if built is None or answered is None:
            return None
        return max(built + BUILT_TO_W, answered + DONE_TO_W)

    def _count_w(self, dut, cycle):
        if not self.slave.w_ready:
            return
        streaming = self.stream_end is None or cycle < self.stream_end
        self.w_ready_cycles += int(streaming)
        if int(dut.m_axi_wvalid.value):
            data = int(dut.m_axi_wdata.value)
            if self.waiting_beats and self.waiting_beats[0][0] == data:
                return
            if not self.headers:
                self.errors.append(f"W beat {data:#x} in cycle {cycle} belongs to no record")
                return
            capture = self.headers[0]
            if capture.header_sent == 0:
                legal = self._header_legal_at(capture)
                if legal is None:
                    self.errors.append(f"header of record {capture.sequence} on W before it was "
                                       f"built and its payload answered")
                else:
                    self.header_latency.append(cycle - legal)
            capture.header_sent += 1
            if capture.header_sent == capture.header_beats:
                self.headers.pop(0)
            return
        payload = bool(self.waiting_beats) and cycle - self.waiting_beats[0][1] >= BEAT_TO_W
        header = False
        for capture in self.headers[:16]:
            legal = self._header_legal_at(capture)
            if legal is not None and legal <= cycle:
                header = True
                break
        if (payload or header) and streaming:
            self.lost_payload += int(payload)
            self.lost_header += int(header and not payload)
            self.lost_lead_bound += int(not int(dut.u_tracker.lead_room.value))
            if len(self.lost_at) < 12:
                self.lost_at.append(cycle)

    # Figures
    def delays_by_sequence(self):
        """Cycles from each published record's last payload beat to its publication."""
        return {capture.sequence: delay for capture, delay in zip(self.published, self.delays())}

    def trend(self):
        """Worst publication delay of each block of TREND_BLOCK records, by sequence number."""
        blocks = {}
        for sequence, delay in self.delays_by_sequence().items():
            block = sequence // TREND_BLOCK
            blocks[block] = max(blocks.get(block, 0), delay)
        return [blocks[block] for block in sorted(blocks)]


def spec_ring(pace, codes):
    """Slots as the specification sizes the ring: as many as captures finish in 1,600 cycles for
    K = 1, 2,200 for K = 2 and 2,700 for K = 3 or 4, at the shortest captures. The span grows
    with K because the last code's first-path answer can wait behind min(K + 1, 4) codes on the
    estimator. The ring then holds one record fewer, because software keeps a slot free."""
    span = {1: 1600, 2: 2200}.get(codes, 2700)
    return span // pace


async def run_pace(dut, seed, fmt, length, codes, captures, stride=REPORT_STRIDE, slots=1024,
                   page_end=0, b_cycles=64, phase=None, base=RING_BASE, traced=True):
    """A continuous run of `captures` captures of one shape at P_min, chip spacing, each starting
    P_min N / 2 cycles after the one before. W is ready in ceil(256 f) consecutive cycles of every
    256 and refused in the rest, every B response comes `b_cycles` after its burst's last W beat,
    and software frees each slot as soon as it is published. With `page_end` every slot starts
    that many beats before the end of a 4 KB page. The window's phase is drawn unless `phase` is
    given. First-path answers replay the shape's estimator trace, which `traced` requires, or come
    within SHORT_ANSWER cycles where there is none. Returns the bench, a summary and the problems
    found."""
    periods, share = gap_free_limit(fmt, length, codes, CHIP)
    pace = periods * length // 2
    high = math.ceil(WINDOW * share - 1e-9)
    beats = record_beats(fmt, length, codes, CHIP)
    trace = estimator_trace(fmt, length, codes, required=traced)
    bench = PaceBench(dut, seed, fmt, length, codes, trace)
    await bench.start()
    if page_end:
        stride = PAGE
        base = RING_BASE + PAGE - 16 * page_end
    cuts = header_cuts(base, stride, 16 * (2 + codes), min(slots, captures))
    bench.planned_cuts = cuts
    bench.ring_init(base, stride, slots)
    phase = bench.rng.randrange(WINDOW) if phase is None else phase
    bench.slave.w_ready_pattern = lambda cycle: (cycle + phase) % WINDOW >= WINDOW - high
    # The slave counts from the cycle of the last W beat and answers on the next edge
    bench.slave.b_delay = (b_cycles - 1, b_cycles - 1)
    bench.consume_delay = (0, 0)
    for number in range(captures):
        capture = Capture(bench.rng, number, number % CONTEXTS, fmt=fmt, codes=codes, length=length)
        capture.pace = pace
        bench.add(capture)
    bench.not_before = 3
    bench.stream_end = 3 + captures * pace
    # A shape the readout cannot carry ends at a watchdog, which is reported with the figures
    # gathered up to it
    stopped = None
    try:
        await stream_at_pace(bench, limit=captures * pace + 4000)
        await bench.run_until_idle(40000)
    except (AssertionError, SimTimeoutError) as error:
        stopped = f"{str(error).splitlines()[0]} in cycle {bench.cycle}"
    if stopped is None:
        bench.final_checks()
    late = late_starts(bench, sorted(bench.started_at))

    discarded = [c.sequence for c in bench.captures if c.fate == "discarded"]
    trend = bench.trend()
    needed = captures * beats
    slack = bench.w_ready_cycles - needed
    lost = bench.lost_payload + bench.lost_header
    summary = (f"{FORMAT_NAMES[fmt]} N = {length}, K = {codes}, P = {periods}: {beats} beats every "
               f"{pace} cycles, W {high} of {WINDOW} at phase {phase}, B {b_cycles}, ring of {slots} slots of "
               f"{stride} bytes at {base:#x}, {cuts} of the first {min(slots, captures)} headers cut by a "
               f"4 KB boundary{'' if trace else ', short answers'}; {captures} "
               f"captures in {bench.cycle} cycles. W lost {lost} ready cycles ({bench.lost_payload} "
               f"with payload waiting, {bench.lost_header} with only a header waiting, "
               f"{bench.lost_lead_bound} at the lead bound), first at {bench.lost_at[:6]}, slack "
               f"{slack} ready cycles over {needed} beats while captures stream. Header from legal to W: "
               f"{min(bench.header_latency, default=None)} to {max(bench.header_latency, default=None)} "
               f"cycles. Stream held {bench.held} ({bench.held_with_room} with room), {len(late)} late, "
               f"{len(discarded)} discarded. Worst delay from last payload beat to publication per "
               f"{TREND_BLOCK} records: {trend}")
    problems = [stopped] if stopped else []
    if min(bench.header_latency, default=0) < 0:
        problems.append(f"a header reached W {-min(bench.header_latency)} cycles sooner than the "
                        f"bench allows, so its lost cycles are overcounted")
    if discarded:
        problems.append(f"{len(discarded)} records discarded, first {discarded[:6]}")
    if stopped is None and len(bench.published) != captures - len(discarded):
        problems.append(f"{len(bench.published)} of {captures} published")
    if bench.held_with_room:
        problems.append(f"stream held {bench.held_with_room} cycles with room in the FIFO, first at "
                        f"{bench.held_cycles[:6]}")
    if late:
        problems.append(f"captures {late[:8]} started late, so the readout held a capture past its time")
    third = captures // 3
    if third >= (len(trace["captures"]) if trace else SHORT_THIRD):
        delays = bench.delays_by_sequence()
        middle = max((delay for sequence, delay in delays.items()
                      if third <= sequence < 2 * third), default=0)
        last = max((delay for sequence, delay in delays.items() if sequence >= 2 * third),
                   default=0)
        if last > middle + TREND_MARGIN:
            problems.append(f"publication delay grows: worst {middle} cycles in records {third} to "
                            f"{2 * third - 1}, {last} from record {2 * third} on")
    return bench, summary, problems


async def expect_pace(dut, *args, **kwargs):
    _, summary, problems = await run_pace(dut, *args, **kwargs)
    dut._log.info(summary)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def pace_tap_float_15_k4(dut):
    """Per-tap float N = 15, K = 4, P = 8: 22 beats every 60 cycles, W 94 of 256, 4,000 captures."""
    await expect_pace(dut, 4101, TAP_FLOAT, 15, 4, 4000)


@cocotb.test()
async def pace_tap_float_15_k3(dut):
    """Per-tap float N = 15, K = 3, P = 6: 17 beats every 45 cycles, W 97 of 256, 3,000 captures."""
    await expect_pace(dut, 4102, TAP_FLOAT, 15, 3, 3000)


@cocotb.test()
async def pace_tap_float_25_k2(dut):
    """Per-tap float N = 25, K = 2, P = 4: 18 beats every 50 cycles, W 93 of 256, 6,000 captures."""
    await expect_pace(dut, 4103, TAP_FLOAT, 25, 2, 6000)


@cocotb.test()
async def pace_block_float_32_k2(dut):
    """Block float N = 32, K = 2, P = 4: 20 beats every 64 cycles, W 80 of 256, 4,000 captures.
    A capture lasts a quarter of the W window, so the window keeps its phase to the captures and
    the phase decides which beats meet the refusal. Phase 30 is one that loses W cycles on every
    window of the present scheduling."""
    await expect_pace(dut, 4104, BLOCK_FLOAT, 32, 2, 4000, phase=30)


@cocotb.test()
async def pace_block_float_32_k2_phases(dut):
    """The same shape at every fourth phase of the 64 that differ, 600 captures each."""
    failures = []
    for phase in range(0, 64, 4):
        _, summary, problems = await run_pace(dut, 4109 + phase, BLOCK_FLOAT, 32, 2, 600, phase=phase)
        dut._log.info(summary)
        if problems:
            failures.append(f"phase {phase}: {'; '.join(problems)}")
    assert not failures, f"{len(failures)} of 16 phases failed: " + " | ".join(failures)


@cocotb.test()
async def pace_page_end(dut):
    """The first shape with every slot starting two beats before a 4 KB page end, 1,500 captures."""
    await expect_pace(dut, 4105, TAP_FLOAT, 15, 4, 1500, page_end=2)


@cocotb.test()
async def pace_page_end_ring_35(dut):
    """The same in a ring of 35 slots, 1,000 captures: no record may be discarded."""
    await expect_pace(dut, 4106, TAP_FLOAT, 15, 4, 1000, page_end=2, slots=35)


@cocotb.test()
async def pace_page_end_spec_ring(dut):
    """The same in the ring the specification gives for captures of 60 cycles, 1,000 captures."""
    await expect_pace(dut, 4107, TAP_FLOAT, 15, 4, 1000, page_end=2, slots=spec_ring(60, 4))


@cocotb.test()
async def pace_short_check(dut):
    """The first shape for 300 captures, quick enough for every run."""
    await expect_pace(dut, 4108, TAP_FLOAT, 15, 4, 300)


async def expect_page_cuts(dut, seed, stride, captures):
    """Per-tap float N = 15, K = 1, P = 2 (7 beats every 15 cycles, W 120 of 256) in a ring of
    `stride` bytes at the base that cuts the most headers at a 4 KB boundary. Its header is
    split in two bursts there, and with the payload's one burst the record's bursts then carry
    2.33 beats on average, too few for 16 IDs whose B responses come 64 cycles after the burst.
    The estimator's answers come within SHORT_ANSWER cycles, as no trace of this shape exists."""
    header_bytes = 16 * 3
    base = worst_base(stride, header_bytes)
    bench, summary, problems = await run_pace(dut, seed, TAP_FLOAT, 15, 1, captures, stride=stride,
                                              base=base, traced=False)
    dut._log.info(summary)
    # The layout cuts as many headers as the stride's divisor allows, and each reaches the bus
    # as two bursts
    slots = min(1024, captures)
    assert bench.planned_cuts * PAGE >= slots * math.gcd(stride, PAGE), (
        f"{bench.planned_cuts} of {slots} headers cut")
    cut = sum(1 for capture in bench.published
              if (base + capture.slot * stride) % PAGE > PAGE - header_bytes)
    assert not problems, "; ".join(problems)
    assert bench.header_tails == cut, f"{bench.header_tails} header tails on the bus, {cut} cut headers"


@cocotb.test()
async def pace_page_cut_sixteenth(dut):
    """A stride of 256 bytes cuts one header in 16, 6,000 captures."""
    await expect_page_cuts(dut, 4110, 256, 6000)


@cocotb.test()
async def pace_page_cut_every_header(dut):
    """A stride of 4 KB with every slot two beats before a page end cuts every header, 1,500
    captures."""
    await expect_page_cuts(dut, 4111, PAGE, 1500)
