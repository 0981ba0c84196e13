"""Testbench for tbs_control: clock and reset, stand-ins for the neighbouring units, a cycle-exact
AXI4-Lite driver and a reference model of the context table written from the specification.

Everything runs in one loop at the falling edge. Cycle k is the clock period that begins with
rising edge k after reset; its outputs are sampled and its inputs driven at its falling edge.
"""

import collections
import logging
import random
import warnings

import cocotb

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import control_spec as spec

warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\..*")

CLOCK_PERIOD_NS = 2.778
TIME_PER_CYCLE = 128


def value(handle):
    signal = handle.value
    assert signal.is_resolvable, f"{handle._name} is unknown: {signal}"
    return int(signal)


class Outputs:
    """DUT outputs of one cycle, each read at the falling edge the first time it is used."""

    SIGNALS = {
        "run_start": ("control_ingress_run_start", None),
        "enable": ("control_resampler_capture_enable", None),
        "end_request": ("control_resampler_end_request", None),
        "abort": ("control_resampler_abort", None),
        "tag": ("control_resampler_tag", None),
        "tag_valid": ("control_resampler_tag_valid", None),
        "acc_abort": ("control_accumulator_abort", lambda word: spec.CAPTURE_MARK.unpack(word)),
        "mem_write": ("control_codegen_mem_write", None),
        "mem_read": ("control_codegen_mem_read", None),
        "mem_addr": ("control_codegen_mem_addr", None),
        "mem_wdata": ("control_codegen_mem_wdata", None),
        "ring_init": ("control_readout_ring_init", None),
        "dc_measure": ("control_ingress_dc_measure", None),
        "irq": ("irq", None),
        "time": ("control_time", None),
        "capture_cfg": ("control_capture_cfg", lambda word: spec.CAPTURE_CFG.unpack(word)),
        "run_cfg": ("control_run_cfg", lambda word: spec.RUN_CFG.unpack(word)),
        "ctx_cfg": ("control_ctx_cfg", lambda word: spec.unpack_array(spec.CAPTURE_CFG, word, spec.CONTEXTS)),
        "ctx_status": ("control_ctx_status",
                       lambda word: spec.unpack_array(spec.CAPTURE_STATUS, word, spec.CONTEXTS)),
        "ring": ("control_readout_ring", lambda word: spec.RING_CFG.unpack(word)),
        "awready": ("s_axil_awready", None),
        "wready": ("s_axil_wready", None),
        "arready": ("s_axil_arready", None),
        "bvalid": ("s_axil_bvalid", None),
        "bresp": ("s_axil_bresp", None),
        "rvalid": ("s_axil_rvalid", None),
        "rresp": ("s_axil_rresp", None),
        "rdata": ("s_axil_rdata", None),
    }

    def __init__(self, dut):
        self._dut = dut
        self._valid = True

    def freeze(self):
        """Stop reading the DUT; fields not read so far are no longer available."""
        self._valid = False

    def __getattr__(self, name):
        if name.startswith("_") or name not in self.SIGNALS:
            raise AttributeError(name)
        assert self._valid, f"output {name} of a past cycle was never sampled"
        signal, convert = self.SIGNALS[name]
        word = value(getattr(self._dut, signal))
        result = convert(word) if convert else word
        setattr(self, name, result)
        return result


Moment = collections.namedtuple(
    "Moment", "cycle run_start enable abort acc_abort acc_abort_tag tag_valid correlating clean")


class Inputs:
    """Inputs the stand-ins drive in one cycle."""

    def __init__(self):
        self.start = None  # (tag, timestamp)
        self.end = None  # (tag, periods_done)
        self.dropped = False
        self.slip = None  # (tag, period, bin)
        self.gap = None  # tag
        self.clip = None  # (tag, count)
        self.acc_dropped = None  # tag
        self.release = None  # tag
        self.published = 0
        self.discarded = 0
        self.bus_error = 0
        self.fatal = 0
        self.mem_rvalid = 0
        self.mem_rdata = 0


