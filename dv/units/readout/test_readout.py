"""Readout testbench: captures in, records checked byte for byte in the slave's memory."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, SimTimeoutError, Timer

from axi_write_slave import DECERR, OKAY, SLVERR, AxiWriteSlave
from record_model import (ADDRESS_SPACE, BLOCK_FLOAT, CHIP, GIVE_UP_AT, HALF_CHIP, RAW, TAP_FLOAT,
                          Capture, Ring, ScrambledCapture, gap_free_limit, record_beats)
from tbs_structs import (CAPTURE_CFG_FIELDS, CAPTURE_STATUS_FIELDS, CONTEXTS, PAYLOAD_BEAT_FIELDS,
                         RING_CFG_FIELDS, TOA_RESULT_FIELDS, pack, pack_array)

CLOCK_NS = 2.778
SETTLE_NS = 0.2
MAX_BURST_BEATS = 16
MAX_OUTSTANDING = 16
PAYLOAD_FIFO_BEATS = 64
# Control loads a context at its capture start, and the readout's size flags need three cycles
# to follow it, so the stand-in loads each context at least that long before its first beat
CONTEXT_LEAD = 3


class RecordAssertionError(AssertionError):
    pass


class Bench:
    """One loop per cycle: drive at the falling edge, let it settle, then sample the transfers
    that the next rising edge completes."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.ring = Ring()
        self.consumer = 0
        self.ring_init_request = None
        self.slave = AxiWriteSlave(self.rng, self._classify, self._respond)
        self.inject = {}            # (sequence, "payload" or "header", part) -> response
        self.hold = {}              # (sequence, "payload" or "header", part) -> extra B latency
        self.injected = []
        self.queue = []             # captures not yet started
        self.current = None
        self.beats = []
        self.presenting = False
        self.in_idle = 0.0
        self.consume_delay = (0, 0)
        self.consume_hold = False
        self.consume_budget = None  # consumer steps still allowed, or None for any number
        self.consume_at = []
        self.contexts = [{} for _ in range(CONTEXTS)]
        self.statuses = [{} for _ in range(CONTEXTS)]
        self.tag_busy = [None] * CONTEXTS
        self.assign_tags = False    # the stand-in for control gives out the next free tag
        self.last_tag = CONTEXTS - 1
        self.tag_owner = {}
        self.scribble = None        # random source that overwrites a context once released
        self.tag_waits = 0
        self.results_after_reuse = 0
        self.captures = []
        self.published = []
        self.events = {"discarded": 0, "bus_error": 0, "fatal": 0, "published": 0}
        self.header_parts = {}
        self.results = []           # first-path results in the estimator's order, not yet sent
        self.result_delay = (0, 20)
        self.result_start_delay = (0, 3)
        self.result_from_start = 0.0
        self.result_hold = {}       # sequence -> extra delay of its results
        self.result_early = set()   # captures whose results are sent from their start
        self.waiting = []           # captures past their first beat still missing results
        self.given_up = []
        self.max_waiting = 0
        self.errors = []
        self.max_in_flight_slots = 0
        self.not_before = 0
        self.pace = 0
        self.started_at = {}
        self.held = 0
        self.held_with_room = 0
        self.w_idle_with_beats = 0
        self.w_idle_with_burst_held = 0
        self.error_cycles = 0
        self.held_cycles = []
        self.header_tails = 0
        self.page_cuts = 0
        self.peak_outstanding = 0
        self.b_overtaking = 0       # B responses that came back before an older burst's
        self.b_reused_ids = 0       # B responses to a burst whose ID had been used before

    # Set-up
    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("compressor_readout_valid", "compressor_readout_beat", "firstpath_readout_valid",
                     "firstpath_readout_toa", "control_readout_ring_init", "m_axi_awready",
                     "m_axi_wready", "m_axi_bvalid", "m_axi_bid", "m_axi_bresp"):
            getattr(dut, name).value = 0
        dut.control_ctx_cfg.value = 0
        dut.control_ctx_status.value = 0
        dut.control_readout_ring.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        for _ in range(3):
            await FallingEdge(dut.clk)
        # Nothing is held or offered in reset, and no record is in flight after it
        for name in ("readout_control_busy", "readout_compressor_ready", "m_axi_awvalid",
                     "m_axi_wvalid", "m_axi_bready"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        dut.rst_n.value = 1

    def ring_init(self, base, stride, count):
        self.ring_init_request = (base, stride, count)

    def add(self, capture):
        self.captures.append(capture)
        self.queue.append(capture)

    # Slave hooks
    def _classify(self, burst):
        ring = self.ring
        offset = (burst.addr - ring.base) % ADDRESS_SPACE
        slot = offset // ring.stride if ring.stride else -1
        within = offset - slot * ring.stride if ring.stride else -1
        capture = ring.slots.get(slot)
        if capture is None or capture.fate != "allocated" or capture.published or slot >= ring.count:
            self.errors.append(f"burst at {burst.addr:#x} outside any slot in flight")
            return
        burst.slot, burst.capture = slot, capture
        burst.header = within < 16 * capture.header_beats
        if within + 16 * burst.length > capture.record_bytes:
            self.errors.append(f"burst at {burst.addr:#x} runs past record {capture.sequence}")
        if burst.header and within == 0:
            # The chosen rule: a header goes out only after every other burst of its record has
            # its B response, so a stub can never be overtaken by an original header
            others = [b for b in self.slave.slot_outstanding(slot)]
            if others:
                self.errors.append(f"header of record {capture.sequence} issued with "
                                   f"{len(others)} bursts of it outstanding")
            self.header_parts[capture.sequence] = self.header_parts.get(capture.sequence, 0) + 1
            if self.header_parts[capture.sequence] > 1:
                self.errors.append(f"record {capture.sequence} got a second header")
        if (burst.addr + 16 * burst.length) % 4096 == 0 and within + 16 * burst.length < capture.record_bytes:
            self.page_cuts += 1
        if burst.addr + 16 * burst.length > ADDRESS_SPACE:
            self.errors.append(f"burst at {burst.addr:#x} runs past the 40-bit address space")
        if burst.header and within != 0:
            self.header_tails += 1
        if burst.header and within != 0 and self.header_parts.get(capture.sequence, 0) == 0:
            self.errors.append(f"record {capture.sequence}: header tail before header start")
        if not burst.header and self.header_parts.get(capture.sequence, 0):
            self.errors.append(f"record {capture.sequence}: payload after its header")

    def _respond(self, burst):
        if burst.capture is None:
            return OKAY
        kind = "header" if burst.header else "payload"
        key = (burst.capture.sequence, kind)
        part = sum(1 for k in self.injected if k[:2] == key)
        resp = self.inject.get((burst.capture.sequence, kind, part), OKAY)
        burst.hold = self.hold.get((burst.capture.sequence, kind, part), 0)
        self.injected.append((burst.capture.sequence, kind, part))
        if resp != OKAY:
            if burst.header:
                self.ring.header_failed(burst.capture)
            else:
                burst.capture.stub = True
        return resp

    # Per-cycle work
    def _drive_ring(self):
        dut = self.dut
        dut.control_readout_ring_init.value = 0
        if self.ring_init_request is not None:
            base, stride, count = self.ring_init_request
            self.ring_init_request = None
            self.consumer = 0
            self.consume_at = []
            for capture in self.ring.slots.values():
                if not capture.published:
                    capture.retired = True
            self.ring.init(base, stride, count)
            self.ring_init_cycle = self.cycle
            dut.control_readout_ring_init.value = 1
            self.ring_cfg = (base, stride, count)
        elif (self.consume_at and self.consume_at[0] <= self.cycle and not self.consume_hold
              and self.consume_budget != 0):
            self.consume_at.pop(0)
            self.consumer = (self.consumer + 1) % self.ring.count
            if self.consume_budget is not None:
                self.consume_budget -= 1
        base, stride, count = getattr(self, "ring_cfg", (0, 0, 0))
        dut.control_readout_ring.value = pack(RING_CFG_FIELDS, {
            "base": base, "stride": stride, "count": count, "consumer": self.consumer})

    def _load_next(self):
        """Load the next capture's context once its tag is free, as control does at capture
        start. A wait counts only in cycles in which the capture could otherwise start."""
        if not self.queue or getattr(self.queue[0], "loaded_at", None) is not None:
            return
        capture = self.queue[0]
        if self.assign_tags:
            # Next free tag after the last one given out
            for step in range(1, CONTEXTS + 1):
                tag = (self.last_tag + step) % CONTEXTS
                if self.tag_busy[tag] is None:
                    capture.tag = self.last_tag = tag
                    break
        if self.tag_busy[capture.tag] is not None:
            if self.current is None and self.cycle >= self.not_before:
                self.tag_waits += 1
            return
        earlier = self.tag_owner.get(capture.tag)
        if earlier is not None:
            earlier.tag_reused = True
        self.tag_owner[capture.tag] = capture
        self.tag_busy[capture.tag] = capture
        capture.loaded_at = self.cycle
        self.contexts[capture.tag] = capture.cfg()
        self.statuses[capture.tag] = capture.status()
        self.dut.control_ctx_cfg.value = pack_array(CAPTURE_CFG_FIELDS, self.contexts)
        self.dut.control_ctx_status.value = pack_array(CAPTURE_STATUS_FIELDS, self.statuses)

    def _drive_stream(self):
        dut = self.dut
        if not self.presenting:
            self._load_next()
            if (self.current is None and self.queue and self.cycle >= self.not_before
                    and getattr(self.queue[0], "loaded_at", None) is not None
                    and self.cycle >= self.queue[0].loaded_at + CONTEXT_LEAD):
                capture = self.queue.pop(0)
                self.started_at[capture.sequence] = self.cycle
                self.not_before = self.cycle + getattr(capture, "pace", self.pace)
                self.current = capture
                self.beats = capture.beats()
                self.beat_index = 0
                self._schedule_results(capture)
                self._load_next()
            if self.current is not None and self.rng.random() >= self.in_idle:
                dut.compressor_readout_beat.value = pack(PAYLOAD_BEAT_FIELDS,
                                                         self.beats[self.beat_index])
                self.presenting = True
        dut.compressor_readout_valid.value = int(self.presenting)

    def _schedule_results(self, capture):
        """Queue the capture's K results. Some may be sent from the capture's start, before its
        payload reaches the readout; the others after their code's last beat."""
        from_start = self.rng.random() < self.result_from_start
        from_start = from_start or capture.sequence in self.result_early
        for code in range(capture.codes):
            delay = self.rng.randint(*(self.result_start_delay if from_start else self.result_delay))
            delay += self.result_hold.get(capture.sequence, 0)
            self.results.append({"capture": capture, "code": code, "delay": delay,
                                 "due": self.cycle + delay if from_start else None})

    def _drive_results(self):
        """The estimator answers in capture and code order, one result a cycle at most."""
        dut = self.dut
        dut.firstpath_readout_valid.value = 0
        if self.results and self.results[0]["due"] is not None and self.results[0]["due"] <= self.cycle:
            entry = self.results.pop(0)
            capture = entry["capture"]
            computed, toa = capture.results[entry["code"]]
            dut.firstpath_readout_valid.value = 1
            dut.firstpath_readout_toa.value = pack(TOA_RESULT_FIELDS, {
                "tag": capture.tag, "code": entry["code"], "computed": computed, "toa": toa})
            capture.results_sent = getattr(capture, "results_sent", 0) + 1
            capture.last_result_at = self.cycle
            if capture.results_sent == capture.codes and capture in self.waiting:
                self.waiting.remove(capture)
            if getattr(capture, "tag_reused", False):
                self.results_after_reuse += 1

    def _sample_stream(self):
        dut = self.dut
        if self.presenting and not int(dut.readout_compressor_ready.value):
            self.held += 1
            self.held_cycles.append(self.cycle)
            if int(dut.payload_count.value) < PAYLOAD_FIFO_BEATS:
                self.held_with_room += 1
        if self.presenting and int(dut.readout_compressor_ready.value):
            capture = self.current
            beat = self.beats[self.beat_index]
            if self.beat_index == 0:
                capture.first_beat_at = self.cycle
                self.ring.first_beat(capture, self.consumer)
                self._first_beat_waits(capture)
            if beat["code_last"]:
                for entry in self.results:
                    if entry["capture"] is capture and entry["code"] == beat["code"] and entry["due"] is None:
                        entry["due"] = self.cycle + 1 + entry["delay"]
            self.beat_index += 1
            self.presenting = False
            if self.beat_index == len(self.beats):
                self.current = None
                capture.last_beat_at = self.cycle

    def _first_beat_waits(self, capture):
        """Every capture waits for its results from its first beat. Once GIVE_UP_AT captures
        wait, the oldest is given up: its unanswered codes are reported as not computed and
        their results, when they come, must change nothing."""
        self.waiting.append(capture)
        self.max_waiting = max(self.max_waiting, len(self.waiting))
        while len(self.waiting) >= GIVE_UP_AT:
            oldest = self.waiting.pop(0)
            oldest.given_up_from = getattr(oldest, "results_sent", 0)
            self.given_up.append(oldest)

    def _sample_events(self):
        dut = self.dut
        release = int(dut.readout_control_release.value)
        if release & (1 << 3):
            tag = release & 7
            capture = self.tag_busy[tag]
            if capture is None:
                self.errors.append(f"release of tag {tag} with no capture")
            else:
                capture.released += 1
                # The context goes back the cycle after the capture's last beat, whatever its
                # first-path results are doing
                if getattr(capture, "last_beat_at", None) != self.cycle - 1:
                    self.errors.append(f"tag {tag} of capture {capture.sequence} released in cycle "
                                       f"{self.cycle}, its last beat was in cycle "
                                       f"{getattr(capture, 'last_beat_at', None)}")
                self.tag_busy[tag] = None
                if self.scribble is not None:
                    junk = Capture(self.scribble, 0xFFFF_FFFF, tag)
                    self.contexts[tag] = junk.cfg()
                    self.statuses[tag] = junk.status()
                    dut.control_ctx_cfg.value = pack_array(CAPTURE_CFG_FIELDS, self.contexts)
                    dut.control_ctx_status.value = pack_array(CAPTURE_STATUS_FIELDS, self.statuses)
        for name in ("discarded", "bus_error", "fatal"):
            if int(getattr(dut, f"readout_control_{name}").value):
                self.events[name] += 1
        if int(dut.readout_control_fatal.value):
            self.ring.halted = True
            oldest = [c for c in self.ring.epoch if not c.published and not c.retired]
            if not oldest or not oldest[0].fatal:
                self.errors.append("fatal error reported for a record that is not the first "
                                   "failed header of the ring")
        if int(dut.readout_control_published.value):
            self.events["published"] += 1
            self._check_publication(int(dut.readout_control_producer.value))

    def _check_publication(self, producer):
        ring = self.ring
        slot = (producer - 1) % ring.count
        capture = ring.slots.get(slot)
        if capture is None or capture.published:
            self.errors.append(f"slot {slot} published with no record in it")
            return
        in_order = [c for c in ring.pending if c.fate == "allocated" and not c.published
                    and not c.fatal and not c.retired]
        if in_order and in_order[0] is not capture:
            self.errors.append(f"record {capture.sequence} published before {in_order[0].sequence}")
        discarded, dropped = ring.carried(capture)
        expected = capture.record(discarded, dropped)
        base = ring.slot_address(slot)
        capture.header_seen = expected[:capture.header_beats]
        for beat, want in enumerate(expected):
            got = self.slave.memory.get((base + 16 * beat) % ADDRESS_SPACE)
            if got != want:
                self.errors.append(f"record {capture.sequence} beat {beat}: got "
                                   f"{got if got is None else hex(got)} want {want:#x}")
                break
        capture.published = True
        self.published.append(capture)
        ring.published(capture)
        delay = self.rng.randint(*self.consume_delay)
        self.consume_at.append(self.cycle + delay)

    async def step(self):
        await FallingEdge(self.dut.clk)
        await self.cycle_work()

    async def cycle_work(self):
        dut = self.dut
        self.cycle += 1
        self._drive_ring()
        self._drive_stream()
        self._drive_results()
        self.slave.drive(dut, self.cycle)
        await Timer(SETTLE_NS, unit="ns")
        if (self.slave.w_ready and not int(dut.m_axi_wvalid.value)
                and int(dut.u_writer.queue_count.value) != 0):
            self.w_idle_with_beats += 1
        # A full burst's worth of payload is held, so some burst is always ready to play
        if (self.slave.w_ready and not int(dut.m_axi_wvalid.value)
                and int(dut.payload_count.value) >= MAX_BURST_BEATS):
            self.w_idle_with_burst_held += 1
        self._sample_events()
        self._sample_stream()
        sent = self.slave.sample(dut, self.cycle)
        self.peak_outstanding = max(self.peak_outstanding, len(self.slave.outstanding))
        if sent is not None:
            if any(b.number < sent.number for b in self.slave.outstanding.values()):
                self.b_overtaking += 1
            if sent.number >= MAX_OUTSTANDING:
                self.b_reused_ids += 1
        if sent is not None and sent.capture is not None:
            in_flight = len({b.slot for b in self.slave.outstanding.values() if b.slot is not None})
            self.max_in_flight_slots = max(self.max_in_flight_slots, in_flight)
        # Run a few cycles past the first error so that the bound checker reports too
        if self.errors or self.slave.errors:
            self.error_cycles += 1
            if self.error_cycles > 5:
                raise RecordAssertionError("; ".join((self.errors + self.slave.errors)[:4]))

    def idle(self):
        return (self.current is None and not self.queue and not self.results
                and not self.slave.outstanding and not self.slave.waiting_w
                and not int(self.dut.readout_control_busy.value)
                and all(self.tag_busy[tag] is None for tag in range(CONTEXTS)))

    async def run_until_idle(self, limit):
        """Run until every capture has left and the readout is idle, with a cycle watchdog."""
        start = self.cycle
        quiet = 0
        while quiet < 40:
            await self.step()
            quiet = quiet + 1 if self.idle() else 0
            if self.cycle - start > limit:
                raise SimTimeoutError(f"watchdog: not idle after {limit} cycles, "
                                  f"{len(self.queue)} captures queued, {len(self.results)} results "
                                  f"unsent, busy {int(self.dut.readout_control_busy.value)}")

    def final_checks(self):
        """Every capture has one release, and every allocated record was published or was
        lost to the halt; discards and stubs were reported."""
        expected = {"published": 0, "discarded": 0, "bus_error": 0, "fatal": 0}
        for capture in self.captures:
            if capture.fate == "lost":
                continue
            assert capture.released == 1, f"capture {capture.sequence} released {capture.released} times"
            if capture.fatal:
                expected["fatal"] += 1
                assert not capture.published, f"record {capture.sequence} with a failed header published"
            elif capture.published:
                expected["published"] += 1
                expected["bus_error"] += int(capture.stub)
            else:
                expected["discarded"] += 1
        assert self.events == expected, f"events {self.events}, expected {expected}"


async def limit_rate_bench(dut, seed, base, share=0.8, stride=0x100):
    """A started bench whose W is ready in ceil(256 x share) cycles of every 256, refused in one
    stretch for the rest, with B responses reordered within 64 cycles."""
    bench = Bench(dut, seed)
    await bench.start()
    bench.ring_init(base, stride, 64)
    window = 256
    ready_cycles = -(-round(window * share * 1e6) // 1000000)
    phase = bench.rng.randrange(window)
    bench.slave.w_ready_pattern = lambda cycle: (cycle + phase) % window < ready_cycles
    bench.slave.b_delay = (1, 64)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    return bench


async def reset_under_traffic(dut, bench):
    """Assert reset between clock edges, check the outputs in reset and forget every record."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(SETTLE_NS, unit="ns")
    for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "readout_compressor_ready",
                 "readout_control_busy"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    for capture in bench.captures:
        if not capture.published:
            capture.fate = "lost"
    bench.queue.clear()
    bench.current = None
    bench.presenting = False
    bench.tag_busy = [None] * CONTEXTS
    bench.results = []
    bench.waiting = []
    bench.slave.reset()
    bench.ring.reset()
    bench.published = []
    bench.events = {"discarded": 0, "bus_error": 0, "fatal": 0, "published": 0}
    bench.captures = []
    dut.compressor_readout_valid.value = 0
    dut.firstpath_readout_valid.value = 0


@cocotb.test()
async def records_all_formats(dut):
    """Records of every format and K, a ready bus and an ample ring."""
    bench = Bench(dut, 101)
    await bench.start()
    bench.ring_init(0x12_3456_0000, 0x1000, 64)
    for fmt in (RAW, TAP_FLOAT, BLOCK_FLOAT):
        for codes in (1, 2, 3, 4):
            bench.add(Capture(bench.rng, len(bench.captures), len(bench.captures) % CONTEXTS,
                              fmt=fmt, codes=codes, dropped=bench.rng.randint(0, 3)))
    await bench.run_until_idle(20000)
    bench.final_checks()
    assert len(bench.published) == 12
    dut._log.info(f"{len(bench.published)} records checked in {bench.cycle} cycles")


@cocotb.test()
async def random_backpressure(dut):
    """Random AW, W and B backpressure, reordered B responses with a few very slow ones, so
    the ID counter wraps past an outstanding burst, input gaps and a small ring that software
    drains late, so some records are discarded whole."""
    bench = Bench(dut, 202)
    await bench.start()
    bench.ring_init(0x00_8000_0000, 0x400, 6)
    bench.slave.aw_ready_prob = 0.6
    bench.slave.w_ready_prob = 0.7
    bench.slave.b_delay = (0, 60)
    bench.slave.slow_prob = 0.05
    bench.slave.reorder = True
    bench.in_idle = 0.3
    bench.consume_delay = (0, 150)
    for number in range(40):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, length=bench.rng.randint(15, 40),
                          codes=bench.rng.randint(1, 2), dropped=bench.rng.randint(0, 2)))
    await bench.run_until_idle(60000)
    bench.final_checks()
    discarded = sum(1 for c in bench.captures if c.fate == "discarded")
    dut._log.info(f"{len(bench.published)} published, {discarded} discarded at the ring, "
                  f"up to {bench.max_in_flight_slots} records with bursts in flight")
    assert discarded > 0 and len(bench.published) > 10


@cocotb.test()
async def page_boundaries(dut):
    """Slots that straddle 4 KB boundaries, including a header that crosses one."""
    bench = Bench(dut, 303)
    await bench.start()
    # Stride 0x230 puts slot starts at every 16-byte position modulo 4 KB over time; the base
    # puts slot 1's header across the first boundary
    bench.ring_init(0x7F_FFFF_F000 - 0x230 - 0x20, 0x230, 23)
    bench.slave.aw_ready_prob = 0.8
    bench.slave.w_ready_prob = 0.8
    bench.slave.b_delay = (0, 20)
    bench.slave.reorder = True
    for number in range(24):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, codes=4, fmt=TAP_FLOAT,
                          length=bench.rng.randint(15, 28)))
    bench.consume_delay = (0, 50)
    await bench.run_until_idle(40000)
    bench.final_checks()
    discarded = sum(1 for c in bench.captures if c.fate == "discarded")
    dut._log.info(f"{len(bench.published)} published, {discarded} discarded, "
                  f"{bench.header_tails} header tails after a 4 KB boundary, "
                  f"{bench.page_cuts} payload bursts cut at a boundary")
    assert len(bench.published) + discarded == 24 and len(bench.published) >= 12
    assert bench.header_tails > 0 and bench.page_cuts > 0


@cocotb.test()
async def payload_errors_two_in_flight(dut):
    """SLVERR and DECERR on payload bursts while the next record is in flight: stubs are
    published in turn, and the header of a failed record waits for all its B responses."""
    bench = Bench(dut, 404)
    await bench.start()
    bench.ring_init(0x01_0000_0000, 0x1000, 16)
    bench.slave.b_delay = (5, 80)
    bench.slave.reorder = True
    bench.slave.aw_ready_prob = 0.9
    for number in range(10):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=2, length=60))
    bench.inject = {(1, "payload", 0): SLVERR, (4, "payload", 3): DECERR, (5, "payload", 1): SLVERR,
                    (8, "payload", 4): DECERR}
    await bench.run_until_idle(40000)
    bench.final_checks()
    stubs = [c.sequence for c in bench.published if c.stub]
    assert stubs == [1, 4, 5, 8], f"stubs {stubs}"
    assert len(bench.published) == 10


@cocotb.test()
async def header_error_halts_ring(dut):
    """DECERR on a header with later records in flight: the ring halts, nothing more is
    published, later records are discarded and counted, and RING_INIT restarts it."""
    bench = Bench(dut, 505)
    await bench.start()
    bench.ring_init(0x02_0000_0000, 0x800, 32)
    bench.slave.b_delay = (20, 60)
    bench.slave.reorder = True
    for number in range(6):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT, codes=1, length=40))
    bench.inject = {(2, "header", 0): DECERR, (3, "payload", 0): SLVERR}
    # Record 4's payload answers only after the halt, so its header must never be written
    bench.hold = {(4, "payload", 0): 400}
    await bench.run_until_idle(30000)
    assert bench.ring.halted, "no fatal error seen"
    assert [c.sequence for c in bench.published] == [0, 1]
    assert bench.header_parts.get(4, 0) == 0, "header written after the ring halted"
    # After the halt every new capture is discarded
    for number in range(6, 9):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=1, length=20))
    await bench.run_until_idle(20000)
    assert [c.sequence for c in bench.published] == [0, 1]
    # RING_INIT clears the halt; the next header counts every record lost since record 1
    bench.ring_init(0x02_0000_0000, 0x800, 32)
    for number in range(9, 12):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=BLOCK_FLOAT, codes=2, length=33))
    await bench.run_until_idle(30000)
    bench.final_checks()
    assert [c.sequence for c in bench.published] == [0, 1, 9, 10, 11]


@cocotb.test()
async def halted_discards_counted(dut):
    """DECERR on record 0's header with ten or more records in flight, and record 1's header
    failing too, then short captures while the ring is halted. Only record 0 is fatal, every
    other record is discarded and counted, and after RING_INIT the next header's discarded count
    equals the number of discard events."""
    bench = Bench(dut, 515)
    await bench.start()
    bench.ring_init(0x09_0000_0000, 0x400, 32)
    bench.slave.b_delay = (0, 10)
    bench.slave.reorder = True
    bench.result_delay = (0, 5)
    bench.consume_delay = (0, 10)
    # Record 0's payload answers late, so records 1 to 9 stream in behind it; its header and
    # record 1's header then fail
    bench.hold = {(0, "payload", 0): 300, (0, "header", 0): 40}
    bench.inject = {(0, "header", 0): DECERR, (1, "header", 0): DECERR}
    for number in range(10):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT, codes=1, length=15,
                          dropped=bench.rng.randint(0, 3)))
    # Short captures come back to back from 300 cycles after record 9, about when the ring halts,
    # so some are discarded while the halted records retire
    for number in range(10, 40):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT, codes=1, length=15,
                          dropped=bench.rng.randint(0, 3)))
    bench.captures[9].pace = 300
    both = 0
    in_flight = 0
    start = bench.cycle
    while bench.queue or bench.current is not None:
        await bench.step()
        in_flight = max(in_flight, sum(1 for c in bench.captures if c.fate == "allocated"
                                       and not c.published and not c.retired))
        # The count must take an intake discard and a retired record in the same cycle
        if int(dut.u_intake.intake_discarded.value) and int(dut.u_intake.giveback_counted_q.value):
            both += 1
        assert bench.cycle - start < 20000, "watchdog: captures not taken"
    await bench.run_until_idle(20000)
    assert bench.ring.halted and bench.events["fatal"] == 1, f"events {bench.events}"
    assert not bench.published
    assert bench.captures[0].fatal and bench.captures[1].header_failed and not bench.captures[1].fatal
    discard_events = bench.events["discarded"]
    bench.ring_init(0x09_0000_0000, 0x400, 32)
    for number in range(40, 43):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=2, length=20))
    await bench.run_until_idle(20000)
    bench.final_checks()
    first = bench.published[0]
    reported = (first.header_seen[1] >> 80) & 0xFFFF
    dut._log.info(f"{in_flight} records in flight at the halt, {discard_events} discard events, "
                  f"{both} cycles with an intake and a retired discard together, next header "
                  f"reports {reported}")
    assert [c.sequence for c in bench.published] == [40, 41, 42]
    assert in_flight >= 8 and both > 0
    assert reported == discard_events == 39, f"header {reported}, events {discard_events}"


@cocotb.test()
async def unpublished_records_give_back_counts(dut):
    """Counts carried by records that are never published reach the next published header.
    Two captures are discarded at a full ring, the next record carries them, and it is then
    discarded because the record before it fails its header, which was carrying nothing."""
    bench = Bench(dut, 525)
    await bench.start()
    bench.ring_init(0x0A_0000_0000, 0x400, 8)
    bench.slave.b_delay = (0, 10)
    bench.consume_budget = 0
    bench.hold = {(6, "payload", 0): 900}
    bench.inject = {(6, "header", 0): DECERR}

    def short(number):
        return Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT, codes=1, length=15,
                       dropped=bench.rng.randint(1, 5))

    async def stream(numbers):
        for number in numbers:
            bench.add(short(number))
        start = bench.cycle
        while bench.queue or bench.current is not None:
            await bench.step()
            assert bench.cycle - start < 5000, "watchdog: captures not taken"

    # Records 0 to 5 are published and kept by software, record 6 waits for its payload response,
    # and captures 7 and 8 find the ring full
    await stream(range(9))
    for _ in range(100):
        await bench.step()
    assert [c.sequence for c in bench.published] == list(range(6))
    assert [c.fate for c in bench.captures[7:9]] == ["discarded"] * 2
    # Software frees one slot: record 9 takes it and carries both discards, capture 10 is discarded
    bench.consume_budget = 1
    await stream([9, 10])
    assert bench.captures[9].fate == "allocated" and bench.captures[10].fate == "discarded"
    # Record 6's header fails, record 9 is discarded as it retires, and more captures are refused
    await stream(range(11, 15))
    await bench.run_until_idle(20000)
    assert bench.events["fatal"] == 1 and bench.captures[6].fatal
    bench.consume_budget = None
    bench.ring_init(0x0A_0000_0000, 0x400, 8)
    await stream([15, 16])
    await bench.run_until_idle(20000)
    bench.final_checks()
    first = bench.published[6]
    discarded = (first.header_seen[1] >> 80) & 0xFFFF
    dropped = (first.header_seen[0] >> 112) & 0xFFFF
    expected_dropped = sum(c.dropped_before for c in bench.captures[6:16])
    dut._log.info(f"record 15 reports {discarded} discarded and {dropped} dropped")
    assert [c.sequence for c in bench.published[6:]] == [15, 16]
    assert discarded == 8 and dropped == expected_dropped


@cocotb.test()
async def ring_wraps_address_space(dut):
    """A ring whose slots run past the top of the 40-bit address space and continue at 0."""
    bench = Bench(dut, 616)
    await bench.start()
    stride = 0x300
    bench.ring_init(ADDRESS_SPACE - 3 * stride - 0x40, stride, 8)
    bench.slave.aw_ready_prob = 0.8
    bench.slave.b_delay = (0, 20)
    bench.slave.reorder = True
    bench.consume_delay = (0, 30)
    for number in range(20):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT,
                          codes=bench.rng.randint(1, 2), length=bench.rng.randint(15, 40)))
    await bench.run_until_idle(30000)
    bench.final_checks()
    low = sum(1 for address in bench.slave.memory if address < 0x1000)
    high = sum(1 for address in bench.slave.memory if address >= ADDRESS_SPACE - 0x1000)
    dut._log.info(f"{len(bench.published)} published, {high} beats below 2^40 and {low} above 0")
    assert len(bench.published) + sum(1 for c in bench.captures if c.fate == "discarded") == 20
    assert len(bench.published) >= 12 and low > 0 and high > 0


@cocotb.test()
async def ring_full_discards(dut):
    """Software holds the consumer: records past RING_COUNT - 1 are discarded whole, nothing of
    them reaches memory, and the next published header counts them."""
    bench = Bench(dut, 606)
    await bench.start()
    bench.ring_init(0x03_0000_0000, 0x600, 4)
    bench.consume_hold = True
    for number in range(7):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT, codes=2,
                          length=30, dropped=number))
    await bench.run_until_idle(20000)
    assert [c.sequence for c in bench.published] == [0, 1, 2]
    assert [c.fate for c in bench.captures] == ["allocated"] * 3 + ["discarded"] * 4
    bench.consume_hold = False
    bench.consume_delay = (0, 0)
    for _ in range(20):
        await bench.step()
    # The first record after the discards carries their dropped captures past 16 bits
    for number in range(7, 10):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=1, length=16,
                          dropped=0xFFF0 if number == 7 else 1))
    await bench.run_until_idle(20000)
    bench.final_checks()
    assert [c.sequence for c in bench.published] == [0, 1, 2, 7, 8, 9]


@cocotb.test()
async def first_path_results(dut):
    """Results that come before a capture's payload has ended and results that come thousands of
    cycles after its last beat, some not computed. While one header waits, later records'
    payloads keep flowing, more than 16 records wait at once, and publication stays in order."""
    bench = Bench(dut, 707)
    await bench.start()
    bench.ring_init(0x04_0000_0000, 0x1000, 32)
    bench.in_idle = 0.2
    bench.slave.b_delay = (0, 30)
    bench.slave.reorder = True
    bench.consume_delay = (0, 20)
    bench.result_from_start = 0.3
    bench.result_delay = (0, 30)
    # Capture 8's results come 3,000 cycles after its codes end, and capture 20's 1,500
    bench.result_hold = {8: 3000, 20: 1500}
    bench.result_early = {0, 4}
    for number in range(28):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, codes=bench.rng.randint(1, 4),
                          length=bench.rng.randint(15, 40), computed=0.7))
    payload_before_header = 0
    records_waiting = 0
    start = bench.cycle
    while bench.cycle - start < 3000:
        await bench.step()
        waiting = [c for c in bench.captures if hasattr(c, "last_beat_at") and c.fate == "allocated"
                   and not c.published]
        records_waiting = max(records_waiting, len(waiting))
    assert all(c.sequence < 8 for c in bench.published), \
        "a record published before capture 8's results came"
    payload_before_header = sum(1 for c in bench.captures if c.sequence > 0 and c.fate == "allocated"
                                and any(addr >= bench.ring.slot_address(c.slot)
                                        + 16 * c.header_beats for addr in bench.slave.memory
                                        if bench.ring.slot_address(c.slot) <= addr
                                        < bench.ring.slot_address(c.slot) + c.record_bytes))
    await bench.run_until_idle(20000)
    bench.final_checks()
    late = [c for c in bench.captures if c.last_result_at - c.last_beat_at > 1000]
    not_computed = sum(1 for c in bench.published for computed, _ in c.results if not computed)
    early = sum(1 for c in bench.captures if c.last_result_at < c.last_beat_at)
    dut._log.info(f"{len(bench.published)} published, {payload_before_header} later records had "
                  f"payload in memory before the first header, up to {records_waiting} records "
                  f"waiting, {len(late)} captures with results over 1,000 cycles late, {early} with "
                  f"every result before the last beat, {not_computed} TOAs not computed")
    assert len(bench.published) == 28
    assert payload_before_header >= 6 and records_waiting > 16
    assert len(late) >= 2 and early >= 1 and not_computed > 0


@cocotb.test()
async def reset_mid_burst(dut):
    """A reset while W bursts are in flight, then RING_INIT and a first beat in the first
    cycle after it."""
    bench = Bench(dut, 808)
    await bench.start()
    bench.ring_init(0x05_0000_0000, 0x1000, 8)
    bench.slave.w_ready_prob = 0.5
    bench.slave.b_delay = (10, 30)
    for number in range(3):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=4, length=64))
    started = False
    for _ in range(4000):
        await bench.step()
        if int(dut.m_axi_wvalid.value) and bench.slave.outstanding and bench.cycle > 60:
            started = True
            break
    assert started, "no burst in flight to reset under"
    await reset_under_traffic(dut, bench)
    # The contexts are loaded in reset, so that the first beat can come in the first cycle after it
    bench.add(Capture(bench.rng, 100, 3, fmt=TAP_FLOAT, codes=1, length=15))
    bench.add(Capture(bench.rng, 101, 4, fmt=RAW, codes=2, length=17))
    for _ in range(CONTEXT_LEAD):
        await bench.step()
    await FallingEdge(dut.clk)
    # First cycle after reset: RING_INIT and the first beat of a new capture together
    dut.rst_n.value = 1
    bench.ring_init(0x06_0000_0000, 0x800, 4)
    bench.slave.w_ready_prob = 1.0
    await bench.cycle_work()
    assert int(dut.compressor_readout_valid.value) == 1, "first beat not offered after reset"
    assert int(dut.control_readout_ring_init.value) == 1
    await bench.run_until_idle(10000)
    bench.final_checks()
    assert [c.sequence for c in bench.published] == [100, 101]
    assert bench.published[0].slot == 0


@cocotb.test()
async def sustained_rate(dut):
    """Raw N = 15, K = 1 at the gap-free limit: one capture every 15 cycles, W accepted 90% of
    cycles and B within 64 cycles. The readout must keep up without holding the stream."""
    bench = Bench(dut, 909)
    await bench.start()
    bench.ring_init(0x07_0000_0000, 0x100, 64)
    bench.slave.w_ready_prob = 0.9
    bench.slave.b_delay = (40, 64)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    for number in range(40):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=1, length=15))
    # Each capture's 9 beats are offered from the start of its 15-cycle slot, after RING_INIT
    bench.pace = 15
    bench.not_before = 3
    await bench.run_until_idle(20000)
    bench.final_checks()
    starts = [bench.started_at[number] for number in range(40)]
    late = [number for number in range(1, 40) if starts[number] - starts[number - 1] != 15]
    dut._log.info(f"{len(bench.published)} records, stream held {bench.held} cycles, "
                  f"{len(late)} captures late, up to {bench.max_in_flight_slots} records with "
                  f"bursts in flight")
    assert len(bench.published) == 40
    assert not late and bench.held == 0, f"readout fell behind: late {late}, held {bench.held_cycles}"


@cocotb.test()
async def sustained_rate_window(dut):
    """Raw N = 15, K = 1 at the gap-free limit for 200 captures, with W ready in ceil(256 x 0.8)
    cycles of every 256 and refused in one stretch for the rest, the burstiest pattern the
    specification allows, and B within 64 cycles. The stream is never held, and W is never idle
    while the writer has a beat queued."""
    bench = await limit_rate_bench(dut, 910, 0x07_4000_0000)
    captures = 200
    for number in range(captures):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=1, length=15))
    bench.pace = 15
    bench.not_before = 3
    await bench.run_until_idle(40000)
    bench.final_checks()
    starts = [bench.started_at[number] for number in range(captures)]
    late = [number for number in range(1, captures) if starts[number] - starts[number - 1] != 15]
    dut._log.info(f"{len(bench.published)} records, stream held {bench.held} cycles, "
                  f"{len(late)} captures late, W idle with a beat queued {bench.w_idle_with_beats} cycles")
    assert len(bench.published) == captures
    assert bench.w_idle_with_beats == 0, f"W idle in {bench.w_idle_with_beats} ready cycles with a beat queued"
    assert not late and bench.held == 0, f"readout fell behind: late {late}, held {bench.held_cycles}"


@cocotb.test()
async def header_bursts_at_rate(dut):
    """Raw N = 15, K = 1 at the gap-free limit for 400 captures with W ready in 205 of every 256
    cycles and B within 64 cycles. The results of every 24th capture are held 400 cycles, so the
    answers behind them arrive together and their 3-beat headers go out back to back. W must
    never be idle while the payload FIFO holds a full burst of beats."""
    bench = await limit_rate_bench(dut, 911, 0x07_8000_0000)
    captures = 400
    bench.result_hold = {number: 400 for number in range(0, captures, 24)}
    for number in range(captures):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=1, length=15))
    bench.pace = 15
    bench.not_before = 3
    await bench.run_until_idle(60000)
    bench.final_checks()
    dut._log.info(f"{len(bench.published)} records, stream held {bench.held} cycles, W idle "
                  f"with a full burst held {bench.w_idle_with_burst_held} cycles")
    assert len(bench.published) == captures
    assert bench.w_idle_with_burst_held == 0, \
        f"W idle in {bench.w_idle_with_burst_held} ready cycles with a full burst of payload held"


@cocotb.test()
async def w_ahead_of_aw(dut):
    """AW ready in one cycle of twenty, fewer than the bursts coming in, so W bursts are often
    complete before their AW is taken. Every record must still land whole, and W may lead AW by
    six bursts at most."""
    bench = Bench(dut, 912)
    await bench.start()
    bench.ring_init(0x07_c000_0000, 0x1000, 32)
    bench.slave.aw_ready_prob = 0.05
    bench.slave.b_delay = (0, 40)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    # Short records, so that most bursts are a few beats and W can finish several early
    for number in range(60):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=1, length=15))
    await bench.run_until_idle(40000)
    bench.final_checks()
    dut._log.info(f"{len(bench.published)} published, W up to {bench.slave.w_lead_max} bursts "
                  f"ahead of AW")
    assert len(bench.published) == 60
    assert 0 < bench.slave.w_lead_max <= 6, f"W led AW by {bench.slave.w_lead_max} bursts"


@cocotb.test()
async def slow_responses_wrap_ids(dut):
    """Some B responses take hundreds of cycles while later ones return at once, so sixteen
    bursts are outstanding and the ID counter comes round to an ID still in use. Records wait
    for the slow responses before they are published, so with some stimulus seeds the ring fills
    and the model discards whole records; the published and discarded records and the event
    counts follow the model. The stimulus seed is the plusarg stimulus_seed (1010 by default)."""
    seed = int(cocotb.plusargs.get("stimulus_seed", 1010))
    bench = Bench(dut, seed)
    await bench.start()
    bench.ring_init(0x08_0000_0000, 0x100, 40)
    bench.slave.b_delay = (0, 8)
    bench.slave.w_ready_prob = 0.7
    bench.slave.slow_prob = 0.08
    bench.slave.slow_delay = (300, 600)
    bench.slave.reorder = True
    bench.consume_delay = (0, 5)
    bench.result_delay = (0, 0)
    for number in range(60):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT, codes=1, length=15))
    # The random slow responses alone left the limit unreached with some seeds, so every payload
    # burst of the first sixteen records is held as well. A record's payload can go as up to four
    # bursts when W catches up with it.
    for number in range(MAX_OUTSTANDING):
        for part in range(4):
            bench.hold[(number, "payload", part)] = 600
    start = bench.cycle
    while bench.queue or bench.current is not None or bench.slave.outstanding:
        await bench.step()
        assert bench.cycle - start < 20000, "watchdog: bursts still outstanding"
    await bench.run_until_idle(20000)
    bench.final_checks()

    # Records and counts as the model decided them at each record's first beat
    kept = [c.sequence for c in bench.captures if c.fate == "allocated"]
    discarded = [c.sequence for c in bench.captures if c.fate == "discarded"]
    assert len(kept) + len(discarded) == 60, "a capture never reached the ring decision"
    assert [c.sequence for c in bench.published] == kept, \
        f"published {[c.sequence for c in bench.published]}, model {kept}"
    assert bench.events == {"published": len(kept), "discarded": len(discarded),
                            "bus_error": 0, "fatal": 0}, \
        f"events {bench.events}, model {len(kept)} published and {len(discarded)} discarded"
    dut._log.info(f"seed {seed}: {len(kept)} published, {len(discarded)} discarded, up to "
                  f"{bench.peak_outstanding} bursts outstanding, {bench.b_overtaking} B responses "
                  f"ahead of an older burst, {bench.b_reused_ids} to a reused ID")

    # What the test is for, as the slave saw it
    assert bench.peak_outstanding == MAX_OUTSTANDING, \
        f"at most {bench.peak_outstanding} bursts outstanding, the limit of {MAX_OUTSTANDING} never reached"
    assert bench.b_overtaking > 0, "every B response came back in issue order"
    assert bench.b_reused_ids > 0, "the ID counter never came round"


@cocotb.test()
async def late_results_reused_tags(dut):
    """Raw N = 31 and 63, K = 1 at the gap-free limit, with first-path results 250 to 450 cycles
    after each capture's last beat. The stand-in for control has eight contexts, hands out the
    next free tag in turn and scribbles over a context once it is released, so tags are reused while
    older captures still wait for their results. No capture may wait for a context, the stream
    is never held, and every record is byte-exact."""
    bench = Bench(dut, 1111)
    await bench.start()
    bench.ring_init(0x0B_0000_0000, 0x400, 64)
    bench.slave.b_delay = (10, 60)
    bench.slave.reorder = True
    bench.consume_delay = (0, 20)
    bench.assign_tags = True
    bench.scribble = random.Random(1112)
    bench.result_delay = (250, 450)
    for number in range(80):
        length = 63 if bench.rng.random() < 0.25 else 31
        capture = Capture(bench.rng, number, 0, fmt=RAW, codes=1, length=length,
                          dropped=bench.rng.randint(0, 2), computed=0.8)
        # A capture of P = 2 periods lasts N cycles
        capture.pace = length
        bench.add(capture)
    bench.not_before = 3
    waiting = 0
    start = bench.cycle
    while bench.queue or bench.current is not None:
        await bench.step()
        waiting = max(waiting, sum(1 for c in bench.captures if hasattr(c, "last_beat_at")
                                   and getattr(c, "results_sent", 0) < c.codes))
        assert bench.cycle - start < 20000, "watchdog: captures not taken"
    await bench.run_until_idle(20000)
    bench.final_checks()
    starts = [bench.started_at[number] for number in range(80)]
    late = [number for number in range(1, 80)
            if starts[number] - starts[number - 1] != bench.captures[number - 1].pace]
    reused = len({c.tag for c in bench.captures})
    dut._log.info(f"{len(bench.published)} records, up to {waiting} captures waiting for results, "
                  f"{bench.results_after_reuse} results arrived after their tag was reused, "
                  f"{reused} tags used, {bench.tag_waits} cycles waiting for a context, stream "
                  f"held {bench.held} cycles, {len(late)} captures late")
    assert len(bench.published) == 80
    assert bench.tag_waits == 0, f"captures waited {bench.tag_waits} cycles for a context"
    assert not late and bench.held == 0, f"readout fell behind: late {late}, held {bench.held_cycles}"
    assert waiting >= 8 and bench.results_after_reuse >= 40


async def stream_at_pace(bench, limit=40000):
    """Run until every capture has been offered, with a cycle watchdog, and return the most
    captures that waited for results at once."""
    start = bench.cycle
    while bench.queue or bench.current is not None:
        await bench.step()
        assert bench.cycle - start < limit, "watchdog: captures not taken"
    return bench.max_waiting


def late_starts(bench, numbers):
    starts = [bench.started_at[number] for number in numbers]
    return [numbers[i] for i in range(1, len(numbers))
            if starts[i] - starts[i - 1] != bench.captures[numbers[i - 1]].pace]


async def paced_captures(bench, captures, pace, **shape):
    """Offer `captures` captures of one shape, each `pace` cycles after the one before (or
    `pace(number)` cycles after capture `number`), and run until the readout is idle. Returns
    the captures that started late."""
    for number in range(captures):
        capture = Capture(bench.rng, number, number % CONTEXTS, **shape)
        capture.pace = pace(number) if callable(pace) else pace
        bench.add(capture)
    bench.not_before = 3
    await stream_at_pace(bench, limit=sum(c.pace for c in bench.captures) + 4000)
    await bench.run_until_idle(40000)
    bench.final_checks()
    return late_starts(bench, list(range(captures)))


@cocotb.test()
async def answers_late_beyond_sixteen(dut):
    """Raw N = 15, K = 1 at the gap-free limit (a capture every 15 cycles) with every first-path
    result 1,100 to 1,200 cycles after its code's last beat, W ready 90% of cycles and B within
    64 cycles. About 80 records wait for results at once, far more than the 16 the bus side
    holds, and the stream is never held."""
    bench = Bench(dut, 1212)
    await bench.start()
    bench.ring_init(0x0C_0000_0000, 0x100, 200)
    bench.slave.w_ready_prob = 0.9
    bench.slave.b_delay = (40, 64)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    bench.result_delay = (1100, 1200)
    for number in range(160):
        capture = Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=1, length=15)
        capture.pace = 15
        bench.add(capture)
    bench.not_before = 3
    waiting = await stream_at_pace(bench)
    await bench.run_until_idle(20000)
    bench.final_checks()
    late = late_starts(bench, list(range(160)))
    dut._log.info(f"{len(bench.published)} records, up to {waiting} captures waiting for results, "
                  f"stream held {bench.held} cycles, {len(late)} captures late")
    assert len(bench.published) == 160 and not bench.given_up
    assert waiting >= 70
    assert not late and bench.held == 0, f"readout fell behind: late {late}, held {bench.held_cycles}"


@cocotb.test()
async def wait_store_overflow(dut):
    """The first capture's results are held back until 160 captures of N = 15 have passed, so
    every result waits behind them. From the 120th waiting capture on, the oldest is given up
    for each new one: 41 records go out with flag 6 and TOA words of zero, the rest with their
    results. Tags are reused throughout, and the late results of the given-up codes, which come
    with tags now owned by other captures, are dropped by count. Nothing is torn or dropped, and
    the stream is never held."""
    bench = Bench(dut, 1313)
    await bench.start()
    bench.ring_init(0x0D_0000_0000, 0x100, 200)
    bench.slave.b_delay = (10, 64)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    bench.assign_tags = True
    bench.scribble = random.Random(1314)
    bench.result_delay = (0, 5)
    bench.result_hold = {0: 160 * 15 + 400}
    captures = 160
    for number in range(captures):
        capture = Capture(bench.rng, number, 0, fmt=RAW, codes=1, length=15, computed=0.9)
        capture.pace = 15
        bench.add(capture)
    bench.not_before = 3
    await stream_at_pace(bench)
    await bench.run_until_idle(20000)
    bench.final_checks()
    given_up = [c.sequence for c in bench.given_up]
    dut._log.info(f"{len(bench.published)} records, {len(given_up)} given up "
                  f"({given_up[0]} to {given_up[-1]}), up to {bench.max_waiting} waiting, "
                  f"{bench.results_after_reuse} results after their tag was reused, stream held "
                  f"{bench.held} cycles")
    assert given_up == list(range(captures - GIVE_UP_AT + 1))
    assert len(bench.published) == captures
    assert all(((c.header_seen[0] >> 102) & 1) for c in bench.given_up)
    assert bench.results_after_reuse >= captures - 16
    assert bench.held == 0 and not late_starts(bench, list(range(captures)))


@cocotb.test()
async def wait_store_overflow_four_codes(dut):
    """The same overflow with K = 3 and 4 and some codes answered before the give-up: a record
    given up part way keeps the TOAs of its answered codes, and only the rest are dropped."""
    bench = Bench(dut, 1414)
    await bench.start()
    bench.ring_init(0x0E_0000_0000, 0x400, 200)
    bench.slave.b_delay = (0, 40)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    bench.result_from_start = 1.0
    bench.result_start_delay = (0, 2)
    captures = 150
    for number in range(captures):
        codes = 3 if number % 2 else 4
        capture = Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT, codes=codes,
                          length=15, computed=1.0)
        capture.pace = 8 * codes
        bench.add(capture)
    # Capture 0 answers its first code at once and the rest only after the stream
    bench.not_before = 3
    while not bench.results:
        await bench.step()
    for entry in bench.results:
        if entry["capture"].sequence == 0 and entry["code"] >= 1:
            entry["due"] = bench.cycle + captures * 32 + 300
    await stream_at_pace(bench)
    await bench.run_until_idle(30000)
    bench.final_checks()
    first = bench.captures[0]
    dut._log.info(f"{len(bench.published)} records, {len(bench.given_up)} given up, capture 0 "
                  f"given up from code {first.given_up_from}")
    assert first.given_up_from == 1 and len(bench.given_up) == captures - GIVE_UP_AT + 1
    assert (first.header_seen[2] & ((1 << 64) - 1)) == first.results[0][1]
    assert len(bench.published) == captures


@cocotb.test()
async def period_change_in_run(dut):
    """A change of P in a run at N = 15: 20 captures of 14 periods whose results come 1,100 to
    1,200 cycles late, then 80 of 2 periods at the gap-free limit, then 20 of 14 periods again.
    The short captures' records wait behind the long ones' results, and no capture is held,
    dropped or given up in either direction."""
    bench = Bench(dut, 1515)
    await bench.start()
    bench.ring_init(0x0F_0000_0000, 0x100, 200)
    bench.slave.w_ready_prob = 0.9
    bench.slave.b_delay = (30, 64)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    number = 0
    for periods, count in ((14, 20), (2, 80), (14, 20)):
        for _ in range(count):
            capture = Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=1, length=15)
            capture.pace = periods * 15 // 2
            bench.add(capture)
            if periods == 14:
                bench.result_hold[number] = 1100 + bench.rng.randint(0, 100)
            number += 1
    bench.result_delay = (0, 30)
    bench.not_before = 3
    waiting = await stream_at_pace(bench)
    await bench.run_until_idle(20000)
    bench.final_checks()
    late = late_starts(bench, list(range(number)))
    dut._log.info(f"{len(bench.published)} records, up to {waiting} waiting, stream held "
                  f"{bench.held} cycles, {len(late)} captures late")
    assert len(bench.published) == number and not bench.given_up
    assert not late and bench.held == 0, f"late {late}, held {bench.held_cycles}"


@cocotb.test()
async def bus_errors_while_waiting(dut):
    """Payload SLVERR and DECERR on records that wait behind a late result, and a header DECERR
    on a later one. The stubs wait their turn and are published in order, the failed header
    halts the ring, and every record behind it, waiting or not, is discarded and counted."""
    bench = Bench(dut, 1616)
    await bench.start()
    bench.ring_init(0x10_0000_0000, 0x800, 64)
    bench.slave.b_delay = (5, 60)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    bench.result_delay = (0, 20)
    bench.result_hold = {2: 2500}
    for number in range(30):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=2, length=31))
    bench.inject = {(5, "payload", 0): SLVERR, (9, "payload", 1): DECERR, (12, "header", 0): DECERR}
    start = bench.cycle
    while bench.cycle - start < 2000:
        await bench.step()
    assert [c.sequence for c in bench.published] == [0, 1]
    assert bench.captures[5].stub and bench.captures[9].stub, "payload errors not yet seen"
    await bench.run_until_idle(30000)
    bench.final_checks()
    assert [c.sequence for c in bench.published] == list(range(12))
    assert [c.sequence for c in bench.published if c.stub] == [5, 9]
    assert bench.captures[12].fatal and bench.events["discarded"] == 17


@cocotb.test()
async def reset_with_records_waiting(dut):
    """A reset while 40 records wait for a late result, some of them with bursts in flight, then
    RING_INIT and a first beat in the first cycle after it. Nothing of the old records is
    published, the late results never arrive, and the new records start at slot 0."""
    bench = Bench(dut, 1717)
    await bench.start()
    bench.ring_init(0x11_0000_0000, 0x400, 64)
    bench.slave.w_ready_prob = 0.6
    bench.slave.b_delay = (10, 40)
    bench.result_hold = {1: 5000}
    for number in range(40):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT, codes=2, length=31))
    while bench.queue or bench.current is not None:
        await bench.step()
    for _ in range(10):
        await bench.step()
    assert len(bench.waiting) >= 35 and bench.slave.outstanding, "no records waiting with bursts out"
    assert [c.sequence for c in bench.published] == [0]
    await reset_under_traffic(dut, bench)
    bench.add(Capture(bench.rng, 200, 5, fmt=RAW, codes=1, length=15))
    bench.add(Capture(bench.rng, 201, 6, fmt=TAP_FLOAT, codes=3, length=20))
    for _ in range(CONTEXT_LEAD):
        await bench.step()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.ring_init(0x12_0000_0000, 0x800, 4)
    bench.slave.w_ready_prob = 1.0
    await bench.cycle_work()
    assert int(dut.compressor_readout_valid.value) == 1, "first beat not offered after reset"
    await bench.run_until_idle(10000)
    bench.final_checks()
    assert [c.sequence for c in bench.published] == [200, 201]
    assert bench.published[0].slot == 0


@cocotb.test()
async def halt_gives_up_waiting(dut):
    """A header DECERR on record 0 while the records behind it wait for a result held back
    3,000 cycles. The halt gives every waiting record up, so the readout falls idle long before
    that result comes and RING_INIT is taken. The late results of the given-up codes then arrive
    behind the new ring's captures' own results in the estimator's order, and are dropped without
    touching the new records."""
    bench = Bench(dut, 1818)
    await bench.start()
    bench.ring_init(0x13_0000_0000, 0x400, 64)
    bench.slave.b_delay = (5, 40)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    bench.result_delay = (0, 10)
    bench.result_hold = {1: 3000}
    for number in range(40):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=BLOCK_FLOAT,
                          codes=bench.rng.randint(1, 3), length=bench.rng.randint(15, 31)))
    bench.inject = {(0, "header", 0): DECERR}
    start = bench.cycle
    fatal_at = None
    idle_at = None
    while bench.cycle - start < 2500:
        await bench.step()
        if fatal_at is None and bench.events["fatal"]:
            fatal_at = bench.cycle
        if (fatal_at is not None and idle_at is None and not bench.queue and bench.current is None
                and not int(dut.readout_control_busy.value)):
            idle_at = bench.cycle
    assert fatal_at is not None and idle_at is not None, "readout still busy after the halt"
    unsent = sum(1 for entry in bench.results if entry["capture"].sequence < 40)
    assert unsent > 0, "the held results came before the ring was re-initialized"
    bench.ring_init(0x14_0000_0000, 0x400, 16)
    for number in range(40, 50):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=2, length=20))
    await bench.run_until_idle(20000)
    bench.final_checks()
    dut._log.info(f"fatal in cycle {fatal_at}, idle in cycle {idle_at}, {unsent} results of the "
                  f"old ring still to come at RING_INIT")
    assert [c.sequence for c in bench.published] == list(range(40, 50))
    assert bench.captures[0].fatal and bench.events["discarded"] == 39


def spacing_bits(bench):
    """Captures whose published header shows a tap spacing other than their own."""
    return [c.sequence for c in bench.published if ((c.header_seen[0] >> 57) & 1) != c.spacing]


@cocotb.test()
async def half_chip_records_all_formats(dut):
    """Half-chip records of every format and K, at code lengths whose 2N taps fill their last
    raw group, per-tap beat or block exactly and at lengths that leave them partial."""
    bench = Bench(dut, 1919)
    await bench.start()
    bench.ring_init(0x15_0000_0f00, 0x2500, 64)
    lengths = [15, 16, 17, 24, 31, 33, 64, 127]
    for fmt in (RAW, TAP_FLOAT, BLOCK_FLOAT):
        for codes in (1, 2, 3, 4):
            length = lengths[(len(bench.captures) * 5) % len(lengths)]
            bench.add(Capture(bench.rng, len(bench.captures), len(bench.captures) % CONTEXTS,
                              fmt=fmt, codes=codes, length=length, spacing=HALF_CHIP,
                              dropped=bench.rng.randint(0, 3)))
    await bench.run_until_idle(30000)
    bench.final_checks()
    sizes = sorted({c.record_bytes for c in bench.captures})
    dut._log.info(f"{len(bench.published)} half-chip records checked, {len(sizes)} record sizes "
                  f"from {sizes[0]} to {sizes[-1]} bytes")
    assert len(bench.published) == 12 and not spacing_bits(bench)
    assert all(c.per_code == {RAW: 9 * -(-2 * c.length // 16), TAP_FLOAT: -(-2 * c.length // 4),
                              BLOCK_FLOAT: 4 * -(-2 * c.length // 16)}[c.fmt]
               for c in bench.captures)


@cocotb.test()
async def largest_records(dut):
    """Raw records at N = 1024 and 1023 with K = 4 in both spacings, the largest of each. In
    half-chip spacing a record has 4,608 payload beats and takes 73,824 bytes, so the beat count
    needs 13 bits. The ring's stride is exactly that, and its slots cross 4 KB boundaries at
    every offset the stride gives."""
    bench = Bench(dut, 2020)
    await bench.start()
    largest = 16 * record_beats(RAW, 1024, 4, HALF_CHIP)
    assert largest == 73824
    bench.ring_init(0x16_0000_0000 - 0x30, largest, 3)
    bench.slave.w_ready_prob = 0.9
    bench.slave.b_delay = (0, 40)
    bench.slave.reorder = True
    bench.consume_delay = (0, 30)
    for number, (length, spacing) in enumerate([(1024, HALF_CHIP), (1024, CHIP), (1023, HALF_CHIP),
                                                 (1023, CHIP), (1024, HALF_CHIP)]):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=RAW, codes=4, length=length,
                          spacing=spacing))
    await bench.run_until_idle(60000)
    bench.final_checks()
    dut._log.info(f"{len(bench.published)} records of up to {largest} bytes, "
                  f"{bench.page_cuts} payload bursts cut at a 4 KB boundary")
    assert [c.sequence for c in bench.published] == list(range(5)) and not spacing_bits(bench)
    assert bench.captures[3].record_bytes == 16 * (2 + 4 + 4 * 9 * 64)


@cocotb.test()
async def mixed_spacings_in_flight(dut):
    """Chip and half-chip records of random format, K and N interleaved, with random AW, W and
    B backpressure, reordered responses, some very slow ones and a small ring that software
    drains late. Each record's size, payload and header follow its own spacing."""
    bench = Bench(dut, 2121)
    await bench.start()
    bench.ring_init(0x17_0000_0000, 0xE00, 8)
    bench.slave.aw_ready_prob = 0.7
    bench.slave.w_ready_prob = 0.7
    bench.slave.b_delay = (0, 60)
    bench.slave.slow_prob = 0.05
    bench.slave.reorder = True
    bench.in_idle = 0.2
    bench.consume_delay = (0, 200)
    bench.result_from_start = 0.2
    for number in range(60):
        spacing = bench.rng.choice([CHIP, HALF_CHIP])
        bench.add(Capture(bench.rng, number, number % CONTEXTS, length=bench.rng.randint(15, 48),
                          codes=bench.rng.randint(1, 4), spacing=spacing,
                          dropped=bench.rng.randint(0, 2)))
    in_flight_mixed = 0
    start = bench.cycle
    while bench.queue or bench.current is not None:
        await bench.step()
        spacings = {c.spacing for c in bench.captures if c.fate == "allocated"
                    and not c.published and not c.retired}
        in_flight_mixed += int(len(spacings) == 2)
        assert bench.cycle - start < 60000, "watchdog: captures not taken"
    await bench.run_until_idle(60000)
    bench.final_checks()
    discarded = sum(1 for c in bench.captures if c.fate == "discarded")
    dut._log.info(f"{len(bench.published)} published, {discarded} discarded at the ring, "
                  f"both spacings in flight in {in_flight_mixed} cycles")
    assert len(bench.published) >= 30 and discarded > 0 and not spacing_bits(bench)
    assert {c.spacing for c in bench.published} == {CHIP, HALF_CHIP}
    assert in_flight_mixed > 500


@cocotb.test()
async def half_chip_bus_errors(dut):
    """SLVERR and DECERR on payload bursts of half-chip records of every format, with chip
    records in flight beside them: the stubs keep the spacing bit, promise no payload and are
    published in turn. Then a header DECERR on a half-chip record halts the ring."""
    bench = Bench(dut, 2222)
    await bench.start()
    bench.ring_init(0x18_0000_0000, 0x1000, 16)
    bench.slave.b_delay = (5, 80)
    bench.slave.reorder = True
    bench.slave.aw_ready_prob = 0.9
    formats = [RAW, TAP_FLOAT, BLOCK_FLOAT]
    for number in range(12):
        spacing = HALF_CHIP if number % 3 else CHIP
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=formats[number % 3],
                          codes=1 + number % 4, length=bench.rng.randint(40, 70), spacing=spacing))
    bench.inject = {(1, "payload", 0): SLVERR, (2, "payload", 3): DECERR,
                    (3, "payload", 1): SLVERR, (5, "payload", 2): DECERR,
                    (7, "payload", 0): SLVERR, (10, "header", 0): DECERR}
    await bench.run_until_idle(40000)
    assert bench.ring.halted and bench.events["fatal"] == 1
    stubs = [c for c in bench.published if c.stub]
    dut._log.info(f"{len(bench.published)} published, stubs {[c.sequence for c in stubs]} with "
                  f"spacings {[c.spacing for c in stubs]}")
    assert [c.sequence for c in bench.published] == list(range(10))
    assert [c.sequence for c in stubs] == [1, 2, 3, 5, 7] and not spacing_bits(bench)
    assert all(((c.header_seen[0] >> 101) & 1) for c in stubs)
    assert bench.captures[10].fatal and bench.events["discarded"] == 1
    bench.ring_init(0x18_0000_0000, 0x8100, 16)
    bench.add(Capture(bench.rng, 12, 4, fmt=BLOCK_FLOAT, codes=4, length=1023, spacing=HALF_CHIP))
    bench.inject[(12, "payload", 40)] = SLVERR
    await bench.run_until_idle(40000)
    bench.final_checks()
    assert bench.published[-1].sequence == 12 and bench.published[-1].stub


