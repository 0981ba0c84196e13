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
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import control_spec as spec

warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\..*")

CLOCK_PERIOD_NS = 2.778
# Cycle watchdog of one register access: no access waits this long in any test, so a hung
# handshake fails the test in simulated time instead of running into the wall-clock limit
ACCESS_LIMIT_CYCLES = 20_000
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
        "run_open": ("control_resampler_run_open", None),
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
        "loop_cfg": ("control_loop_cfg", lambda word: spec.LOOP_CFG.unpack(word)),
        "scramble_next": ("control_scramble_next", lambda word: spec.SCRAMBLE_CFG.unpack(word)),
        "key": ("control_keystream_key", None),
        "scramble_load": ("control_scramble_load", None),
        "acq_enable": ("control_acquisition_enable", None),
        "track_enable": ("control_tracking_enable", None),
        "state": ("sequencer_regs_state", None),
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
    "Moment", "cycle run_start enable abort acc_abort acc_abort_tag tag_valid tag correlating clean state "
    "end_request acq_enable track_enable")


class Inputs:
    """Inputs the stand-ins drive in one cycle."""

    def __init__(self):
        self.start = None  # (tag, timestamp), (tag, timestamp, kind, position) or with the epoch after
        self.end = None  # (tag, periods_done)
        self.dropped = False
        self.aborted = None  # tag
        self.run_started = 0
        self.slip = None  # (tag, period, bin)
        self.gap = None  # tag
        self.clip = None  # (tag, count)
        self.period = None  # (tag, miss)
        self.acc_dropped = None  # tag
        self.live_dropped = None  # tag
        self.release = None  # tag
        self.published = 0
        self.discarded = 0
        self.bus_error = 0
        self.fatal = 0
        self.busy = 0
        self.mem_rvalid = 0
        self.mem_rdata = 0


def epoch_of(out):
    """Epoch of the scrambler set in force in a cycle."""
    return spec.SCRAMBLE_CFG.field(out.capture_cfg["scramble"], "epoch")