class Resampler:
    """Chip numberer stand-in: one period every `period` cycles from `latency` cycles after run start."""

    def __init__(self, bench, period=8, latency=4):
        self.bench = bench
        self.period = period
        self.latency = latency
        self.auto = True
        self.next_boundary = None
        self.capture = None
        self.dropping = 0
        self.event_rate = 0.0
        self.forced = {}
        self.rng = bench.rng
        self.starts = []  # (cycle, tag)
        self.ends = []
        self.drops = []

    def reset(self):
        self.next_boundary = None
        self.capture = None
        self.dropping = 0
        self.forced.clear()
        self.starts.clear()
        self.ends.clear()
        self.drops.clear()

    def step(self, cycle, out, inputs):
        if out.abort:
            self.capture = None
            self.dropping = 0
        if out.run_start:
            assert self.capture is None, f"run start in cycle {cycle} while capture {self.capture} runs"
            self.next_boundary = cycle + self.latency
            self.dropping = 0
        if self.auto and self.next_boundary == cycle:
            self.next_boundary += self.period
            if self.capture is not None:
                self.capture["done"] += 1
                if self.capture["done"] == self.capture["periods"]:
                    inputs.end = (self.capture["tag"], self.capture["done"])
                    self.capture = None
            elif self.dropping:
                self.dropping -= 1
            if self.capture is None and self.dropping == 0 and out.enable:
                periods = out.capture_cfg["periods"]
                if out.tag_valid:
                    inputs.start = (out.tag, self.rng.getrandbits(64))
                    self.capture = {"tag": out.tag, "periods": periods, "done": 0}
                else:
                    inputs.dropped = True
                    self.dropping = periods
        if self.capture is not None and self.event_rate and inputs.start is None:
            tag = self.capture["tag"]
            if self.rng.random() < self.event_rate:
                inputs.slip = (tag, self.capture["done"], self.rng.randrange(1024))
            if self.rng.random() < self.event_rate:
                inputs.gap = tag
            if self.rng.random() < self.event_rate:
                inputs.clip = (tag, self.rng.randrange(32))
        forced = self.forced.pop(cycle, None)
        if forced:
            for name, item in forced.items():
                setattr(inputs, name, item(out) if callable(item) else item)
        if inputs.start is not None:
            self.starts.append((cycle, inputs.start[0]))
        if inputs.end is not None:
            self.ends.append((cycle, inputs.end[0]))
        if inputs.dropped:
            self.drops.append(cycle)


class Accumulator:
    """Two buffers: a capture start claims a clean one `latency` cycles after the numberer saw it."""

    def __init__(self, bench, latency=5, correlate=20, clear_only=12, clear_cycles=64):
        self.bench = bench
        self.latency = latency
        self.abort_latency = 0
        self.correlate = correlate
        self.clear_only = clear_only
        self.clear_cycles = clear_cycles
        self.reset()

    def reset(self):
        self.buffers = [{"state": "clean", "tag": None, "left": 0} for _ in range(2)]
        self.starts = collections.deque()
        self.ends = collections.deque()
        self.aborts = collections.deque()
        self.ignored = set()
        self.dropped = []  # (cycle, tag)
        self.correlated = []  # (cycle, tag)
        self.held_clean = None  # force clean low while set
        self.drop_next = 0  # drop this many captures although a buffer is clean

    def ready(self, cycle):
        return cycle >= self.clear_cycles

    def clean(self):
        return self.held_clean is None and any(b["state"] == "clean" for b in self.buffers)

    def correlating(self):
        return any(b["state"] in ("corr", "clear") for b in self.buffers)

    def step(self, cycle, out, inputs):
        if inputs.start is not None:
            self.starts.append((cycle + self.latency, inputs.start[0]))
        if inputs.end is not None:
            self.ends.append((cycle + self.latency, inputs.end[0]))
        if out.acc_abort["valid"]:
            self.aborts.append((cycle + self.abort_latency, out.acc_abort["tag"]))
        while self.aborts and self.aborts[0][0] <= cycle:
            _, tag = self.aborts.popleft()
            for buffer in self.buffers:
                if buffer["state"] == "acc" and buffer["tag"] == tag:
                    buffer.update(state="clear", left=self.clear_only, tag=None)
                    break
            else:
                self.ignored.add(tag)
        for buffer in self.buffers:
            if buffer["state"] in ("corr", "clear"):
                buffer["left"] -= 1
                if buffer["left"] == 0:
                    if buffer["state"] == "corr":
                        self.correlated.append((cycle, buffer["tag"]))
                        self.bench.readout.queue_release(cycle, buffer["tag"])
                    buffer.update(state="clean", tag=None)
        while self.ends and self.ends[0][0] <= cycle:
            _, tag = self.ends.popleft()
            for buffer in self.buffers:
                if buffer["state"] == "acc" and buffer["tag"] == tag:
                    buffer.update(state="corr", left=self.correlate)
                    break
        while self.starts and self.starts[0][0] <= cycle:
            _, tag = self.starts.popleft()
            if tag in self.ignored:
                self.ignored.discard(tag)
                continue
            for buffer in self.buffers:
                if buffer["state"] == "clean" and self.held_clean is None and not self.drop_next:
                    buffer.update(state="acc", tag=tag)
                    break
            else:
                self.drop_next = max(0, self.drop_next - 1)
                inputs.acc_dropped = tag
                self.dropped.append((cycle, tag))