async def run_at_limit(dut, seed, base, fmt, length, codes, spacing, captures):
    """Captures of one record shape at the gap-free limit of the specification, each lasting
    P_min x N / 2 cycles and offering its payload beats one a cycle from its start, as the
    compressor sends them in half-chip spacing, with W ready in ceil(256 x f) cycles of every 256
    and refused in one stretch for the rest, and B within 64 cycles. While W is refused the
    payload FIFO fills and the stream is held, which the correlator's margin absorbs. The
    readout must never hold the stream with room in its FIFO, must never leave W idle while the
    writer has a beat queued, and must take every record within its capture's time."""
    periods, share = gap_free_limit(fmt, length, codes, spacing)
    stride = 16 * record_beats(fmt, length, codes, spacing)
    bench = await limit_rate_bench(dut, seed, base, share=share, stride=stride)
    pace = periods * length // 2
    late = await paced_captures(bench, captures, pace, fmt=fmt, codes=codes, length=length, spacing=spacing)
    dut._log.info(f"format {fmt}, N = {length}, K = {codes}, spacing {spacing}: P_min {periods}, "
                  f"f = {share:.2f}, {captures} captures of {pace} cycles, stream held "
                  f"{bench.held} cycles ({bench.held_with_room} with room), {len(late)} late, W "
                  f"idle with a beat queued {bench.w_idle_with_beats} cycles")
    assert len(bench.published) == captures and not spacing_bits(bench)
    assert bench.held_with_room == 0 and bench.w_idle_with_beats == 0
    assert not late, f"readout fell behind: late {late}"


