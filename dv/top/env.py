"""pyuvm environment of the top-level tests: converter, registers, memory, ring software and checks."""

import copy
import logging
import os
import random
import warnings
import zlib
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, Lock, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import uvm_analysis_port, uvm_component, uvm_env, uvm_subscriber, uvm_test
from tbs_model import RunSettings, pack_record, pack_stub

import records
import registers as reg
import top_coverage
from axi_memory import AxiWriteMemory
from expected import RunModel, config_from

CLOCK_PS = 2780
RESET_HOLD_CYCLES = 2
KEEP_UP_LENGTH = 200
LIMIT_ANSWERED_LENGTH = 129

# cocotbext-axi still calls cocotb 1.x names
warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\..*")


def watchdog(cycles):
    """pyuvm.test arguments that end a test after `cycles` clock cycles."""
    return {"timeout_time": cycles * CLOCK_PS, "timeout_unit": "ps"}


class TestFailure(AssertionError):
    pass


# Capture and record counters
COUNTERS = ("CAPTURES_STARTED", "CAPTURES_DROPPED", "RECORDS_PUBLISHED", "RECORDS_DISCARDED")


async def read_counters(regs):
    return {name: await regs.read(name) for name in COUNTERS}


def counter_change(before, after):
    return {name: after[name] - before[name] for name in COUNTERS}


def counter_balance(counts, read):
    """Every capture started was dropped, published or discarded, and every record published was
    read. Returns what breaks this, or None."""
    started, dropped, published, discarded = (counts[name] for name in COUNTERS)
    if started != dropped + published + discarded or published != read:
        return (f"{started} captures started, {dropped} dropped, {published} published, {discarded} discarded, "
                f"{read} read")
    return None


