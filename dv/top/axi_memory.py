"""AXI4 write slave and system memory behind the record master."""

import math
from dataclasses import dataclass, field

from registers import OKAY

BEAT_BYTES = 16
PAGE_BYTES = 4096
MAX_OUTSTANDING = 16

# A B response this many cycles after WLAST counts as backpressure on B
LATE_B_CYCLES = 16


class AxiProtocolError(AssertionError):
    pass


@dataclass
class Burst:
    number: int
    id: int
    address: int
    beats: int
    aw_cycle: int
    data: list = field(default_factory=list)
    last_w_cycle: int = -1
    # Edge of the burst's last W beat, also when W ran ahead of AW
    w_done_cycle: int = -1
    eligible_cycle: int = -1
    b_cycle: int = -1
    resp: int = OKAY
    hold: bool = False

    @property
    def end(self):
        return self.address + BEAT_BYTES * self.beats


class ReadyPattern:
    """Ready for one channel: always, random with a probability, or a quota per block.

    With a quota, every block of `block` cycles holds exactly `quota` ready cycles at random
    places, so any window of W cycles holds at least (W // block - 1) * quota of them.
    """

    def __init__(self, rng, probability=1.0, quota=None, block=64):
        self.rng = rng
        self.probability = probability
        self.quota = quota
        self.block = block
        self.plan = []
        self.stalled_until = -1

    @classmethod
    def for_fraction(cls, rng, fraction, window=1024, block=64, margin=1):
        """A quota that gives at least `fraction` of every `window` cycles."""
        blocks = window // block - 1
        quota = min(block, math.ceil(fraction * window / blocks) + margin)
        return cls(rng, quota=quota, block=block)

    def stall(self, until_cycle):
        self.stalled_until = until_cycle

    def next(self, cycle):
        if cycle <= self.stalled_until:
            return 0
        if self.quota is None:
            return int(self.probability >= 1.0 or self.rng.random() < self.probability)
        if not self.plan:
            slots = [0] * self.block
            for position in self.rng.sample(range(self.block), self.quota):
                slots[position] = 1
            self.plan = slots
        return self.plan.pop()