@cocotb.test()
@cocotb.parametrize(shape=[(TAP_FLOAT, 15, 1, 60), (BLOCK_FLOAT, 15, 4, 24),
                           (TAP_FLOAT, 31, 4, 16), (BLOCK_FLOAT, 31, 1, 40),
                           (TAP_FLOAT, 127, 1, 12), (BLOCK_FLOAT, 127, 4, 4),
                           (BLOCK_FLOAT, 255, 1, 6), (TAP_FLOAT, 255, 4, 2),
                           (TAP_FLOAT, 1023, 1, 2)])
async def half_chip_float_at_limit(dut, shape):
    """Per-tap and block float in half-chip spacing at the chip-spacing limit, where the payload
    comes one beat a cycle."""
    fmt, length, codes, captures = shape
    periods, _ = gap_free_limit(fmt, length, codes, HALF_CHIP)
    assert periods == 2 * codes * ((length + 127) // 128)
    await run_at_limit(dut, 2300 + length + codes, 0x19_0000_0000 + (length << 24), fmt, length,
                       codes, HALF_CHIP, captures)


@cocotb.test()
@cocotb.parametrize(shape=[(15, 1, 40), (15, 4, 12), (31, 1, 30), (31, 4, 8), (127, 1, 10),
                           (127, 4, 3), (255, 1, 6), (255, 4, 2), (1023, 1, 2)])
async def half_chip_raw_at_limit(dut, shape):
    """Raw in half-chip spacing at its bus-bound limit."""
    length, codes, captures = shape
    await run_at_limit(dut, 2400 + length + codes, 0x1A_0000_0000 + (length << 24), RAW, length,
                       codes, HALF_CHIP, captures)


@cocotb.test()
async def one_beat_a_cycle(dut):
    """Captures of both spacings and every format back to back, with no idle cycle between
    them, a ready W channel and B within 64 cycles: every beat is taken in the cycle it is
    offered, across capture boundaries too, until the header beats have filled the FIFO's
    slack. The run is sized to stay below that."""
    bench = Bench(dut, 2525)
    await bench.start()
    bench.ring_init(0x1B_0000_0000, 0x400, 64)
    bench.slave.b_delay = (0, 64)
    bench.slave.reorder = True
    bench.consume_delay = (0, 10)
    shapes = [(TAP_FLOAT, HALF_CHIP, 4), (BLOCK_FLOAT, HALF_CHIP, 1), (RAW, CHIP, 1),
              (TAP_FLOAT, CHIP, 2), (BLOCK_FLOAT, HALF_CHIP, 3), (RAW, HALF_CHIP, 1)]
    for number in range(12):
        fmt, spacing, codes = shapes[number % len(shapes)]
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=fmt, codes=codes, length=15,
                          spacing=spacing))
    bench.not_before = 3
    while bench.queue or bench.current is not None:
        await bench.step()
        assert bench.cycle < 5000, "watchdog: captures not taken"
    beats = sum(c.payload_beats for c in bench.captures)
    taken = bench.captures[-1].last_beat_at - bench.started_at[0] + 1
    await bench.run_until_idle(20000)
    bench.final_checks()
    dut._log.info(f"{beats} payload beats of 12 records taken in {taken} cycles, stream held "
                  f"{bench.held} cycles")
    assert len(bench.published) == 12 and not spacing_bits(bench)
    assert bench.held == 0 and taken == beats