class Readout:
    """Releases a context `delay` cycles after its correlation ends, one a cycle, unless stalled."""

    def __init__(self, bench, delay=6):
        self.bench = bench
        self.delay = delay
        self.reset()

    def reset(self):
        self.queue = collections.deque()
        self.stalled = False
        self.released = []

    def queue_release(self, cycle, tag):
        self.queue.append((cycle + self.delay, tag))

    def step(self, cycle, out, inputs):
        if not self.stalled and self.queue and self.queue[0][0] <= cycle:
            _, tag = self.queue.popleft()
            inputs.release = tag
            inputs.published = 1
            self.released.append((cycle, tag))


class CodeMemory:
    """Code-memory port of the code generator: writes land at once, reads answer after 0 to 3 cycles."""

    def __init__(self, bench):
        self.bench = bench
        self.words = [0] * spec.CODE_MEM_WORDS
        self.pending = collections.deque()
        self.max_latency = 3
        self.writes = []

    def reset(self):
        self.words = [0] * spec.CODE_MEM_WORDS
        self.pending.clear()
        self.writes = []

    def step(self, cycle, out, inputs):
        if out.mem_write:
            self.words[out.mem_addr] = out.mem_wdata
            self.writes.append((cycle, out.mem_addr, out.mem_wdata))
        if out.mem_read:
            latency = self.bench.rng.randrange(self.max_latency + 1)
            self.pending.append((cycle + latency, out.mem_addr))
        if self.pending and self.pending[0][0] <= cycle:
            _, address = self.pending.popleft()
            inputs.mem_rvalid = 1
            inputs.mem_rdata = self.words[address]