class Resampler:
    """Chip numberer stand-in. Its period boundaries fall every `period` cycles from `latency` cycles
    after a run start, or `spacings` cycles apart in turn when that list is set. At a boundary it
    decides from the enable and the offered tag of that cycle, and it reports a start, an end or a
    drop, and the slip, gap and clip events it draws, exactly `report_delay` cycles later, as the
    real numberer does. An abort request closes the open capture
    and is answered with that capture's tag `abort_delay` cycles later, never before its start. An end
    request seen at a boundary ends the open capture there, with the periods it has done. A start
    carries the epoch of the set in force at its decision, and takes P as control does: from the set
    in force at the report when the epochs agree, else from the decision. A forced start without an
    epoch gets the one in force in its own cycle. The run-start beat comes at the first boundary and
    is reported a cycle later. It arms the run if control holds the run open then, and the run stays
    armed while it is open; captures start only in an armed run."""

    def __init__(self, bench, period=8, latency=4, report_delay=2, abort_delay=2):
        self.bench = bench
        self.period = period
        self.latency = latency
        self.report_delay = report_delay
        self.abort_delay = abort_delay
        self.spacings = None
        self.auto = True
        self.event_rate = 0.0
        self.forced = {}
        # Kind and keystream position of the capture decided at each boundary, by decision index
        self.plan = lambda index: (spec.PERIODIC, 0)
        self.rng = bench.rng
        self.reset()

    def reset(self):
        self.next_boundary = None
        self.boundary_at = None
        self.boundaries = 0
        self.beat_at = None
        self.armed = False
        self.capture = None
        self.dropping = 0
        self.pending = collections.defaultdict(dict)
        self.owned = {}  # tag -> cycle in which its end or abort is reported
        self.forced.clear()
        self.decisions = []  # (cycle, tag or None for a drop)
        self.starts = []  # (cycle of the report, tag)
        self.ends = []
        self.end_reports = {}  # tag -> cycle of its last end report
        self.drops = []
        self.aborted = []

    def _schedule(self, cycle, name, item):
        slot = self.pending[cycle]
        assert name not in slot, f"numberer stand-in: two {name} reports in cycle {cycle}"
        slot[name] = item

    def step(self, cycle, out, inputs):
        delay = self.report_delay
        for tag in [tag for tag, last in self.owned.items() if last < cycle]:
            del self.owned[tag]
        if self.capture is not None and self.capture["report"] == cycle:
            same = self.capture["epoch"] == epoch_of(out)
            self.capture["periods"] = out.capture_cfg["periods"] if same else self.capture["decided"]
        if out.abort:
            if self.capture is not None:
                report = max(cycle + self.abort_delay, self.capture["report"])
                self._schedule(report, "aborted", self.capture["tag"])
                self.owned[self.capture["tag"]] = report
            self.capture = None
            self.dropping = 0
        if out.run_start:
            assert self.capture is None, f"run start in cycle {cycle} while capture {self.capture} runs"
            self.next_boundary = cycle + self.latency
            self.beat_at = cycle + self.latency
            self.dropping = 0
        run_open = out.run_open if self.bench.has_run_open else 1
        if self.beat_at == cycle:
            self.armed = bool(run_open)
            self.beat_at = None
            self._schedule(cycle + 1, "run_started", 1)
        elif not run_open:
            self.armed = False
        boundary = self.auto and self.next_boundary == cycle
        if boundary:
            self.boundary_at = cycle
            spacing = self.spacings[self.boundaries % len(self.spacings)] if self.spacings else self.period
            self.boundaries += 1
            self.next_boundary += spacing
            if self.capture is not None:
                self.capture["done"] += 1
                if self.capture["done"] == self.capture["periods"] or out.end_request:
                    tag = self.capture["tag"]
                    self._schedule(cycle + delay, "end", (tag, self.capture["done"]))
                    self.owned[tag] = cycle + delay
                    self.capture = None
            elif self.dropping:
                self.dropping -= 1
            if self.capture is None and self.dropping == 0 and out.enable and not out.abort and (
                    self.armed or not self.bench.has_run_open):
                if out.tag_valid:
                    assert out.tag not in self.owned, (
                        f"cycle {cycle}: tag {out.tag} offered while the numberer still owns that capture")
                    kind, position = self.plan(len(self.decisions))
                    epoch = epoch_of(out)
                    self._schedule(cycle + delay, "start",
                                   (out.tag, self.rng.getrandbits(64), kind, position, epoch))
                    self.capture = {"tag": out.tag, "periods": None, "done": 0, "report": cycle + delay,
                                    "epoch": epoch, "decided": out.capture_cfg["periods"]}
                    self.owned[out.tag] = float("inf")
                    self.decisions.append((cycle, out.tag))
                else:
                    self._schedule(cycle + delay, "dropped", True)
                    self.dropping = out.capture_cfg["periods"]
                    self.decisions.append((cycle, None))
        if self.capture is not None and self.event_rate and not boundary:
            tag = self.capture["tag"]
            if self.rng.random() < self.event_rate:
                self._schedule(cycle + delay, "slip", (tag, self.capture["done"], self.rng.randrange(1024)))
            if self.rng.random() < self.event_rate:
                self._schedule(cycle + delay, "gap", tag)
            if self.rng.random() < self.event_rate:
                self._schedule(cycle + delay, "clip", (tag, self.rng.randrange(32)))
        reports = self.pending.pop(cycle, {})
        forced = self.forced.pop(cycle, None)
        if forced:
            for name, item in forced.items():
                reports[name] = item(out) if callable(item) else item
        for name, item in reports.items():
            setattr(inputs, name, item)
        if inputs.start is not None and len(inputs.start) < 5:
            kind, position = inputs.start[2:] if len(inputs.start) > 2 else (spec.PERIODIC, 0)
            inputs.start = (*inputs.start[:2], kind, position, epoch_of(out))
        if inputs.start is not None:
            self.starts.append((cycle, inputs.start[0]))
        if inputs.end is not None:
            self.ends.append((cycle, inputs.end[0]))
            self.end_reports[inputs.end[0]] = cycle
        if inputs.dropped:
            self.drops.append(cycle)
        if inputs.aborted is not None:
            self.aborted.append((cycle, inputs.aborted))