def oversize_shapes(stride):
    """Directed shapes (format, N, K, spacing) around a stride of 256 bytes: exactly the stride,
    one beat over, and sizes that only the half-chip spacing pushes over."""
    assert stride == 0x100
    return [
        (RAW, 15, 1, HALF_CHIP),         # 336 bytes, over through its spacing
        (TAP_FLOAT, 52, 1, CHIP),        # 256, exactly the stride
        (TAP_FLOAT, 53, 1, CHIP),        # 272, one beat over
        (BLOCK_FLOAT, 64, 1, CHIP),      # 304
        (RAW, 16, 1, CHIP),              # 192
        (TAP_FLOAT, 26, 1, HALF_CHIP),   # 256
        (TAP_FLOAT, 27, 1, HALF_CHIP),   # 272
        (TAP_FLOAT, 17, 2, CHIP),        # 224
        (RAW, 15, 4, CHIP),              # 672
        (BLOCK_FLOAT, 48, 1, CHIP),      # 240
    ]


@cocotb.test()
async def oversize_records_discarded(dut):
    """Records larger than the stride in force, alone and between records that fit, directed
    around the stride and then random, with backpressure. Every oversize record is discarded
    whole, nothing of it reaches memory, it is reported like a ring-full discard, its first-path
    answers are matched and dropped, and the next published header counts it."""
    bench = Bench(dut, 2626)
    await bench.start()
    stride = 0x100
    bench.ring_init(0x1C_0000_0000, stride, 8)
    bench.slave.aw_ready_prob = 0.8
    bench.slave.w_ready_prob = 0.8
    bench.slave.b_delay = (0, 40)
    bench.slave.reorder = True
    bench.consume_delay = (0, 30)
    bench.result_from_start = 0.3
    shapes = oversize_shapes(stride)
    for number, (fmt, length, codes, spacing) in enumerate(shapes):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=fmt, length=length,
                          codes=codes, spacing=spacing, dropped=bench.rng.randint(0, 2)))
    for number in range(len(shapes), len(shapes) + 50):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, length=bench.rng.randint(15, 36),
                          codes=bench.rng.randint(1, 2),
                          spacing=bench.rng.choice([CHIP, HALF_CHIP]),
                          dropped=bench.rng.randint(0, 2)))
    await bench.run_until_idle(60000)
    bench.final_checks()
    oversize = [c.sequence for c in bench.captures if c.record_bytes > stride]
    fitting = [c.sequence for c in bench.captures if c.record_bytes <= stride]
    dut._log.info(f"{len(oversize)} records over the stride, {len(fitting)} within it, "
                  f"{len(bench.published)} published")
    assert [c.fate for c in bench.captures[:len(shapes)]] == [
        "discarded" if 16 * record_beats(fmt, length, codes, spacing) > stride else "allocated"
        for fmt, length, codes, spacing in shapes]
    assert all(bench.captures[number].fate == "discarded" for number in oversize)
    assert [c.sequence for c in bench.published] == fitting
    assert len(oversize) >= 20 and len(fitting) >= 20
    # The first published record counts the oversize record before it
    assert (bench.published[0].header_seen[1] >> 80) & 0xFFFF == 1