class ContextModel:
    """Context table and capture counters as the specification describes them."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.changed = True
        self.allocated = {}
        self.started = 0
        self.dropped = 0
        self.dropped_since = 0
        self.slip_total = 0
        self.slip_last = 0
        self.published = 0
        self.released = 0

    @staticmethod
    def _sat(value, bits):
        return min(value, (1 << bits) - 1)

    def check(self, cycle, out):
        for tag, status in self.allocated.items():
            observed = out.ctx_status[tag]
            assert observed == status, (
                f"cycle {cycle}: context {tag} status {observed}, expected {status}")
        free = [tag for tag in range(spec.CONTEXTS) if tag not in self.allocated]
        assert out.tag_valid == int(bool(free)), (
            f"cycle {cycle}: tag_valid {out.tag_valid} with free contexts {free}")
        if out.tag_valid:
            assert out.tag in free, f"cycle {cycle}: offered tag {out.tag} is in use"

    def apply(self, cycle, out, inputs):
        self.changed = any(item is not None for item in (
            inputs.start, inputs.end, inputs.slip, inputs.gap, inputs.clip, inputs.acc_dropped,
            inputs.release)) or inputs.dropped or out.acc_abort["valid"]
        # Frees and drops first, so a drop in the cycle of a start counts toward that start
        acc_tag = inputs.acc_dropped
        if acc_tag is not None and acc_tag in self.allocated:
            self.dropped += 1
            self.dropped_since += 1 + self.allocated.pop(acc_tag)["dropped_before"]
        else:
            acc_tag = None
        if out.acc_abort["valid"]:
            tag = out.acc_abort["tag"]
            if tag in self.allocated:
                self.dropped_since += self.allocated.pop(tag)["dropped_before"]
        if inputs.release is not None:
            self.allocated.pop(inputs.release, None)
            self.released += 1
        if inputs.dropped:
            self.started += 1
            self.dropped += 1
            self.dropped_since += 1
        self.dropped_since = self._sat(self.dropped_since, 16)
        if inputs.start is not None:
            tag, timestamp = inputs.start
            assert tag not in self.allocated, f"cycle {cycle}: start on allocated tag {tag}"
            self.allocated[tag] = {
                "sequence_number": self.started & 0xFFFFFFFF, "timestamp": timestamp, "periods_done": 0,
                "slip_count": 0, "clip_count": 0, "dropped_before": self.dropped_since,
                "lock_lost": 0, "sample_gap": 0, "ended": 0,
            }
            self.started += 1
            self.dropped_since = 0
        if inputs.end is not None and inputs.end[0] in self.allocated:
            status = self.allocated[inputs.end[0]]
            status["periods_done"] = inputs.end[1]
            status["ended"] = 1
        if inputs.slip is not None:
            tag, period, bin_index = inputs.slip
            self.slip_total += 1
            self.slip_last = (period << 10) | bin_index
            if tag in self.allocated:
                status = self.allocated[tag]
                status["slip_count"] = self._sat(status["slip_count"] + 1, 16)
        if inputs.gap is not None and inputs.gap in self.allocated:
            self.allocated[inputs.gap]["sample_gap"] = 1
        if inputs.clip is not None and inputs.clip[0] in self.allocated:
            status = self.allocated[inputs.clip[0]]
            status["clip_count"] = self._sat(status["clip_count"] + inputs.clip[1], 32)
        self.published += inputs.published


class CycleAxil:
    """AXI4-Lite master that works inside the bench loop, so a test knows the cycle of each access."""

    def __init__(self, bench):
        self.bench = bench
        self.queue = collections.deque()
        self.current = None

    def reset(self):
        self.queue.clear()
        self.current = None

    def submit(self, kind, address, data=0, strb=0xF):
        operation = {"kind": kind, "address": address, "data": data, "strb": strb, "event": Event(),
                     "handshake": None, "resp": None, "rdata": None}
        self.queue.append(operation)
        return operation

    async def write(self, address, data, strb=0xF):
        operation = self.submit("write", address, data, strb)
        await operation["event"].wait()
        return operation

    async def read(self, address):
        operation = self.submit("read", address)
        await operation["event"].wait()
        return operation

    async def write_ok(self, target, data):
        offset = spec.addr(target) if isinstance(target, str) else target
        operation = await self.write(offset, data)
        assert operation["resp"] == spec.OKAY, f"write {target}: response {operation['resp']}"

    async def read_ok(self, target):
        offset = spec.addr(target) if isinstance(target, str) else target
        operation = await self.read(offset)
        assert operation["resp"] == spec.OKAY, f"read {target}: response {operation['resp']}"
        return operation["rdata"]

    def step(self, cycle, out):
        dut = self.bench.dut
        operation = self.current
        if operation is not None and operation["handshake"] is not None:
            if operation["kind"] == "write" and out.bvalid:
                operation["resp"] = out.bresp
                operation["done"] = cycle
                self.current = None
                operation["event"].set()
            elif operation["kind"] == "read" and out.rvalid:
                operation["resp"] = out.rresp
                operation["rdata"] = out.rdata
                operation["done"] = cycle
                self.current = None
                operation["event"].set()
        if self.current is None and self.queue and not self.bench.master_in_use:
            self.current = self.queue.popleft()
            self.current.update(aw_done=False, w_done=False)
        operation = self.current
        aw = w = ar = False
        if operation is not None and operation["handshake"] is None:
            # Ready only changes at a rising edge, so what is seen now holds until the next one
            if operation["kind"] == "write":
                aw = not operation["aw_done"]
                w = not operation["w_done"]
                operation["aw_done"] |= bool(out.awready)
                operation["w_done"] |= bool(out.wready)
                if operation["aw_done"] and operation["w_done"]:
                    operation["handshake"] = cycle
            else:
                ar = True
                if out.arready:
                    operation["handshake"] = cycle
        if not self.bench.master_in_use:
            dut.s_axil_awvalid.value = int(aw)
            dut.s_axil_wvalid.value = int(w)
            dut.s_axil_arvalid.value = int(ar)
            dut.s_axil_bready.value = 1
            dut.s_axil_rready.value = 1
            if operation is not None:
                dut.s_axil_awaddr.value = operation["address"]
                dut.s_axil_araddr.value = operation["address"]
                dut.s_axil_wdata.value = operation["data"]
                dut.s_axil_wstrb.value = operation["strb"]


class ControlBench:
    def __init__(self, dut, seed=1, period=8, use_master=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.in_reset = True
        self.use_master = use_master
        self.master_in_use = use_master
        self.resampler = Resampler(self, period=period)
        self.accumulator = Accumulator(self)
        self.readout = Readout(self)
        self.memory = CodeMemory(self)
        self.model = ContextModel()
        self.cycle_axil = CycleAxil(self)
        self.check_model = True
        self.check_time = True
        self.stats = spec.INGRESS_STATS.pack()
        self.readout_flags = {"discarded": 0, "bus_error": 0, "fatal": 0}
        self.producer = 0
        self.trace = []  # (cycle, Outputs, Inputs)
        self.history = []  # one Moment a cycle
        self.keep_trace = True
        self.hooks = []
        self._driven = {}
        self.cycle_event = Event()
        self.axil = None

    # Setup
    async def start(self, clear_cycles=64, reset_cycles=4):
        dut = self.dut
        self.accumulator.clear_cycles = clear_cycles
        dut.rst_n.value = 0
        dut.trigger_in.value = 0
        for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready", "araddr",
                     "arprot", "arvalid", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        self._drive(Inputs())
        Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns", period_high=CLOCK_PERIOD_NS / 2).start(start_high=False)
        if self.use_master:
            logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
            self.axil.write_if.log.setLevel(logging.WARNING)
            self.axil.read_if.log.setLevel(logging.WARNING)
        await ClockCycles(dut.clk, reset_cycles)
        await FallingEdge(dut.clk)
        cocotb.start_soon(self._loop())
        self._release_reset()

    def _release_reset(self, first_cycle=0):
        """Release reset; the falling edge that follows is that of cycle first_cycle + 1."""
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.cycle = first_cycle

    async def reset(self, cycles=3, at_falling=False, on_release=None):
        """Assert reset in the middle of a cycle, hold it and release it at a falling edge, calling
        on_release right after the release."""
        if at_falling:
            await FallingEdge(self.dut.clk)
        else:
            await RisingEdge(self.dut.clk)
            await Timer(700, unit="ps")
        self.dut.rst_n.value = 0
        self.in_reset = True
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self._release_reset()
        if on_release is not None:
            on_release()

    def clear_stand_ins(self):
        self.resampler.reset()
        self.accumulator.reset()
        self.readout.reset()
        self.memory.reset()
        self.model.reset()
        self.cycle_axil.reset()
        self.trace.clear()
        self.history.clear()

    # The loop
    def _set(self, name, word):
        if self._driven.get(name) != word:
            getattr(self.dut, name).value = word
            self._driven[name] = word

    def _drive(self, inputs):
        dut = self.dut
        start = inputs.start
        self._set("resampler_control_start", spec.CAPTURE_START.pack(
            valid=int(start is not None), tag=start[0] if start else 0, timestamp=start[1] if start else 0))
        end = inputs.end
        self._set("resampler_control_end", spec.CAPTURE_END.pack(
            valid=int(end is not None), tag=end[0] if end else 0, periods_done=end[1] if end else 0))
        self._set("resampler_control_dropped", spec.CAPTURE_MARK.pack(valid=int(inputs.dropped)))
        slip = inputs.slip
        self._set("resampler_control_slip", spec.CAPTURE_SLIP.pack(
            valid=int(slip is not None), tag=slip[0] if slip else 0, period=slip[1] if slip else 0,
            bin=slip[2] if slip else 0))
        self._set("resampler_control_gap", spec.CAPTURE_MARK.pack(
            valid=int(inputs.gap is not None), tag=inputs.gap or 0))
        clip = inputs.clip
        self._set("resampler_control_clip", spec.CAPTURE_CLIP.pack(
            valid=int(clip is not None), tag=clip[0] if clip else 0, count=clip[1] if clip else 0))
        self._set("accumulator_control_dropped", spec.CAPTURE_MARK.pack(
            valid=int(inputs.acc_dropped is not None), tag=inputs.acc_dropped or 0))
        self._set("readout_control_release", spec.CAPTURE_MARK.pack(
            valid=int(inputs.release is not None), tag=inputs.release or 0))
        self._set("readout_control_published", inputs.published)
        self._set("readout_control_discarded", inputs.discarded)
        self._set("readout_control_bus_error", inputs.bus_error)
        self._set("readout_control_fatal", inputs.fatal)
        self._set("readout_control_producer", self.producer)
        self._set("codegen_control_mem_rvalid", inputs.mem_rvalid)
        self._set("codegen_control_mem_rdata", inputs.mem_rdata)
        self._set("ingress_control_stats", self.stats)
        cycle = self.cycle
        self._set("accumulator_control_ready", int(not self.in_reset and self.accumulator.ready(cycle)))
        self._set("accumulator_control_clean", int(not self.in_reset and self.accumulator.clean()))
        self._set("accumulator_control_correlating", int(not self.in_reset and self.accumulator.correlating()))

    async def _loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.in_reset:
                self.clear_stand_ins()
                self._drive(Inputs())
                continue
            self.cycle += 1
            cycle = self.cycle
            if self.keep_trace and self.trace:
                self.trace[-1][1].freeze()
            out = Outputs(dut)
            if self.check_time and (cycle % 8 == 0 or cycle < 4):
                expected_time = TIME_PER_CYCLE * cycle
                assert out.time == expected_time, f"cycle {cycle}: time {out.time}, expected {expected_time}"
            if self.check_model and cycle >= 1 and (self.model.changed or cycle % 16 == 0):
                self.model.check(cycle, out)
            inputs = Inputs()
            self.resampler.step(cycle, out, inputs)
            self.accumulator.step(cycle, out, inputs)
            self.readout.step(cycle, out, inputs)
            self.memory.step(cycle, out, inputs)
            for name, level in self.readout_flags.items():
                setattr(inputs, name, level)
            for hook in list(self.hooks):
                hook(cycle, out, inputs)
            self.cycle_axil.step(cycle, out)
            self._drive(inputs)
            self.model.apply(cycle, out, inputs)
            if self.keep_trace:
                self.trace.append((cycle, out, inputs))
            self.history.append(Moment(cycle, out.run_start, out.enable, out.abort, out.acc_abort["valid"],
                                       out.acc_abort["tag"], out.tag_valid,
                                       int(self.accumulator.correlating()), int(self.accumulator.clean())))
            self.cycle_event.set()
            self.cycle_event = Event()

    async def cycles(self, count):
        for _ in range(count):
            await self.cycle_event.wait()

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycle_event.wait()
        assert condition(), f"{what} not reached within {limit} cycles"

    # Register access through cocotbext-axi
    async def write(self, target, data, expect=spec.OKAY):
        offset = spec.addr(target) if isinstance(target, str) else target
        response = await self.axil.write(offset, int(data).to_bytes(4, "little"))
        resp = int(response.resp)
        assert resp == expect, f"write {target} = {data:#x}: response {resp}, expected {expect}"
        return resp

    async def write_lanes(self, target, data, first, last, expect=spec.OKAY):
        """Write byte lanes first..last only, so wstrb covers just those lanes."""
        offset = spec.addr(target) if isinstance(target, str) else target
        payload = bytes((data >> (8 * lane)) & 0xFF for lane in range(first, last + 1))
        response = await self.axil.write(offset + first, payload)
        resp = int(response.resp)
        assert resp == expect, f"write {target} lanes {first}..{last}: response {resp}, expected {expect}"

    async def read(self, target, expect=spec.OKAY):
        offset = spec.addr(target) if isinstance(target, str) else target
        response = await self.axil.read(offset, 4)
        resp = int(response.resp)
        assert resp == expect, f"read {target}: response {resp}, expected {expect}"
        return int.from_bytes(response.data, "little")

    # Common sequences
    async def ctrl(self, bits):
        await self.write("CTRL", bits)

    async def status(self):
        return await self.read("STATUS")

    async def state(self):
        return spec.state_of(await self.status())

    async def wait_ready(self):
        await self.until(lambda: self.accumulator.ready(self.cycle), self.accumulator.clear_cycles + 100,
                         "accumulator ready")
        await self.cycles(3)

    async def configure(self, n=31, k=1, periods=2, fmt=spec.RAW, slots=None, stride=None, mode=0,
                        commit=True):
        """Write a valid shadow set (m-sequences by default) and commit it."""
        slots = slots or [(spec.MSEQ, spec.lfsr_word(0x9, 1, 5), 0, 0)] * k
        await self.write("MODE", mode)
        await self.write("CODE_LENGTH", n)
        await self.write("CODE_COUNT", k)
        await self.write("PERIODS", periods)
        await self.write("FORMAT", fmt)
        for slot, (kind, lfsr_a, lfsr_b, mem_base) in enumerate(slots):
            await self.write(f"SLOT{slot}_KIND", kind)
            await self.write(f"SLOT{slot}_LFSR_A", lfsr_a)
            await self.write(f"SLOT{slot}_LFSR_B", lfsr_b)
            await self.write(f"SLOT{slot}_MEM_BASE", mem_base)
        await self.write("RING_STRIDE", stride if stride is not None else spec.record_bytes(n, k, fmt))
        if commit:
            await self.ctrl(spec.COMMIT)
            status = await self.status()
            assert not status & spec.COMMIT_ERROR, f"valid configuration refused, STATUS {status:#x}"

    def starts_between(self, first, last):
        return [tag for cycle, tag in self.resampler.starts if first <= cycle <= last]