class Periods:
    """Stand-in for the tracking loops and the acquisition's bit-threshold decisions. Every capture
    period of the numberer stand-in holds the last chip of one tracking period, `offset` cycles after
    the period's first chip (offset 0 puts it on the capture period's last chip, as D = 0 does). While
    `active` is set, each tracking period whose last chip lies in a capture that took a context gives
    a decision, a miss when `miss(index)` says so, driven `latency` cycles after the chip's report
    cycle. `log` keeps (index, tag, miss) of every decision, `index` counting tracking periods."""

    def __init__(self, bench, latency=20, offset=0):
        self.bench = bench
        self.latency = latency
        self.offset = offset
        self.active = False
        self.miss = lambda index: False
        self.reset()

    def reset(self):
        self.pending = {}
        self.log = []
        self.index = 0
        self.last_boundary = None

    def step(self, cycle, owner_before, inputs):
        resampler = self.bench.resampler
        boundary = resampler.auto and resampler.boundary_at == cycle
        if boundary:
            self.last_boundary = cycle
        chip_end = False
        owner = None
        if self.offset == 0 and boundary:
            chip_end, owner = True, owner_before
        elif self.offset and self.last_boundary is not None and cycle == self.last_boundary + self.offset:
            chip_end, owner = True, (resampler.capture["tag"] if resampler.capture else None)
        if chip_end and self.active:
            miss = int(bool(self.miss(self.index)))
            if owner is not None:
                report = cycle + resampler.report_delay + self.latency
                assert report not in self.pending, f"two period decisions in cycle {report}"
                self.pending[report] = (owner, miss)
                self.log.append((self.index, owner, miss))
            self.index += 1
        decision = self.pending.pop(cycle, None)
        if decision is not None:
            inputs.period = decision


class Accumulator:
    """Two buffers: a capture start claims a clean one `latency` cycles after the numberer reported it.
    Like the real accumulator it keeps the capture it has open, accepted or dropped, so an abort of
    that capture closes it, and an abort that arrives before its capture's start makes it skip that
    start."""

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
        self.open_dropped = None
        self.dropped = []  # (cycle, tag)
        self.correlated = []  # (cycle, tag)
        self.cleared = []  # (cycle, tag) of aborted captures given a clear-only pass
        self.live = set()  # scrambled captures open at the numberer
        self.live_drops = set()  # scrambled captures whose result the live correlator drops
        self.held_clean = None  # force clean low while set
        self.drop_next = 0  # drop this many captures although a buffer is clean

    def ready(self, cycle):
        return cycle >= self.clear_cycles

    def scrambled(self, start):
        return len(start) > 2 and start[2] == spec.SCRAMBLED

    def clean(self):
        return self.held_clean is None and any(b["state"] == "clean" for b in self.buffers)

    def correlating(self):
        return any(b["state"] in ("corr", "clear") for b in self.buffers)

    def step(self, cycle, out, inputs):
        # A scrambled capture takes no buffer, and its record follows its end
        if inputs.start is not None and self.scrambled(inputs.start):
            self.live.add(inputs.start[0])
        elif inputs.start is not None:
            self.starts.append((cycle + self.latency, inputs.start[0]))
        if inputs.end is not None and inputs.end[0] in self.live:
            self.live.discard(inputs.end[0])
            if inputs.end[0] in self.live_drops:
                self.live_drops.discard(inputs.end[0])
            else:
                self.bench.readout.queue_release(cycle + self.correlate, inputs.end[0])
        elif inputs.end is not None:
            self.ends.append((cycle + self.latency, inputs.end[0]))
        if out.acc_abort["valid"]:
            self.aborts.append((cycle + self.abort_latency, out.acc_abort["tag"]))
        while self.aborts and self.aborts[0][0] <= cycle:
            _, tag = self.aborts.popleft()
            for buffer in self.buffers:
                if buffer["state"] == "acc" and buffer["tag"] == tag:
                    self.cleared.append((cycle, tag))
                    buffer.update(state="clear", left=self.clear_only, tag=None)
                    break
            else:
                if self.open_dropped == tag:
                    self.open_dropped = None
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
            if self.open_dropped == tag:
                self.open_dropped = None
            for buffer in self.buffers:
                if buffer["state"] == "acc" and buffer["tag"] == tag:
                    buffer.update(state="corr", left=self.correlate)
                    break
        while self.starts and self.starts[0][0] <= cycle:
            _, tag = self.starts.popleft()
            if tag in self.ignored:
                self.ignored.discard(tag)
                continue
            self.open_dropped = None
            for buffer in self.buffers:
                if buffer["state"] == "clean" and self.held_clean is None and not self.drop_next:
                    buffer.update(state="acc", tag=tag)
                    break
            else:
                self.drop_next = max(0, self.drop_next - 1)
                self.open_dropped = tag
                inputs.acc_dropped = tag
                self.dropped.append((cycle, tag))