@cocotb.test()
async def oversize_records_ring_full(dut):
    """Software holds the consumer, so the ring fills, and records over the stride arrive both
    while it is full and after it drains. Each is discarded once, whichever rule refuses it, and
    the next published header counts every discard in between."""
    bench = Bench(dut, 2727)
    await bench.start()
    stride = 0x100
    bench.ring_init(0x1D_0000_0000, stride, 4)
    bench.consume_hold = True
    fits = (TAP_FLOAT, 30, 1, CHIP)
    over = (BLOCK_FLOAT, 40, 1, HALF_CHIP)
    plan = [fits, fits, fits, over, fits, over, over, fits]
    for number, (fmt, length, codes, spacing) in enumerate(plan):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=fmt, length=length,
                          codes=codes, spacing=spacing, dropped=number % 3))
    await bench.run_until_idle(20000)
    assert [c.sequence for c in bench.published] == [0, 1, 2]
    assert [c.fate for c in bench.captures] == ["allocated"] * 3 + ["discarded"] * 5
    assert bench.events["discarded"] == 5
    bench.consume_hold = False
    bench.consume_delay = (0, 0)
    for _ in range(20):
        await bench.step()
    for number, (fmt, length, codes, spacing) in enumerate([over, fits, over, over, fits], start=8):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=fmt, length=length,
                          codes=codes, spacing=spacing, dropped=1))
    await bench.run_until_idle(20000)
    bench.final_checks()
    assert [c.sequence for c in bench.published] == [0, 1, 2, 9, 12]
    discarded = [(c.header_seen[1] >> 80) & 0xFFFF for c in bench.published[3:]]
    assert discarded == [6, 2], f"discard counts {discarded}"