# Clock edge scheduler
class Ticker:
    """Counts rising edges and calls each cycle handler, then wakes cycle waiters, in a fixed order.

    Handlers see the values at the edge (as sampled by the design) and drive the values for the
    next one. Cycle n is the one that ends at the n-th rising edge.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.handlers = []
        self.waiters = []
        self.reset_low = True
        self.failure = None

    async def run(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            self.cycle += 1
            try:
                for handler in self.handlers:
                    handler(self.cycle, self.reset_low)
            except AssertionError as error:
                self.failure = error
                raise
            if self.waiters:
                due = [waiter for waiter in self.waiters if waiter[0] <= self.cycle]
                for waiter in due:
                    self.waiters.remove(waiter)
                    waiter[1].set()

    async def until(self, cycle):
        if cycle <= self.cycle:
            return
        event = Event()
        self.waiters.append((cycle, event))
        await event.wait()

    async def wait(self, cycles):
        await self.until(self.cycle + cycles)


# Converter
class ConverterDriver(uvm_component):
    """Plays a stimulus.Stream on adc_data and adc_valid; outside it, adc_valid is low and the data random."""

    def build_phase(self):
        self.stream = None
        self.rng = random.Random(1)

    def start(self, env):
        self.dut = env.dut
        self.rng = random.Random(env.seed ^ 0x5A5A)
        env.ticker.handlers.append(self.tick)

    def play(self, stream):
        self.stream = stream

    def tick(self, cycle, reset):
        upcoming = cycle + 1
        stream = self.stream
        valid = 0
        if stream is not None and stream.origin <= upcoming < stream.end:
            index = upcoming - stream.origin
            valid = int(stream.valid[index])
            word = int(stream.words[index]) if valid else self.rng.getrandbits(64)
        else:
            word = self.rng.getrandbits(64)
        self.dut.adc_data.value = word
        self.dut.adc_valid.value = valid


# Registers
class RegisterAgent(uvm_component):
    """AXI4-Lite register access, with the shadow and committed copies that software keeps."""

    def build_phase(self):
        self.master = None
        self.shadow = {}
        self.committed = {}

    def start(self, env):
        self.env = env
        bus = AxiLiteBus.from_prefix(env.dut, "s_axil")
        self.master = AxiLiteMaster(bus, env.dut.clk, env.dut.rst_n, reset_active_level=False)
        for name in ("cocotb.tbs_top.s_axil", "cocotb.tbs_top"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.master.write_if.log.setLevel(logging.WARNING)
        self.master.read_if.log.setLevel(logging.WARNING)

    @staticmethod
    def address(register):
        return register if isinstance(register, int) else reg.offset(register)

    async def write(self, register, value, expect=reg.OKAY):
        address = self.address(register)
        response = await self.master.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        if response is None:
            return None
        code = int(response.resp)
        if expect is not None and code != expect:
            raise TestFailure(f"write {address:#06x} <= {value:#x} answered {code}, expected {expect}")
        # The key registers read 0, so software keeps its own copy of them with the shadow set
        known = reg.BY_OFFSET.get(address)
        if code == reg.OKAY and (known is None or known.access == "RW" or known.name.startswith("SCR_KEY")):
            self.shadow[address] = value & 0xFFFFFFFF
        return code

    async def read(self, register, expect=reg.OKAY):
        address = self.address(register)
        response = await self.master.read(address, 4)
        if response is None:
            return None
        code = int(response.resp)
        if expect is not None and code != expect:
            raise TestFailure(f"read {address:#06x} answered {code}, expected {expect}")
        return int.from_bytes(bytes(response.data), "little")

    async def write_all(self, values):
        for register, value in values.items():
            await self.write(register, value)

    async def control(self, bits, expect=reg.OKAY):
        return await self.write("CTRL", bits, expect)

    async def commit(self, accepted=True):
        await self.control(reg.COMMIT)
        if accepted:
            self.committed = dict(self.shadow)

    async def status(self):
        return await self.read("STATUS")

    async def wait_state(self, states, limit=4000, poll=4):
        """Poll STATUS until its state is one of `states`; returns the status word."""
        states = (states,) if isinstance(states, int) else tuple(states)
        deadline = self.env.ticker.cycle + limit
        while True:
            status = await self.status()
            if reg.status_state(status) in states:
                return status
            if self.env.ticker.cycle > deadline:
                raise TestFailure(f"state {reg.status_state(status)} after {limit} cycles, waiting for {states}")
            await self.env.ticker.wait(poll)


# Memory
class MemoryAgent(uvm_component):
    """The AXI4 write slave on m_axi and the system memory behind it."""

    def build_phase(self):
        self.model = None

    def start(self, env):
        self.dut = env.dut
        self.model = AxiWriteMemory(random.Random(env.seed ^ 0x3C3C))
        env.ticker.handlers.append(self.tick)
        self.dut.m_axi_awready.value = 0
        self.dut.m_axi_wready.value = 0
        self.dut.m_axi_bvalid.value = 0
        self.dut.m_axi_bid.value = 0
        self.dut.m_axi_bresp.value = 0

    def tick(self, cycle, reset):
        model = self.model
        if reset:
            model.reset()
            self.dut.m_axi_awready.value = 0
            self.dut.m_axi_wready.value = 0
            self.dut.m_axi_bvalid.value = 0
            return
        model.sample(self.dut, cycle)
        model.drive(self.dut, cycle)


# Port rules
class PortMonitor(uvm_component):
    """Every output that the reset rules name stays low in reset, and AW and W hold until taken."""

    RESET_LOW = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
                 "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "irq")

    def build_phase(self):
        self.release_cycle = None
        self.aw_held = None
        self.w_held = None

    def start(self, env):
        self.env = env
        self.dut = env.dut
        self.signals = [getattr(env.dut, name) for name in self.RESET_LOW]
        env.ticker.handlers.insert(0, self.tick)

    def tick(self, cycle, reset):
        dut = self.dut
        in_reset = reset or (self.release_cycle is not None and cycle < self.release_cycle + RESET_HOLD_CYCLES)
        if in_reset:
            # The first edge is left out: under Verilator a reset driven from Python before the
            # clock starts only reaches the flops at that edge
            high = [name for name, signal in zip(self.RESET_LOW, self.signals) if str(signal.value) != "0"]
            if high and cycle > 1:
                raise TestFailure(f"cycle {cycle}: {', '.join(high)} not low in reset or within "
                                  f"{RESET_HOLD_CYCLES} cycles after it")
            self.aw_held = self.w_held = None
            return

        # A valid that was not taken must stay, with its payload
        if self.aw_held is not None:
            now = (int(dut.m_axi_awvalid.value), int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value),
                   int(dut.m_axi_awid.value))
            if now != self.aw_held:
                raise TestFailure(f"cycle {cycle}: AW changed from {self.aw_held} to {now} before awready")
        if self.w_held is not None:
            now = (int(dut.m_axi_wvalid.value), int(dut.m_axi_wdata.value), int(dut.m_axi_wlast.value))
            if now != self.w_held:
                raise TestFailure(f"cycle {cycle}: W beat changed before wready")
        self.aw_held = self.w_held = None
        memory = self.env.memory.model
        if int(dut.m_axi_awvalid.value) and not memory.aw_ready_q:
            self.aw_held = (1, int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value), int(dut.m_axi_awid.value))
        if int(dut.m_axi_wvalid.value) and not memory.w_ready_q:
            self.w_held = (1, int(dut.m_axi_wdata.value), int(dut.m_axi_wlast.value))


# Ring software
@dataclass
class RecordSeen:
    slot: int
    data: bytes
    cycle: int
    header: records.RecordHeader = None


class RingDriver(uvm_component):
    """Plays software: programs the ring, polls RING_PRODUCER, reads records, clears
    IRQ_STATUS.RECORD and advances RING_CONSUMER."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.base = 0x10_0000_0000
        self.stride = 0
        self.count = 0
        self.consumer = 0
        self.paused = False
        self.poll_cycles = 48
        self.running = False
        self.task = None
        self.lock = Lock()
        self.producer_after_clear = None

    def start(self, env):
        self.env = env

    def slot_address(self, slot):
        return self.base + slot * self.stride

    async def configure(self, base, stride, count):
        regs = self.env.regs
        self.base, self.stride, self.count = base, stride, count
        await regs.write("RING_BASE_LO", base & 0xFFFFFFF0)
        await regs.write("RING_BASE_HI", (base >> 32) & 0xFF)
        await regs.write("RING_STRIDE", stride)
        await regs.write("RING_COUNT", count)
        await regs.control(reg.RING_INIT)
        enable = await regs.read("IRQ_ENABLE")
        await regs.write("IRQ_ENABLE", enable | reg.IRQ_RECORD)
        self.consumer = 0
        self.producer_after_clear = None
        self.env.memory.model.allowed = [(base, base + stride * count)]

    def run(self):
        if self.task is None:
            self.running = True
            self.task = cocotb.start_soon(self._loop())

    async def stop(self):
        self.running = False
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _loop(self):
        while self.running:
            await self.env.ticker.wait(self.poll_cycles)
            if not self.paused:
                await self.drain()

    async def drain(self):
        """Read every newly published record and hand it back to the block."""
        async with self.lock:
            return await self._drain()

    async def _drain(self):
        regs = self.env.regs
        producer = await regs.read("RING_PRODUCER")
        if producer is None:
            return 0
        cycle = self.env.ticker.cycle
        if producer >= self.count:
            raise TestFailure(f"RING_PRODUCER {producer} outside a ring of {self.count}")
        fresh = (producer - self.consumer) % self.count
        if fresh == 0:
            return 0

        # Publication sets IRQ_STATUS.RECORD and, enabled, irq
        if self.producer_after_clear is not None and producer != self.producer_after_clear:
            irq = int(self.env.dut.irq.value)
            status = await regs.read("IRQ_STATUS")
            if not status & reg.IRQ_RECORD:
                raise TestFailure(f"cycle {cycle}: records published since RECORD was cleared, "
                                  f"but IRQ_STATUS.RECORD is clear")
            if not irq:
                raise TestFailure(f"cycle {cycle}: IRQ_STATUS.RECORD set and enabled but irq low")
        memory = self.env.memory.model
        for step in range(fresh):
            slot = (self.consumer + step) % self.count
            start = self.slot_address(slot)
            late = memory.outstanding_overlapping(start, start + self.stride)
            if late:
                numbers = [burst.number for burst in late]
                raise TestFailure(f"cycle {cycle}: slot {slot} published while bursts {numbers} "
                                  f"to it have no B response")
            head = memory.read(start, records.BEAT * 6)
            header = records.parse_header(head)
            size = min(header.size(), self.stride) if header.fmt < 3 and 1 <= header.codes <= 4 else self.stride
            data = memory.read(start, size)
            if slot == self.count - 1:
                top_coverage.sample_ring("wrap")
            self.ap.write(RecordSeen(slot, data, cycle, header))
        self.consumer = producer
        await regs.write("RING_CONSUMER", self.consumer)

        # Clear RECORD, then note the producer: a later publication must set RECORD again
        await regs.write("IRQ_STATUS", reg.IRQ_RECORD)
        self.producer_after_clear = await regs.read("RING_PRODUCER")
        return fresh