class Readout:
    """Releases a context `delay` cycles after its correlation ends, one a cycle, unless stalled, and
    publishes the record `publish_delay` cycles after the release unless publication is stalled.
    Busy is high while it holds a record that is not yet published. Like the real readout, it never
    releases a context sooner than AFTER_END cycles after the numberer reported the capture's end,
    which is what lets the last period decision of a capture reach its context first."""

    AFTER_END = 34

    def __init__(self, bench, delay=6, publish_delay=3):
        self.bench = bench
        self.delay = delay
        self.publish_delay = publish_delay
        self.reset()

    def reset(self):
        self.queue = collections.deque()
        self.unpublished = collections.deque()
        self.stalled = False
        self.publish_stalled = False
        self.released = []
        self.published = []

    def queue_release(self, cycle, tag):
        earliest = self.bench.resampler.end_reports.get(tag, 0) + self.AFTER_END
        self.queue.append((max(cycle + self.delay, earliest), tag))

    def step(self, cycle, out, inputs):
        if not self.stalled and self.queue and self.queue[0][0] <= cycle:
            _, tag = self.queue.popleft()
            inputs.release = tag
            self.released.append((cycle, tag))
            self.unpublished.append((cycle + self.publish_delay, tag))
        if not self.publish_stalled and self.unpublished and self.unpublished[0][0] <= cycle:
            _, tag = self.unpublished.popleft()
            inputs.published = 1
            self.published.append((cycle, tag))
        inputs.busy = int(bool(self.queue or self.unpublished))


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
    """Context table and capture counters as the specification describes them. The unit registers the
    accumulator's drop marks, the resampler's clip counts and the acquisition's period decisions at
    its boundary, so those act one cycle after they are driven, and an aborted or dropped capture
    hands its own count of dropped captures on one cycle after its abort report or drop mark. A capture the accumulator dropped
    keeps its context for COOL_CYCLES after the numberer ended it, so that a period decision still
    on its way never reaches the next capture to take the tag. A start takes the capture set of its
    epoch: the set in force, or the last one in force under that epoch before a switch."""

    COOL_CYCLES = 40

    def __init__(self):
        self.reset()

    def reset(self):
        self.changed = True
        self.allocated = {}
        self.deaf = set()  # dropped by the accumulator, waiting for the numberer's end or abort
        self.started = 0
        self.dropped = 0
        self.dropped_since = 0
        self.slip_total = 0
        self.slip_last = 0
        self.published = 0
        self.released = 0
        self.late_clip = None
        self.late_drop = None
        self.late_live = None
        self.late_block = None
        self.late_adds = []  # (tag, count) that a drop adds to the context of the next record
        self.late_count = 0
        self.last_start = None
        self.follow = {}  # tag -> tag of the capture that started after it
        self.late_period = None
        self.late_hand = 0
        self.cooling = {}  # tag -> cycle in which its context is freed
        self.expected_abort = None
        self.abort_marks = []  # (cycle, tag) of accumulator aborts seen
        self.sets = {}  # epoch -> capture set last in force under it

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
        # The accumulator abort of this cycle answers the abort report of the cycle before
        mark = out.acc_abort
        expected = self.expected_abort
        assert bool(mark["valid"]) == (expected is not None) and (expected is None or mark["tag"] == expected), (
            f"cycle {cycle}: accumulator abort {mark}, expected tag {expected}")
        if mark["valid"]:
            self.abort_marks.append((cycle, mark["tag"]))

        self.sets[epoch_of(out)] = out.capture_cfg
        clip, self.late_clip = self.late_clip, inputs.clip
        drop_tag, self.late_drop = self.late_drop, inputs.acc_dropped
        live_tag, self.late_live = self.late_live, inputs.live_dropped
        decision, self.late_period = self.late_period, inputs.period
        start, end, aborted = inputs.start, inputs.end, inputs.aborted
        block, self.late_block = self.late_block, None
        self.changed = any(item is not None for item in (
            start, end, inputs.slip, inputs.gap, clip, drop_tag, live_tag, inputs.release, aborted, decision,
            block)) or inputs.dropped or bool(self.late_hand) or bool(self.cooling) or \
            bool(self.late_adds) or bool(self.late_count)

        free = {tag for tag, last in self.cooling.items() if last == cycle}
        for tag in free:
            del self.cooling[tag]
        handed_on, self.late_hand = self.late_hand, 0
        handed_on += self.late_count
        self.late_count = 0
        adds, self.late_adds = self.late_adds, []
        starting = start is not None and not (aborted is not None and start[0] == aborted)
        abort_hit = aborted is not None and (aborted in self.allocated or (start is not None and start[0] == aborted))

        def follower_of(tag):
            """The capture that started after `tag`, counting one that starts in this cycle."""
            if tag in self.follow:
                return self.follow[tag]
            return start[0] if starting and self.last_start == tag else None

        drop_hit = drop_tag is not None and drop_tag in self.allocated and drop_tag not in self.deaf
        live_hit = live_tag is not None and live_tag in self.allocated and live_tag not in self.deaf
        dropping = {tag for tag, hit in ((drop_tag, drop_hit), (live_tag, live_hit)) if hit}
        # Every drop counts in the record of the capture that started after the dropped one, a cycle
        # later, or in the next start's when none has started yet
        for tag in (drop_tag if drop_hit else None, live_tag if live_hit else None):
            if tag is None:
                continue
            follower = follower_of(tag)
            if follower is not None:
                self.late_adds.append((follower, 1 + self.allocated[tag]["dropped_before"]))
            else:
                self.late_count += 1
                self.late_hand += self.allocated[tag]["dropped_before"]
            if self.allocated[tag]["ended"] or (end is not None and end[0] == tag):
                self.cooling[tag] = cycle + self.COOL_CYCLES
        deafen = drop_tag if drop_hit else None
        deafen_live = live_tag if live_hit else None
        # A count that reaches a capture dropped meanwhile moves on to that capture's follower
        for tag, amount in adds:
            held = tag in self.allocated and not (abort_hit and aborted == tag)
            if held and tag not in self.deaf and tag not in dropping:
                status = self.allocated[tag]
                status["dropped_before"] = self._sat(status["dropped_before"] + amount, 16)
            elif held and follower_of(tag) is not None:
                self.late_adds.append((follower_of(tag), amount))
            else:
                self.late_hand += amount
        if end is not None and end[0] in self.deaf and end[0] not in self.cooling:
            self.cooling[end[0]] = cycle + self.COOL_CYCLES
        abort_of_start = aborted is not None and start is not None and start[0] == aborted
        self.expected_abort = None
        if aborted is not None and (aborted in self.allocated or abort_of_start):
            free.add(aborted)
            self.expected_abort = aborted
            if aborted in self.allocated and aborted not in self.deaf and not (drop_hit and drop_tag == aborted) \
                    and not (live_hit and live_tag == aborted):
                self.late_hand += self.allocated[aborted]["dropped_before"]
        if inputs.release is not None:
            self.released += 1
            if inputs.release in self.allocated:
                free.add(inputs.release)
        if inputs.dropped:
            handed_on += 1
        pending = self._sat(self.dropped_since + handed_on, 16)
        self.dropped += int(drop_hit) + int(live_hit) + int(inputs.dropped)

        live = {tag for tag in self.allocated if tag not in self.deaf}
        if block is not None and block[0] in self.allocated:
            self.allocated[block[0]]["ks_block"] = block[1]
        if start is not None:
            tag, timestamp = start[:2]
            kind, position, epoch = start[2:]
            assert tag not in self.allocated, f"cycle {cycle}: start on allocated tag {tag}"
            self.allocated[tag] = {
                "sequence_number": self.started & 0xFFFFFFFF, "timestamp": timestamp, "periods_done": 0,
                "slip_count": 0, "clip_count": 0, "dropped_before": pending,
                "missed_periods": 0, "miss_run": 0, "lock_lost": 0, "sample_gap": 0, "ended": 0,
                "kind": kind, "ks_block": 0, "ks_bit": position % 128 if kind == spec.SCRAMBLED else 0,
            }
            live.add(tag)
            if not abort_of_start:
                if self.last_start is not None:
                    self.follow[self.last_start] = tag
                self.follow.pop(tag, None)
                self.last_start = tag
            # The block is the counter of the start's set plus the position's block, mod 2^128,
            # and lands a cycle after the start
            if kind == spec.SCRAMBLED:
                counter = spec.SCRAMBLE_CFG.field(self.sets[epoch]["scramble"], "counter")
                self.late_block = (tag, (counter + (position >> 7)) % (1 << 128))
        # While an end request for a lost lock is out, the capture still open carries the flag
        if out.end_request:
            for tag in live:
                if not self.allocated[tag]["ended"]:
                    self.allocated[tag]["lock_lost"] = 1
                    self.changed = True
        if start is not None or inputs.dropped:
            self.started += 1
        self.dropped_since = 0 if start is not None and not abort_of_start else pending
        if end is not None and end[0] in live:
            status = self.allocated[end[0]]
            status["periods_done"] = end[1]
            status["ended"] = 1
        if inputs.slip is not None:
            tag, period, bin_index = inputs.slip
            self.slip_total += 1
            self.slip_last = (period << 10) | bin_index
            if tag in live:
                status = self.allocated[tag]
                status["slip_count"] = self._sat(status["slip_count"] + 1, 16)
        if inputs.gap is not None and inputs.gap in live:
            self.allocated[inputs.gap]["sample_gap"] = 1
        if clip is not None and clip[0] in live:
            status = self.allocated[clip[0]]
            status["clip_count"] = self._sat(status["clip_count"] + clip[1], 32)
        # A decision counts in its context until the release, never in the start cycle of a capture
        if decision is not None and decision[0] in live and (start is None or start[0] != decision[0]):
            status = self.allocated[decision[0]]
            status["missed_periods"] = self._sat(status["missed_periods"] + decision[1], 15)
            status["miss_run"] = decision[1]
        for tag in free:
            self.allocated.pop(tag, None)
            self.deaf.discard(tag)
        if deafen is not None and deafen not in free:
            self.deaf.add(deafen)
        if deafen_live is not None and deafen_live not in free:
            self.deaf.add(deafen_live)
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
        self.periods = Periods(self)
        self.accumulator = Accumulator(self)
        self.readout = Readout(self)
        self.memory = CodeMemory(self)
        self.model = ContextModel()
        self.cycle_axil = CycleAxil(self)
        self.check_model = True
        self.check_time = True
        self.stats = spec.INGRESS_STATS.pack()
        self.acquisition_lock = 0
        self.carrier_lock = 0
        self.code_lock = 0
        self.acq_status = spec.ACQ_STATUS.pack()
        self.track_status = spec.TRACK_STATUS.pack()
        self.readout_flags = {"discarded": 0, "bus_error": 0, "fatal": 0}
        self.keystream_ready = 1
        self.run_period = 0
        self.producer = 0
        self.stride_in_force = 0
        self.trace = []  # (cycle, Outputs, Inputs)
        self.history = []  # one Moment a cycle
        self.keep_trace = True
        self.hooks = []
        self._driven = {}
        self._held_tags = {}
        self.cycle_event = Event()
        self.axil = None
        # The run-open and run-start-beat ports are absent from designs before the run arming
        self.has_run_open = hasattr(dut, "control_resampler_run_open")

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
        self.stride_in_force = 0
        self._held_tags.clear()
        self.resampler.reset()
        self.periods.reset()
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

    def _held_tag(self, name, tag):
        """Tag field of a decision or release bus. Like the acquisition's and the readout's registers,
        it keeps the last valid tag while valid is low."""
        if tag is not None:
            self._held_tags[name] = tag
        return self._held_tags.get(name, 0)

    def _drive(self, inputs):
        dut = self.dut
        start = inputs.start
        kind, position, epoch = start[2:] if start is not None else (spec.PERIODIC, 0, 0)
        self._set("resampler_control_start", spec.CAPTURE_START.pack(
            valid=int(start is not None), tag=start[0] if start else 0, timestamp=start[1] if start else 0,
            kind=kind, epoch=epoch, position=position))
        self._set("livecorr_control_dropped", spec.CAPTURE_MARK.pack(
            valid=int(inputs.live_dropped is not None), tag=inputs.live_dropped or 0))
        self._set("resampler_control_next_kind", self.resampler.plan(len(self.resampler.decisions))[0])
        self._set("resampler_control_run_period", self.run_period)
        self._set("keystream_control_ready", self.keystream_ready)
        end = inputs.end
        self._set("resampler_control_end", spec.CAPTURE_END.pack(
            valid=int(end is not None), tag=end[0] if end else 0, periods_done=end[1] if end else 0))
        self._set("resampler_control_dropped", spec.CAPTURE_MARK.pack(valid=int(inputs.dropped)))
        self._set("resampler_control_aborted", spec.CAPTURE_MARK.pack(
            valid=int(inputs.aborted is not None), tag=inputs.aborted or 0))
        if self.has_run_open:
            self._set("resampler_control_run_started", inputs.run_started)
        slip = inputs.slip
        self._set("resampler_control_slip", spec.CAPTURE_SLIP.pack(
            valid=int(slip is not None), tag=slip[0] if slip else 0, period=slip[1] if slip else 0,
            bin=slip[2] if slip else 0))
        self._set("resampler_control_gap", spec.CAPTURE_MARK.pack(
            valid=int(inputs.gap is not None), tag=inputs.gap or 0))
        clip = inputs.clip
        self._set("resampler_control_clip", spec.CAPTURE_CLIP.pack(
            valid=int(clip is not None), tag=clip[0] if clip else 0, count=clip[1] if clip else 0))
        period = inputs.period
        self._set("acquisition_control_period", spec.PERIOD_DECISION.pack(
            valid=int(period is not None),
            in_capture=int(period[3]) if period and len(period) > 3 else 1,
            tag=self._held_tag("period", period[0] if period else None),
            miss=period[1] if period else 0, run_period_low=period[2] if period and len(period) > 2 else 0))
        self._set("accumulator_control_dropped", spec.CAPTURE_MARK.pack(
            valid=int(inputs.acc_dropped is not None), tag=inputs.acc_dropped or 0))
        self._set("readout_control_release", spec.CAPTURE_MARK.pack(
            valid=int(inputs.release is not None), tag=self._held_tag("release", inputs.release)))
        self._set("readout_control_published", inputs.published)
        self._set("readout_control_discarded", inputs.discarded)
        self._set("readout_control_bus_error", inputs.bus_error)
        self._set("readout_control_fatal", inputs.fatal)
        self._set("readout_control_busy", inputs.busy)
        self._set("readout_control_producer", self.producer)
        self._set("codegen_control_mem_rvalid", inputs.mem_rvalid)
        self._set("codegen_control_mem_rdata", inputs.mem_rdata)
        self._set("ingress_control_stats", self.stats)
        self._set("acquisition_control_lock", self.acquisition_lock)
        self._set("tracking_control_carrier_lock", self.carrier_lock)
        self._set("tracking_control_code_lock", self.code_lock)
        self._set("acquisition_control_status", self.acq_status)
        self._set("tracking_control_status", self.track_status)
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
            owner_before = self.resampler.capture["tag"] if self.resampler.capture else None
            self.resampler.step(cycle, out, inputs)
            self.periods.step(cycle, owner_before, inputs)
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
                                       out.acc_abort["tag"], out.tag_valid, out.tag,
                                       int(self.accumulator.correlating()), int(self.accumulator.clean()),
                                       out.state, out.end_request, out.acq_enable, out.track_enable))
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

    async def _bounded(self, access, what):
        try:
            return await with_timeout(access, ACCESS_LIMIT_CYCLES * CLOCK_PERIOD_NS, "ns")
        except SimTimeoutError:
            raise AssertionError(f"watchdog: {what} got no response in {ACCESS_LIMIT_CYCLES} cycles") from None

    # Register access through cocotbext-axi, or through the cycle-exact driver without it
    async def write(self, target, data, expect=spec.OKAY):
        offset = spec.addr(target) if isinstance(target, str) else target
        what = f"write {target}"
        if self.axil is None:
            resp = (await self._bounded(self.cycle_axil.write(offset, data), what))["resp"]
        else:
            response = await self._bounded(self.axil.write(offset, int(data).to_bytes(4, "little")), what)
            resp = int(response.resp)
        assert resp == expect, f"write {target} = {data:#x}: response {resp}, expected {expect}"
        return resp

    async def write_at(self, target, data, dispatch, expect=spec.OKAY):
        """Write so that the register file serves the write in cycle `dispatch`."""
        assert self.axil is None, "cycle-exact writes need the bench without the cocotbext master"
        await self.until(lambda: self.cycle >= dispatch - 2, max(0, dispatch - self.cycle) + 2, "dispatch")
        assert self.cycle == dispatch - 2, f"too late for a write served in cycle {dispatch}"
        offset = spec.addr(target) if isinstance(target, str) else target
        operation = self.cycle_axil.submit("write", offset, data)
        await operation["event"].wait()
        assert operation["handshake"] + 1 == dispatch, "write not served in the planned cycle"
        assert operation["resp"] == expect, f"write {target}: response {operation['resp']}, expected {expect}"

    async def write_lanes(self, target, data, first, last, expect=spec.OKAY):
        """Write byte lanes first..last only, so wstrb covers just those lanes."""
        offset = spec.addr(target) if isinstance(target, str) else target
        payload = bytes((data >> (8 * lane)) & 0xFF for lane in range(first, last + 1))
        response = await self._bounded(self.axil.write(offset + first, payload), f"write {target}")
        resp = int(response.resp)
        assert resp == expect, f"write {target} lanes {first}..{last}: response {resp}, expected {expect}"

    async def read(self, target, expect=spec.OKAY):
        offset = spec.addr(target) if isinstance(target, str) else target
        what = f"read {target}"
        if self.axil is None:
            operation = await self._bounded(self.cycle_axil.read(offset), what)
            resp, data = operation["resp"], operation["rdata"]
        else:
            response = await self._bounded(self.axil.read(offset, 4), what)
            resp, data = int(response.resp), int.from_bytes(response.data, "little")
        assert resp == expect, f"read {target}: response {resp}, expected {expect}"
        return data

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
        stride = stride if stride is not None else spec.record_bytes(n, k, fmt)
        await self.write("RING_STRIDE", stride)
        if commit:
            # The commit checks the stride in force, so a larger stride goes in with the same write.
            # A smaller one follows the commit, because a combined write is also checked against
            # the record committed before it, which the stride in force holds.
            if stride > self.stride_in_force:
                await self.ctrl(spec.COMMIT | spec.RING_INIT)
            else:
                await self.ctrl(spec.COMMIT)
                if stride < self.stride_in_force:
                    await self.ctrl(spec.RING_INIT)
            self.stride_in_force = stride
            status = await self.status()
            assert not status & spec.COMMIT_ERROR, f"valid configuration refused, STATUS {status:#x}"

    def starts_between(self, first, last):
        return [tag for cycle, tag in self.resampler.starts if first <= cycle <= last]
