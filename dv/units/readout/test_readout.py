"""Readout testbench: captures in, records checked byte for byte in the slave's memory."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from axi_write_slave import DECERR, OKAY, SLVERR, AxiWriteSlave
from record_model import BLOCK_FLOAT, RAW, TAP_FLOAT, Capture, Ring
from tbs_structs import (CAPTURE_CFG_FIELDS, CAPTURE_STATUS_FIELDS, CONTEXTS, PAYLOAD_BEAT_FIELDS,
                         RING_CFG_FIELDS, TOA_RESULT_FIELDS, pack, pack_array)

CLOCK_NS = 2.778
SETTLE_NS = 0.2


class TestFailure(AssertionError):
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
        self.consume_at = []
        self.contexts = [{} for _ in range(CONTEXTS)]
        self.statuses = [{} for _ in range(CONTEXTS)]
        self.tag_busy = [None] * CONTEXTS
        self.captures = []
        self.published = []
        self.events = {"discarded": 0, "bus_error": 0, "fatal": 0, "published": 0}
        self.header_parts = {}
        self.toa_pending = []
        self.errors = []
        self.max_in_flight_slots = 0
        self.not_before = 0
        self.pace = 0
        self.started_at = {}
        self.held = 0
        self.error_cycles = 0
        self.held_cycles = []
        self.header_tails = 0
        self.page_cuts = 0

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
        dut.rst_n.value = 1

    def ring_init(self, base, stride, count):
        self.ring_init_request = (base, stride, count)

    def add(self, capture):
        self.captures.append(capture)
        self.queue.append(capture)

    # Slave hooks
    def _classify(self, burst):
        ring = self.ring
        offset = burst.addr - ring.base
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
                burst.capture.fatal = True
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
            dut.control_readout_ring_init.value = 1
            self.ring_cfg = (base, stride, count)
        elif self.consume_at and self.consume_at[0] <= self.cycle and not self.consume_hold:
            self.consume_at.pop(0)
            self.consumer = (self.consumer + 1) % self.ring.count
        base, stride, count = getattr(self, "ring_cfg", (0, 0, 0))
        dut.control_readout_ring.value = pack(RING_CFG_FIELDS, {
            "base": base, "stride": stride, "count": count, "consumer": self.consumer})

    def _drive_stream(self):
        dut = self.dut
        if not self.presenting:
            if self.current is None and self.queue and self.cycle >= self.not_before:
                capture = self.queue[0]
                if self.tag_busy[capture.tag] is None:
                    self.queue.pop(0)
                    self.started_at[capture.sequence] = self.cycle
                    self.not_before = self.cycle + self.pace
                    self.current = capture
                    self.beats = capture.beats()
                    self.beat_index = 0
                    self.tag_busy[capture.tag] = capture
                    self.contexts[capture.tag] = capture.cfg()
                    self.statuses[capture.tag] = capture.status()
                    dut.control_ctx_cfg.value = pack_array(CAPTURE_CFG_FIELDS, self.contexts)
                    dut.control_ctx_status.value = pack_array(CAPTURE_STATUS_FIELDS, self.statuses)
                    for code, toa in capture.toa.items():
                        when = self.rng.randint(0, len(self.beats) - 2)
                        self.toa_pending.append((capture, code, toa, when))
            if self.current is not None and self.rng.random() >= self.in_idle:
                dut.compressor_readout_beat.value = pack(PAYLOAD_BEAT_FIELDS,
                                                         self.beats[self.beat_index])
                self.presenting = True
        dut.compressor_readout_valid.value = int(self.presenting)

    def _drive_toa(self):
        dut = self.dut
        dut.firstpath_readout_valid.value = 0
        for entry in list(self.toa_pending):
            capture, code, toa, when = entry
            if capture is self.current and self.beat_index >= when:
                dut.firstpath_readout_valid.value = 1
                dut.firstpath_readout_toa.value = pack(TOA_RESULT_FIELDS,
                                                       {"tag": capture.tag, "code": code, "toa": toa})
                self.toa_pending.remove(entry)
                return

    def _sample_stream(self):
        dut = self.dut
        if self.presenting and not int(dut.readout_compressor_ready.value):
            self.held += 1
            self.held_cycles.append(self.cycle)
        if self.presenting and int(dut.readout_compressor_ready.value):
            capture = self.current
            if self.beat_index == 0:
                self.ring.first_beat(capture, self.consumer)
            self.beat_index += 1
            self.presenting = False
            if self.beat_index == len(self.beats):
                self.current = None
                # A TOA sent after the last beat must be ignored
                for code, toa in capture.toa_late.items():
                    self.toa_pending.append((capture, code, toa, 0))

    def _drive_late_toa(self):
        dut = self.dut
        for entry in list(self.toa_pending):
            capture, code, toa, _ = entry
            if capture is not self.current and capture.fate is not None:
                dut.firstpath_readout_valid.value = 1
                dut.firstpath_readout_toa.value = pack(TOA_RESULT_FIELDS,
                                                       {"tag": capture.tag, "code": code, "toa": toa})
                self.toa_pending.remove(entry)
                return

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
                if self.current is capture:
                    self.errors.append(f"tag {tag} released before its last beat")
                self.tag_busy[tag] = None
        for name in ("discarded", "bus_error", "fatal"):
            if int(getattr(dut, f"readout_control_{name}").value):
                self.events[name] += 1
        if int(dut.readout_control_fatal.value):
            self.ring.halted = True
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
        for beat, want in enumerate(expected):
            got = self.slave.memory.get(base + 16 * beat)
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
        self._drive_toa()
        if not int(dut.firstpath_readout_valid.value):
            self._drive_late_toa()
        self.slave.drive(dut, self.cycle)
        await Timer(SETTLE_NS, unit="ns")
        self._sample_events()
        self._sample_stream()
        sent = self.slave.sample(dut, self.cycle)
        if sent is not None and sent.capture is not None:
            in_flight = len({b.slot for b in self.slave.outstanding.values() if b.slot is not None})
            self.max_in_flight_slots = max(self.max_in_flight_slots, in_flight)
        # Run a few cycles past the first error so that the bound checker reports too
        if self.errors or self.slave.errors:
            self.error_cycles += 1
            if self.error_cycles > 5:
                raise TestFailure("; ".join((self.errors + self.slave.errors)[:4]))

    def idle(self):
        return (self.current is None and not self.queue and not self.slave.outstanding
                and not self.slave.waiting_w and not int(self.dut.readout_control_busy.value))

    async def run_until_idle(self, limit):
        """Run until every capture has left and the readout is idle, with a cycle watchdog."""
        start = self.cycle
        quiet = 0
        while quiet < 40:
            await self.step()
            quiet = quiet + 1 if self.idle() else 0
            if self.cycle - start > limit:
                raise TestFailure(f"watchdog: not idle after {limit} cycles, "
                                  f"{len(self.queue)} captures queued, busy "
                                  f"{int(self.dut.readout_control_busy.value)}")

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
async def arrival_times(dut):
    """TOAs that arrive during a capture land in its header; a missing or late one leaves 0 and
    sets flag 6."""
    bench = Bench(dut, 707)
    await bench.start()
    bench.ring_init(0x04_0000_0000, 0x1000, 8)
    bench.in_idle = 0.2
    bench.add(Capture(bench.rng, 0, 0, codes=4, fmt=RAW, length=40, toa_codes=(0, 1, 2, 3)))
    bench.add(Capture(bench.rng, 1, 1, codes=3, fmt=TAP_FLOAT, length=64, toa_codes=(0, 2),
                      toa_late=(1,)))
    bench.add(Capture(bench.rng, 2, 2, codes=2, fmt=BLOCK_FLOAT, length=50, toa_codes=(0, 1)))
    await bench.run_until_idle(20000)
    bench.final_checks()
    assert len(bench.published) == 3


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
    bench.toa_pending = []
    bench.slave.reset()
    bench.ring.reset()
    bench.published = []
    bench.events = {"discarded": 0, "bus_error": 0, "fatal": 0, "published": 0}
    bench.captures = []
    dut.compressor_readout_valid.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    # First cycle after reset: RING_INIT and the first beat of a new capture together
    dut.rst_n.value = 1
    bench.ring_init(0x06_0000_0000, 0x800, 4)
    bench.add(Capture(bench.rng, 100, 3, fmt=TAP_FLOAT, codes=1, length=15))
    bench.add(Capture(bench.rng, 101, 4, fmt=RAW, codes=2, length=17))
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
async def slow_responses_wrap_ids(dut):
    """Some B responses take hundreds of cycles while later ones return at once, so sixteen
    bursts are outstanding and the ID counter comes round to an ID still in use."""
    bench = Bench(dut, 1010)
    await bench.start()
    bench.ring_init(0x08_0000_0000, 0x100, 40)
    bench.slave.b_delay = (0, 8)
    bench.slave.slow_prob = 0.08
    bench.slave.slow_delay = (300, 600)
    bench.slave.reorder = True
    bench.consume_delay = (0, 5)
    for number in range(60):
        bench.add(Capture(bench.rng, number, number % CONTEXTS, fmt=TAP_FLOAT, codes=1, length=15))
    peak = 0
    while bench.queue or bench.current is not None:
        await bench.step()
        peak = max(peak, len(bench.slave.outstanding))
    await bench.run_until_idle(20000)
    bench.final_checks()
    dut._log.info(f"{len(bench.published)} published, up to {peak} bursts outstanding")
    assert len(bench.published) == 60 and peak == 16