# Expected runs and the scoreboard
@dataclass
class Run:
    """One run of captures as the model sees it, built once the timestamp origin is known."""

    stream: object
    start_cycle: int
    settings: RunSettings
    configs: object
    sequence_start: int
    count: int
    kinds: list = field(default_factory=list)
    back_to_back: bool = True
    captures: list = None
    # For a run whose start beat the block chooses (a restart), the window it must fall in
    earliest: int = None
    latest: int = None

    def build(self, time_zero):
        if self.captures is None:
            model = RunModel(self.stream, self.start_cycle, time_zero, self.settings)
            self.model = model
            self.captures = model.captures(self.configs, self.sequence_start, self.count)
        return self.captures


class Scoreboard(uvm_subscriber):
    """Compares every published record byte for byte with the model.

    Captures missing between two records are judged by `gap_policy`: "none" (an error),
    "drop" or "discard" (the missing count must be in that header field and flag), "skip"
    (missing on purpose, so both counts stay 0), or "any" (everything but the counts and
    their flags is compared).
    """

    def build_phase(self):
        self.runs = []
        self.expected = {}
        self.received = {}
        self.order = []
        self.errors = []
        self.gap_policy = "none"
        self.loose_sequences = set()
        self.stub_slots = {}
        self.time_zero = None
        self.time_zero_window = None
        self.last_sequence = None
        self.float_checks = 0
        self.toa_checks = 0
        self.toa_skips = 0
        self.toa_by_length = {}
        self.toa_refusal = "spec"
        self.max_errors = 5

    def add_run(self, run):
        self.runs.append(run)
        if self.time_zero is not None and run.start_cycle is not None:
            self._index(run)

    def _index(self, run):
        for capture in run.build(self.time_zero):
            capture.kinds = run.kinds
            capture.back_to_back = run.back_to_back
            self.expected[capture.header.sequence] = capture

    def _resolve_time_zero(self, header):
        """The first record of a run started on a known beat fixes where the block's time is zero."""
        pending = [run for run in self.runs if run.captures is None and run.start_cycle is not None]
        if not pending:
            return
        run = min(pending, key=lambda item: item.sequence_start)
        if header.sequence != run.sequence_start:
            self.fail(f"first record has sequence {header.sequence}, expected {run.sequence_start}")
            return
        if header.timestamp % 128:
            self.fail(f"first capture's timestamp {header.timestamp} is not on sample 0 of a beat")
        time_zero = run.start_cycle - header.timestamp // 128
        if self.time_zero_window is not None:
            low, high = self.time_zero_window
            if not low <= time_zero <= high:
                self.fail(f"capture 0 timestamp {header.timestamp} puts time zero at cycle {time_zero}, "
                          f"while TIME_LO put it in {low}..{high}")
        self.time_zero = time_zero
        self.logger.info(f"timestamp counter reads 0 at TB cycle {time_zero}")
        for pending_run in self.runs:
            if pending_run.start_cycle is not None:
                self._index(pending_run)

    def _resolve_restart(self, header):
        """A run that the block restarted on a beat of its choosing begins where its first record says."""
        for run in self.runs:
            if run.start_cycle is not None or run.sequence_start != header.sequence:
                continue
            if header.timestamp % 128:
                self.fail(f"restarted run's first timestamp {header.timestamp} is not on sample 0 of a beat")
            start = self.time_zero + header.timestamp // 128
            if not run.earliest <= start <= run.latest:
                self.fail(f"run restarted at cycle {start}, outside {run.earliest}..{run.latest}")
            run.start_cycle = start
            self.logger.info(f"run from sequence {run.sequence_start} restarted at cycle {start}")
            self._index(run)

    def _resolve_start(self, header):
        """A run whose later captures may start late (resolve) checks the record's start and
        names the capture expected there."""
        for run in self.runs:
            resolve = getattr(run, "resolve", None)
            if resolve is None or run.captures is None:
                continue
            if not run.sequence_start <= header.sequence < run.sequence_start + run.count:
                continue
            capture = resolve(header, self)
            if capture is not None:
                capture.kinds = run.kinds
                capture.back_to_back = run.back_to_back
                self.expected[header.sequence] = capture

    def new_epoch(self):
        """After a reset: sequence numbers, time and the ring start again."""
        self.runs = []
        self.expected = {}
        self.received = {}
        self.order = []
        self.stub_slots = {}
        self.time_zero = None
        self.last_sequence = None

    def fail(self, message):
        self.errors.append(message)
        self.logger.error(message)
        if len(self.errors) >= self.max_errors:
            raise TestFailure(f"{len(self.errors)} scoreboard errors, first: {self.errors[0]}")

    def may_refuse(self, capture, header, code):
        """Whether the estimator may answer code `code` of this record as not computed.

        toa_refusal is "never" for captures spaced apart, as the work item asks. "spec" follows the
        specification's room rule: a code finds no room only while codes of earlier captures are
        still in the estimator, which below N = 129 can happen to every code of a capture that
        follows another back to back, and never to a capture that arrives alone. "limit" allows it
        for every code below N = 129, and "short" for every code below N = 200.
        """
        if self.toa_refusal == "never":
            return False
        if self.toa_refusal == "spec":
            return header.length < LIMIT_ANSWERED_LENGTH and getattr(capture, "back_to_back", True)
        if self.toa_refusal == "limit":
            return header.length < LIMIT_ANSWERED_LENGTH
        return header.length < KEEP_UP_LENGTH

    def with_skips(self, capture, received, stub=False):
        """The model's header and codes, with the TOAs the block may have skipped taken as not computed.

        A code that comes back with TOA 0 where may_refuse() allows it is expected as not computed
        (TOA 0, flag 6). Every other TOA must be the model's.
        """
        header = copy.deepcopy(capture.header)
        codes = copy.deepcopy(capture.codes)

        # A stub's TOA words are zero, so it is flagged as carrying no TOA
        if stub:
            header.flags |= records.FLAG_NO_TOA
            return header, codes
        if received is None:
            return header, codes
        tally = self.toa_by_length.setdefault((header.length, header.codes), [0, 0])
        for index, (code, word) in enumerate(zip(codes, received.code_words)):
            if not code.toa_computed:
                continue
            if word.toa == 0 and self.may_refuse(capture, header, index):
                code.toa = 0
                code.toa_computed = False
                header.flags |= records.FLAG_NO_TOA
                self.toa_skips += 1
                tally[1] += 1
            else:
                self.toa_checks += 1
                tally[0] += 1
        return header, codes

    def toa_summary(self):
        """One line per (N, K): codes answered with the model's TOA out of the codes checked."""
        lines = []
        for (length, codes), (answered, refused) in sorted(self.toa_by_length.items()):
            total = answered + refused
            if total:
                lines.append(f"N = {length}, K = {codes}: {answered} of {total} codes answered "
                             f"({100.0 * answered / total:.1f}%)")
        return lines

    def expected_bytes(self, capture, missing, stub, received=None):
        header, codes = self.with_skips(capture, received, stub)
        policy = self.gap_policy(missing) if callable(self.gap_policy) else self.gap_policy
        dropped = discarded = 0
        if missing:
            if policy == "drop":
                dropped = missing
            elif policy == "discard":
                discarded = missing
            elif policy == "any":
                return None
            elif policy == "skip":
                pass
            else:
                self.fail(f"record {header.sequence} follows {missing} missing captures")
        header.dropped_before = dropped
        header.discarded_before = discarded
        if dropped:
            header.flags |= records.FLAG_DROPPED
        if discarded:
            header.flags |= records.FLAG_DISCARDED
        if stub:
            return pack_stub(header)
        return pack_record(header, codes)

    def write(self, record):
        header = records.parse_header(record.data)
        record.header = header
        if self.time_zero is None:
            self._resolve_time_zero(header)
        sequence = header.sequence
        if self.last_sequence is not None and sequence <= self.last_sequence:
            self.fail(f"record {sequence} published after record {self.last_sequence}")
        missing = sequence - (self.last_sequence + 1 if self.last_sequence is not None else self.first_sequence())
        self.last_sequence = sequence
        self.received[sequence] = record
        self.order.append(sequence)
        if sequence not in self.expected and self.time_zero is not None:
            self._resolve_restart(header)
        self._resolve_start(header)
        capture = self.expected.get(sequence)
        if capture is None:
            self.fail(f"record {sequence} in slot {record.slot} was not expected ({header})"
                      + self._same_time(record, header))
            return
        # A capture whose configuration may be either of two sets matches one of them whole
        alternatives = getattr(capture, "alternatives", None)
        if callable(alternatives):
            alternatives = alternatives()
        if alternatives:
            capture = self.pick_alternative(alternatives, record, header, missing)
            self.expected[sequence] = capture
        config = capture.config
        top_coverage.sample_record(header, [] if header.scrambled else
                                   [top_coverage.code_source(config.slots[code], config.code_length,
                                                             config.code_memory)
                                    for code in range(config.code_count)])
        if header.dropped:
            top_coverage.sample_drops(header.dropped)
        if not header.stub:
            floor = config.floor_removal & ((1 << config.code_count) - 1)
            top_coverage.sample_spacing(header.spacing, header.fmt, floor)

        stub = self.stub_slots.pop(record.slot, False)
        expected = None if sequence in self.loose_sequences else self.expected_bytes(capture, missing, stub, header)
        if expected is None:
            model_header, codes = self.with_skips(capture, header, stub)
            reference = pack_stub(model_header) if stub else pack_record(model_header, codes)
            self._compare_loose(record, header, records.parse_header(reference), reference)
            return
        if record.data[:len(expected)] != expected:
            self.fail(self.describe(record, expected))
            return
        if not stub and header.fmt in (records.TAP_FLOAT, records.BLOCK_FLOAT):
            self.check_float(header, record.data, capture)

    def pick_alternative(self, alternatives, record, header, missing):
        """The first alternative whose record matches byte for byte, else the first one."""
        errors = len(self.errors)
        for capture in alternatives:
            expected = self.expected_bytes(capture, missing, False, header)
            del self.errors[errors:]
            if expected is not None and record.data[:len(expected)] == expected:
                return capture
        return alternatives[0]

    def _same_time(self, record, header):
        """For a record with an unexpected sequence number: is it an expected capture under another number?"""
        for capture in self.expected.values():
            if capture.header.timestamp == header.timestamp:
                other = copy.deepcopy(capture.header)
                other.sequence = header.sequence
                body = pack_record(other, copy.deepcopy(capture.codes))
                same = record.data[records.BEAT * 2:len(body)] == body[records.BEAT * 2:]
                detail = "" if same else "\n" + self.describe(record, body)
                return (f"; it has the timestamp of expected capture {capture.header.sequence}, and its "
                        f"{'content matches' if same else 'content differs from'} that capture{detail}")
        return "; no expected capture has its timestamp"

    def _compare_loose(self, record, header, expected_header, reference):
        """Everything but the dropped and discarded counts and flags must match."""
        mask = ~(records.FLAG_DROPPED | records.FLAG_DISCARDED) & 0xFF
        fields = ("sequence", "length", "codes", "fmt", "mode", "spacing", "kind", "match", "ks_bit", "ks_block",
                  "periods", "timestamp", "slips", "clips")
        for name in fields:
            if getattr(header, name) != getattr(expected_header, name):
                self.fail(f"record {header.sequence}: {name} {getattr(header, name)}, "
                          f"expected {getattr(expected_header, name)}")
        if header.flags & mask != expected_header.flags & mask:
            self.fail(f"record {header.sequence}: flags {header.flag_names()}, expected {expected_header.flag_names()}")
        body = records.BEAT * 2
        if record.data[body:len(reference)] != reference[body:]:
            self.fail(self.describe(record, reference))

    def first_sequence(self):
        starts = [run.sequence_start for run in self.runs]
        return min(starts) if starts else 0

    def check_float(self, header, data, capture):
        _, codes = records.parse(data)
        for code, (payload, result) in enumerate(zip(codes, capture.codes)):
            decoded_i, decoded_q = payload.decoded()
            raw_taps_i, raw_taps_q = result.payload_taps(header.spacing)
            if len(payload.exponent) != len(raw_taps_i):
                self.fail(f"record {header.sequence} code {code}: {len(payload.exponent)} taps, the model has "
                          f"{len(raw_taps_i)}")
                return
            for tap, (exponent, got_i, got_q, raw_i, raw_q) in enumerate(
                    zip(payload.exponent, decoded_i, decoded_q, raw_taps_i, raw_taps_q)):
                half = (1 << exponent) // 2
                if abs(got_i - raw_i) > half or abs(got_q - raw_q) > half:
                    self.fail(f"record {header.sequence} code {code} tap {tap}: decodes to ({got_i}, {got_q}), "
                              f"raw ({raw_i}, {raw_q}), more than half an ulp at e = {exponent}")
                    return
                self.float_checks += 1
            if not payload.padding_clean:
                self.fail(f"record {header.sequence} code {code}: padding or reserved bits not zero")

    def describe(self, record, expected):
        got = records.parse_header(record.data)
        want = records.parse_header(expected)
        lines = [f"record {got.sequence} in slot {record.slot} differs from the model"]
        for name in ("sequence", "length", "codes", "fmt", "mode", "spacing", "kind", "match", "ks_bit", "ks_block",
                     "periods", "flags", "dropped", "timestamp", "slips", "discarded", "clips", "reserved"):
            if getattr(got, name) != getattr(want, name):
                lines.append(f"  {name}: {getattr(got, name)} expected {getattr(want, name)}")
        for code, (a, b) in enumerate(zip(got.code_words, want.code_words)):
            if a != b:
                lines.append(f"  code {code} header word: {a} expected {b}")
        if not want.stub and not got.stub:
            _, got_codes = records.parse(record.data)
            _, want_codes = records.parse(expected)
            for code, (a, b) in enumerate(zip(got_codes, want_codes)):
                if len(a.mantissa_i) != len(b.mantissa_i):
                    lines.append(f"  code {code}: {len(a.mantissa_i)} taps expected {len(b.mantissa_i)}")
                bad = [tap for tap in range(min(len(a.mantissa_i), len(b.mantissa_i)))
                       if (a.mantissa_i[tap], a.mantissa_q[tap], a.exponent[tap])
                       != (b.mantissa_i[tap], b.mantissa_q[tap], b.exponent[tap])]
                if bad:
                    shown = ", ".join(f"tap {tap}: ({a.mantissa_i[tap]}, {a.mantissa_q[tap]}, e{a.exponent[tap]}) "
                                      f"expected ({b.mantissa_i[tap]}, {b.mantissa_q[tap]}, e{b.exponent[tap]})"
                                      for tap in bad[:4])
                    lines.append(f"  code {code}: {len(bad)} taps differ; {shown}")
        if len(lines) == 1:
            first = next(index for index, (a, b) in enumerate(zip(record.data, expected)) if a != b)
            lines.append(f"  first differing byte {first}")
        return "\n".join(lines)

    def check_received(self, sequences):
        missing = [sequence for sequence in sequences if sequence not in self.received]
        if missing:
            self.fail(f"records {missing[:10]} never published ({len(missing)} in all)")

    def report_phase(self):
        self.logger.info(f"{len(self.received)} records checked against the model, "
                         f"{self.float_checks} float taps checked to half an ulp, {self.toa_checks} TOAs "
                         f"checked, {self.toa_skips} codes answered as not computed, as the {self.toa_refusal!r} "
                         f"rule allows")
        for line in self.toa_summary():
            self.logger.info(f"first-path answers: {line}")

    def check_phase(self):
        if self.errors:
            raise TestFailure(f"{len(self.errors)} scoreboard errors, first: {self.errors[0]}")