@cocotb.test()
async def oversize_after_ring_init(dut):
    """A RING_INIT changes the stride with a first beat waiting, which the readout takes in the
    next cycle. The record is judged against the new stride: discarded at 256 bytes, written at
    272, and a smaller record fits again after the stride goes back to 256."""
    bench = Bench(dut, 2828)
    await bench.start()
    bench.ring_init(0x1E_0000_0000, 0x400, 8)
    for _ in range(10):
        await bench.step()
    shape = (TAP_FLOAT, 53, 1, CHIP)
    assert 16 * record_beats(*shape[:3], shape[3]) == 0x110
    plan = [(0x100, shape), (0x110, shape), (0x100, (TAP_FLOAT, 52, 1, CHIP)), (0x100, shape)]
    for number, (stride, (fmt, length, codes, spacing)) in enumerate(plan):
        capture = Capture(bench.rng, number, number % CONTEXTS, fmt=fmt, length=length,
                          codes=codes, spacing=spacing)
        bench.add(capture)
        while getattr(capture, "loaded_at", None) is None:
            await bench.step()
        while bench.cycle < capture.loaded_at + CONTEXT_LEAD - 1:
            await bench.step()
        bench.ring_init(0x1E_0000_0000 + (number << 16), stride, 8)
        await bench.run_until_idle(10000)
        assert capture.first_beat_at == bench.ring_init_cycle + 1, (
            f"first beat in cycle {capture.first_beat_at}, RING_INIT in {bench.ring_init_cycle}")
    bench.final_checks()
    assert [c.fate for c in bench.captures] == ["discarded", "allocated", "allocated", "discarded"]
    assert [c.sequence for c in bench.published] == [1, 2]
    assert (bench.published[0].header_seen[1] >> 80) & 0xFFFF == 1