class AxiWriteMemory:
    """Takes AW and W under backpressure, answers B after a latency, lands data on OKAY.

    Data land in memory in the cycle of their B handshake, as an interconnect may hold a
    write until then. A header written and answered out of order with another header of the
    same slot therefore shows in memory in B order, which is what exposes an overtaken stub.
    respond(burst) picks the response, hold(burst) keeps a response back until released.
    """

    def __init__(self, rng):
        self.rng = rng
        self.aw_ready = ReadyPattern(rng)
        self.w_ready = ReadyPattern(rng)
        self.b_ready_latency = (0, 0)
        # Count the B latency from the last W beat even when AW came later. Off, a burst whose W
        # ran ahead counts it from its AW handshake.
        self.b_from_last_w = False
        self.reorder = False
        self.respond = lambda burst: OKAY
        self.hold = lambda burst: False
        self.allowed = []  # (start, end) address ranges the master may write
        self.memory = {}
        self.backpressure = {"AW stalled": 0, "W stalled": 0, "B late": 0, "B out of order": 0}
        self.reset()

    # State
    def reset(self):
        """The interconnect is reset with the block, so every burst in flight is abandoned."""
        self.issued = 0
        self.awaiting_w = []
        self.early_w = []
        self.early_w_cycles = []
        self.current_w = []
        self.pending_b = []
        self.presenting = None
        self.outstanding = {}
        self.done = []
        self.aw_ready_q = 0
        self.w_ready_q = 0
        self.bvalid_q = 0

    def read(self, address, length):
        out = bytearray()
        for offset in range(0, length, BEAT_BYTES):
            out += self.memory.get(address + offset, bytes(BEAT_BYTES))
        return bytes(out[:length])

    def outstanding_overlapping(self, start, end):
        return [burst for burst in self.outstanding.values() if burst.address < end and burst.end > start]

    def release(self, predicate=lambda burst: True):
        for burst in self.pending_b + self.awaiting_w:
            if predicate(burst):
                burst.hold = False

    # Checks
    def _fail(self, message):
        raise AxiProtocolError(message)

    def _check_aw(self, dut, burst, cycle):
        size = int(dut.m_axi_awsize.value)
        kind = int(dut.m_axi_awburst.value)
        if size != 4 or kind != 1:
            self._fail(f"cycle {cycle}: burst {burst.number} has awsize {size} awburst {kind}")
        if burst.beats > 16:
            self._fail(f"cycle {cycle}: burst {burst.number} of {burst.beats} beats")
        if burst.address % BEAT_BYTES:
            self._fail(f"cycle {cycle}: burst {burst.number} at unaligned address {burst.address:#x}")
        if burst.address // PAGE_BYTES != (burst.end - 1) // PAGE_BYTES:
            self._fail(f"cycle {cycle}: burst {burst.number} at {burst.address:#x} crosses 4 KB")
        fixed = (int(dut.m_axi_awlock.value), int(dut.m_axi_awcache.value), int(dut.m_axi_awprot.value),
                 int(dut.m_axi_awqos.value))
        if fixed != (0, 3, 0, 0):
            self._fail(f"cycle {cycle}: burst {burst.number} lock/cache/prot/qos {fixed}")
        if burst.id != burst.number % 16:
            self._fail(f"cycle {cycle}: burst {burst.number} has ID {burst.id}, expected {burst.number % 16}")
        if burst.id in self.outstanding:
            self._fail(f"cycle {cycle}: ID {burst.id} reused while burst {self.outstanding[burst.id].number} is outstanding")
        if len(self.outstanding) >= MAX_OUTSTANDING:
            self._fail(f"cycle {cycle}: a 17th burst outstanding")
        if self.allowed and not any(start <= burst.address and burst.end <= end for start, end in self.allowed):
            self._fail(f"cycle {cycle}: burst {burst.number} writes {burst.address:#x}..{burst.end:#x} outside the ring")

    # Cycle behaviour
    def sample(self, dut, cycle):
        """Transfers completed at this edge, from the values seen at it."""
        if not self.aw_ready_q and int(dut.m_axi_awvalid.value):
            self.backpressure["AW stalled"] += 1
        if not self.w_ready_q and int(dut.m_axi_wvalid.value):
            self.backpressure["W stalled"] += 1
        if self.aw_ready_q and int(dut.m_axi_awvalid.value):
            burst = Burst(self.issued, int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value),
                          int(dut.m_axi_awlen.value) + 1, cycle)
            self._check_aw(dut, burst, cycle)
            burst.hold = self.hold(burst)
            self.issued += 1
            self.outstanding[burst.id] = burst
            self.awaiting_w.append(burst)
            while self.early_w and self.awaiting_w:
                self._attach(self.awaiting_w[0], self.early_w.pop(0), cycle, self.early_w_cycles.pop(0))

        if self.w_ready_q and int(dut.m_axi_wvalid.value):
            strobe = int(dut.m_axi_wstrb.value)
            if strobe != 0xFFFF:
                self._fail(f"cycle {cycle}: W beat with strobe {strobe:#06x}")
            beat = (int(dut.m_axi_wdata.value).to_bytes(BEAT_BYTES, "little"), int(dut.m_axi_wlast.value))
            self.current_w.append(beat)
            if beat[1] or (self.awaiting_w and len(self.current_w) == self.awaiting_w[0].beats):
                beats, self.current_w = self.current_w, []
                if self.awaiting_w:
                    self._attach(self.awaiting_w[0], beats, cycle)
                else:
                    self.early_w.append(beats)
                    self.early_w_cycles.append(cycle)
                    if len(self.early_w) > MAX_OUTSTANDING:
                        self._fail(f"cycle {cycle}: W runs far ahead of AW")

        if self.bvalid_q and int(dut.m_axi_bready.value):
            self._complete(self.presenting, cycle)
            self.presenting = None

    def _attach(self, burst, beats, cycle, w_done_cycle=None):
        if len(beats) != burst.beats or any(last != (index == burst.beats - 1) for index, (_, last) in enumerate(beats)):
            lasts = [last for _, last in beats]
            self._fail(f"cycle {cycle}: burst {burst.number} of {burst.beats} beats got {len(beats)} W beats, wlast {lasts}")
        self.awaiting_w.remove(burst)
        burst.data = [data for data, _ in beats]
        burst.last_w_cycle = cycle
        burst.w_done_cycle = cycle if w_done_cycle is None else w_done_cycle
        low, high = self.b_ready_latency
        burst.eligible_cycle = (burst.w_done_cycle if self.b_from_last_w else cycle) + self.rng.randint(low, high)
        burst.resp = self.respond(burst)
        self.pending_b.append(burst)

    def _complete(self, burst, cycle):
        burst.b_cycle = cycle
        if cycle - burst.last_w_cycle >= LATE_B_CYCLES:
            self.backpressure["B late"] += 1
        if any(other.number < burst.number for other in self.outstanding.values()):
            self.backpressure["B out of order"] += 1
        del self.outstanding[burst.id]
        if burst.resp == OKAY:
            for index, data in enumerate(burst.data):
                self.memory[burst.address + BEAT_BYTES * index] = data
        self.done.append(burst)

    def drive(self, dut, cycle):
        """Values for the next edge."""
        self.aw_ready_q = self.aw_ready.next(cycle + 1)
        self.w_ready_q = self.w_ready.next(cycle + 1)
        dut.m_axi_awready.value = self.aw_ready_q
        dut.m_axi_wready.value = self.w_ready_q
        if self.presenting is None:
            ready = [burst for burst in self.pending_b if burst.eligible_cycle <= cycle and not burst.hold]
            if ready:
                self.presenting = self.rng.choice(ready) if self.reorder else ready[0]
                self.pending_b.remove(self.presenting)
                dut.m_axi_bid.value = self.presenting.id
                dut.m_axi_bresp.value = self.presenting.resp
        self.bvalid_q = int(self.presenting is not None)
        dut.m_axi_bvalid.value = self.bvalid_q

    def idle(self):
        return not (self.outstanding or self.early_w or self.current_w or self.presenting)