# Environment
class TopEnv(uvm_env):
    def build_phase(self):
        self.dut = cocotb.top
        test_name = os.environ.get("COCOTB_TEST_FILTER", "") + type(self.parent).__name__
        self.seed = (int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 7919) ^ zlib.crc32(test_name.encode())
        self.rng = random.Random(self.seed)
        self.ticker = Ticker(self.dut)
        self.converter = ConverterDriver("converter", self)
        self.regs = RegisterAgent("regs", self)
        self.memory = MemoryAgent("memory", self)
        self.ring = RingDriver("ring", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.monitor = PortMonitor("monitor", self)
        self.sequence = 0
        self.release_cycle = None
        self.readout_busy_reported = False

    def connect_phase(self):
        self.ring.ap.connect(self.scoreboard.analysis_export)

    async def bring_up(self, reset_cycles=8):
        """Clock, reset, agents, and the wait for READY after the buffer clear."""
        await self.bring_up_reset_only(reset_cycles)
        await self.wait_ready()
        await self.measure_time_zero()

    async def bring_up_reset_only(self, reset_cycles=8):
        dut = self.dut
        dut.rst_n.value = 1
        dut.adc_valid.value = 0
        dut.adc_data.value = 0
        dut.trigger_in.value = 0
        # A falling edge on rst_n before the first clock edge, so every flop starts from reset
        # whatever value the simulator gave it
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        await Timer(2, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        self.monitor.start(self)
        self.converter.start(self)
        self.memory.start(self)
        self.ring.start(self)
        cocotb.start_soon(self.ticker.run())
        self.regs.start(self)
        await self.ticker.wait(reset_cycles)
        await self.release_reset()

    async def release_reset(self):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.ticker.reset_low = False
        self.release_cycle = self.ticker.cycle + 1
        self.monitor.release_cycle = self.release_cycle

    async def assert_reset(self, cycles):
        """rst_n low in the middle of a cycle, for `cycles` edges, then released after an edge."""
        await Timer(CLOCK_PS // 3, unit="ps")
        self.dut.rst_n.value = 0
        self.ticker.reset_low = True
        await self.ticker.wait(cycles)
        await self.release_reset()

    async def wait_ready(self, limit=3000):
        deadline = self.ticker.cycle + limit
        while True:
            status = await self.regs.status()
            if status & reg.READY:
                return status
            if self.ticker.cycle > deadline:
                raise TestFailure(f"STATUS.READY not set {limit} cycles after reset (STATUS {status:#x})")
            await self.ticker.wait(16)

    async def measure_time_zero(self):
        """Bound the cycle at which TIME reads 0 from one TIME_LO read (about a cycle wide)."""
        before = self.ticker.cycle
        value = await self.regs.read("TIME_LO")
        after = self.ticker.cycle
        if value % 128:
            raise TestFailure(f"TIME_LO {value:#x} is not a whole number of cycles")
        elapsed = value // 128
        self.scoreboard.time_zero_window = (before - elapsed - 1, after - elapsed + 1)
        self.scoreboard.time_zero = None

    async def program(self, values, commit=True):
        await self.regs.write_all(values)
        if commit:
            await self.regs.commit()

    def committed_settings(self):
        return config_from(self.regs.committed).run

    def committed_config(self):
        return config_from(self.regs.committed)

    def slot_kinds(self, config=None):
        config = config or self.committed_config()
        return [config.slots[k].kind for k in range(config.code_count)]

    async def start_run(self, stream_factory, kind=reg.RUN_CONTINUOUS, count=1, captures=None, configs=None,
                        lead=(2, 6), control=reg.START):
        """START a run, wait for RUN with adc_valid low, then play the stream from a known beat.

        stream_factory(origin) returns the Stream to play from TB cycle origin. The run is
        handed to the scoreboard with its expected captures (at most `captures`).
        """
        regs = self.regs
        started = await regs.read("CAPTURES_STARTED")
        if started != self.sequence:
            raise TestFailure(f"CAPTURES_STARTED {started}, the testbench counted {self.sequence}")
        await regs.write("RUN_CONTROL", kind)
        if kind == reg.RUN_COUNTED:
            await regs.write("CAPTURE_COUNT", count)
        self.converter.play(None)
        await regs.control(control)
        if control & reg.COMMIT:
            regs.committed = dict(regs.shadow)
        await regs.wait_state(reg.STATE_RUN)
        origin = self.ticker.cycle + self.rng.randint(*lead)
        self.logger.info(f"run from cycle {origin}, first sequence {self.sequence}")
        stream = stream_factory(origin)
        self.converter.play(stream)
        config = self.committed_config()
        run = Run(stream, origin, config.run, configs or config, self.sequence,
                  captures if captures is not None else (1 if kind == reg.RUN_SINGLE else count),
                  self.slot_kinds(config))
        run.back_to_back = kind != reg.RUN_SINGLE
        self.scoreboard.add_run(run)
        self.sequence += run.count
        top_coverage.sample_run({reg.RUN_SINGLE: "single", reg.RUN_COUNTED: "counted",
                                 reg.RUN_CONTINUOUS: "continuous"}[kind])
        return run

    async def wait_records(self, sequences, limit, poll=64):
        """Wait until every listed record has been read from the ring."""
        deadline = self.ticker.cycle + limit
        wanted = set(sequences)
        while not wanted.issubset(self.scoreboard.received):
            if self.ticker.cycle > deadline:
                missing = sorted(wanted - set(self.scoreboard.received))
                raise TestFailure(f"records {missing[:8]} not published within {limit} cycles "
                                  f"({len(missing)} missing)")
            if self.scoreboard.errors:
                raise TestFailure(self.scoreboard.errors[0])
            await self.ticker.wait(poll)

    async def wait_sequence(self, sequence, limit, poll=64):
        """Wait until a record numbered `sequence` or later has been read (earlier ones may be missing)."""
        deadline = self.ticker.cycle + limit
        while not self.scoreboard.received or max(self.scoreboard.received) < sequence:
            if self.ticker.cycle > deadline:
                raise TestFailure(f"no record from {sequence} on within {limit} cycles")
            if self.scoreboard.errors:
                raise TestFailure(self.scoreboard.errors[0])
            await self.ticker.wait(poll)

    async def settle(self, cycles=200, limit=20_000):
        """Wait until nothing is correlating or in flight, then read the ring one last time."""
        await self.ticker.wait(cycles)
        deadline = self.ticker.cycle + limit
        quiet = 0
        last = None
        while quiet < 2:
            status = await self.regs.status()
            if status != last:
                self.logger.info(f"cycle {self.ticker.cycle}: STATUS {status:#06x}")
                last = status
            busy = status & (reg.CORRELATING | reg.READOUT_BUSY) or reg.status_state(status) != reg.STATE_IDLE
            memory = self.memory.model
            if not busy and memory.outstanding and not self.readout_busy_reported:
                self.readout_busy_reported = True
                self.scoreboard.fail(f"cycle {self.ticker.cycle}: STATUS {status:#06x} shows no record in flight "
                                     f"while {len(memory.outstanding)} bursts are outstanding")
            busy = busy or not memory.idle()
            quiet = 0 if busy else quiet + 1
            if self.ticker.cycle > deadline:
                raise TestFailure(f"block still busy {limit} cycles after the end of the test (STATUS {status:#x})")
            await self.ticker.wait(32)
        await self.ring.drain()

    def export_coverage(self):
        top_coverage.sample_memory(self.memory.model)
        top_coverage.export()


class TopTest(uvm_test):
    """Common frame: build the environment, bring the block up, run the scenario, check."""

    ring_slots = 64
    ring_base = 0x12_3400_0000

    def build_phase(self):
        self.env = TopEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.env.bring_up()
            await self.scenario()
        finally:
            self.env.export_coverage()
            self.drop_objection()

    async def scenario(self):
        raise NotImplementedError

    def check_phase(self):
        if self.env.ticker.failure is not None:
            raise self.env.ticker.failure


def stride_for(fmt, length, codes, spacing=records.CHIP):
    return records.record_size(fmt, length, codes, spacing=spacing)