def scrambled_fields(capture):
    """Kind, match, keystream bit and block as a published header shows them."""
    header = capture.header_seen
    block = header[2] if capture.header_beats == 4 else None
    return ((header[0] >> 58) & 1, (header[0] >> 59) & 1, (header[0] >> 105) & 0x7F, block,
            (header[0] >> 48) & 7)


@cocotb.test()
async def scrambled_records_all_formats(dut):
    """Scrambled records of every format and spacing between periodic ones in one ring. A
    scrambled record has four header beats, K = 1 whatever K its context holds, its kind, match
    flag and keystream bit in beat 0 and its keystream block in beat 2, and a payload of 64 or
    128 taps. The periodic records around it show none of those fields although their contexts
    and beats carry junk in them."""
    bench = Bench(dut, 1201)
    await bench.start()
    bench.ring_init(0x03_0000_0100, 0x800, 64)
    for round_number in range(2):
        for fmt in (RAW, TAP_FLOAT, BLOCK_FLOAT):
            for spacing in (CHIP, HALF_CHIP):
                number = len(bench.captures)
                scrambled = ScrambledCapture(bench.rng, number, number % CONTEXTS, fmt=fmt,
                                             spacing=spacing, length=bench.rng.randint(15, 1024),
                                             dropped=bench.rng.randint(0, 2))
                scrambled.match = (number // 2) % 2
                bench.add(scrambled)
                number += 1
                bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=fmt, spacing=spacing,
                                  length=bench.rng.randint(15, 40), codes=bench.rng.randint(1, 2),
                                  dropped=bench.rng.randint(0, 2)))
    await bench.run_until_idle(40000)
    bench.final_checks()
    assert len(bench.published) == len(bench.captures) == 24
    scrambled = [c for c in bench.published if isinstance(c, ScrambledCapture)]
    periodic = [c for c in bench.published if not isinstance(c, ScrambledCapture)]
    for capture in scrambled:
        kind, match, bit, block, codes = scrambled_fields(capture)
        assert (kind, match, bit, block, codes) == (1, capture.match, capture.ks_bit,
                                                     capture.ks_block, 1), capture.sequence
        assert capture.committed_codes >= 1
    for capture in periodic:
        assert scrambled_fields(capture)[:3] == (0, 0, 0), capture.sequence
    assert {c.match for c in scrambled} == {0, 1}
    assert {(c.fmt, c.spacing) for c in scrambled} == {(f, s) for f in (RAW, TAP_FLOAT, BLOCK_FLOAT)
                                                       for s in (CHIP, HALF_CHIP)}
    assert any(c.committed_codes > 1 for c in scrambled) and not spacing_bits(bench)
    sizes = sorted({c.record_bytes for c in scrambled})
    dut._log.info(f"{len(scrambled)} scrambled and {len(periodic)} periodic records checked, "
                  f"scrambled sizes {sizes}")
    assert sizes == [320, 576, 640, 1216]


@cocotb.test()
async def scrambled_stubs_and_discards(dut):
    """Scrambled and periodic records mixed in a small ring under random backpressure and
    reordered B responses. Payload errors turn scrambled records into stubs that keep their
    keystream block, one of them with its header split by a 4 KB boundary after beat 1.
    Scrambled raw records in half-chip spacing (1,216 bytes) are over the 656-byte stride and
    are discarded whole, while raw ones in chip spacing (640 bytes) fit, and records are
    discarded for a full ring as well."""
    bench = Bench(dut, 1202)
    await bench.start()
    stride = 0x290
    # Slot 1's header starts 32 bytes before a 4 KB boundary
    bench.ring_init(0x7F_FFFF_F000 - stride - 0x20, stride, 12)
    bench.slave.aw_ready_prob = 0.7
    bench.slave.w_ready_prob = 0.7
    bench.slave.b_delay = (0, 60)
    bench.slave.reorder = True
    bench.in_idle = 0.2
    bench.consume_delay = (0, 400)
    for number in range(60):
        if number in (1, 2) or bench.rng.random() < 0.5:
            spacing = bench.rng.choice([CHIP, HALF_CHIP]) if number > 2 else CHIP
            fmt = RAW if number in (1, 2) else bench.rng.choice([RAW, RAW, TAP_FLOAT, BLOCK_FLOAT])
            bench.add(ScrambledCapture(bench.rng, number, number % CONTEXTS, fmt=fmt,
                                       spacing=spacing, length=bench.rng.randint(15, 255),
                                       dropped=bench.rng.randint(0, 2)))
        else:
            bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT,
                              length=bench.rng.randint(15, 28), codes=bench.rng.randint(1, 2),
                              spacing=bench.rng.choice([CHIP, HALF_CHIP]),
                              dropped=bench.rng.randint(0, 2)))
    errors = [1, 2, 7, 13, 20, 31, 44]
    for number in errors:
        bench.inject[(number, "payload", number % 2)] = SLVERR if number % 3 else DECERR
    await bench.run_until_idle(120000)
    bench.final_checks()
    scrambled = [c for c in bench.captures if isinstance(c, ScrambledCapture)]
    oversize = [c for c in scrambled if c.record_bytes > stride]
    stubs = [c for c in bench.published if c.stub]
    scrambled_stubs = [c for c in stubs if isinstance(c, ScrambledCapture)]
    full = [c for c in bench.captures if c.fate == "discarded" and c.record_bytes <= stride]
    dut._log.info(f"{len(bench.published)} published, {len(stubs)} stubs of which "
                  f"{len(scrambled_stubs)} scrambled, {len(oversize)} scrambled records over the "
                  f"stride, {len(full)} discarded at a full ring, {bench.header_tails} header "
                  f"tails after a 4 KB boundary")
    assert all(c.fate == "discarded" for c in oversize) and len(oversize) >= 3
    assert bench.captures[1].stub and bench.captures[1].slot == 1 and bench.captures[1].published
    assert len(scrambled_stubs) >= 2 and full and bench.header_tails > 0
    for capture in scrambled_stubs:
        kind, _, bit, block, codes = scrambled_fields(capture)
        assert (kind, bit, block, codes) == (1, capture.ks_bit, capture.ks_block, 1)
        assert capture.header_seen[3] == 0 and (capture.header_seen[0] >> 101) & 1



@cocotb.test()
async def scrambled_reset_mid_burst(dut):
    """A reset while a scrambled record's bursts are in flight, then RING_INIT and the first beat
    of a scrambled capture in the first cycle after it, and a periodic record behind it."""
    bench = Bench(dut, 1203)
    await bench.start()
    bench.ring_init(0x05_8000_0000, 0x800, 8)
    bench.slave.w_ready_prob = 0.5
    bench.slave.b_delay = (10, 30)
    for number in range(3):
        bench.add(ScrambledCapture(bench.rng, number, number % CONTEXTS, fmt=RAW,
                                   spacing=HALF_CHIP, length=255))
    started = False
    for _ in range(4000):
        await bench.step()
        if int(dut.m_axi_wvalid.value) and bench.slave.outstanding and bench.cycle > 60:
            started = True
            break
    assert started, "no burst in flight to reset under"
    await reset_under_traffic(dut, bench)
    bench.add(ScrambledCapture(bench.rng, 100, 3, fmt=BLOCK_FLOAT, spacing=HALF_CHIP, length=31))
    bench.add(Capture(bench.rng, 101, 4, fmt=RAW, codes=2, length=17))
    for _ in range(CONTEXT_LEAD):
        await bench.step()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.ring_init(0x06_8000_0000, 0x800, 4)
    bench.slave.w_ready_prob = 1.0
    await bench.cycle_work()
    assert int(dut.compressor_readout_valid.value) == 1, "first beat not offered after reset"
    assert int(dut.control_readout_ring_init.value) == 1
    await bench.run_until_idle(10000)
    bench.final_checks()
    assert [c.sequence for c in bench.published] == [100, 101]
    assert scrambled_fields(bench.published[0])[0] == 1
    assert scrambled_fields(bench.published[1])[:3] == (0, 0, 0)
