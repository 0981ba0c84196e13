"""AXI4 write slave with backpressure, reordered B responses and error injection."""

OKAY, SLVERR, DECERR = 0, 2, 3
PAGE = 4096


class Burst:
    def __init__(self, burst_id, addr, length, number):
        self.id = burst_id
        self.addr = addr
        self.length = length
        self.number = number
        self.data = []
        self.resp = OKAY
        self.ready_at = None
        self.slot = None
        self.header = False
        self.capture = None


class AxiWriteSlave:
    """W may lead AW, B responses come after a random latency and in random order across IDs,
    and a burst reaches memory only with an OKAY response. Every burst is checked against the
    master's rules as it arrives."""

    def __init__(self, rng, classify, respond):
        """classify(burst) sets burst.slot, .header and .capture and checks the address;
        respond(burst) gives the response code."""
        self.rng = rng
        self.classify = classify
        self.respond = respond
        self.memory = {}
        self.aw_ready_prob = 1.0
        self.w_ready_prob = 1.0
        # A callable of the cycle giving wready, in place of w_ready_prob when set
        self.w_ready_pattern = None
        self.b_delay = (0, 0)
        self.slow_prob = 0.0
        self.slow_delay = (200, 400)
        self.reorder = False
        self.reset()

    def reset(self):
        """The interconnect is reset with the block: bursts in flight are abandoned."""
        self.issued = 0
        self.waiting_w = []       # bursts whose AW came, in order, W still incomplete
        self.w_ahead = []         # complete W bursts that arrived before their AW
        self.w_lead_max = 0
        self.w_current = []
        self.responses = []       # complete bursts waiting for their B
        self.presenting = None
        self.outstanding = {}     # id -> burst, from AW to B
        self.errors = []
        self.aw_ready = 0
        self.w_ready = 0

    def slot_outstanding(self, slot):
        return [b for b in self.outstanding.values() if b.slot == slot]

    def drive(self, dut, cycle):
        """Values for the coming clock edge."""
        self.aw_ready = int(self.rng.random() < self.aw_ready_prob)
        if self.w_ready_pattern is None:
            self.w_ready = int(self.rng.random() < self.w_ready_prob)
        else:
            self.w_ready = int(self.w_ready_pattern(cycle))
        dut.m_axi_awready.value = self.aw_ready
        dut.m_axi_wready.value = self.w_ready
        if self.presenting is None:
            ready = [b for b in self.responses if b.ready_at <= cycle]
            if ready:
                self.presenting = self.rng.choice(ready) if self.reorder else ready[0]
        if self.presenting is not None:
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bid.value = self.presenting.id
            dut.m_axi_bresp.value = self.presenting.resp
        else:
            dut.m_axi_bvalid.value = 0

    def sample(self, dut, cycle):
        """Transfers that the coming edge completes; returns the B response sent, if any."""
        sent = None
        if int(dut.m_axi_awvalid.value) and self.aw_ready:
            self._take_aw(dut, cycle)
        if int(dut.m_axi_wvalid.value) and self.w_ready:
            self._take_w(dut, cycle)
        if self.presenting is not None and int(dut.m_axi_bready.value):
            sent = self.presenting
            self.responses.remove(sent)
            del self.outstanding[sent.id]
            if sent.resp == OKAY:
                for beat, data in enumerate(sent.data):
                    self.memory[sent.addr + 16 * beat] = data
            self.presenting = None
        return sent

    def _check(self, condition, message):
        if not condition:
            self.errors.append(message)

    def _take_aw(self, dut, cycle):
        burst_id = int(dut.m_axi_awid.value)
        addr = int(dut.m_axi_awaddr.value)
        length = int(dut.m_axi_awlen.value) + 1
        burst = Burst(burst_id, addr, length, self.issued)
        self._check(int(dut.m_axi_awsize.value) == 4, f"awsize {int(dut.m_axi_awsize.value)}")
        self._check(int(dut.m_axi_awburst.value) == 1, "awburst not INCR")
        self._check(int(dut.m_axi_awcache.value) == 0b0011, "awcache not 0011")
        self._check(int(dut.m_axi_awlock.value) == 0 and int(dut.m_axi_awprot.value) == 0
                    and int(dut.m_axi_awqos.value) == 0, "awlock, awprot or awqos not zero")
        self._check(length <= 16, f"burst of {length} beats")
        self._check(addr % 16 == 0, f"unaligned address {addr:#x}")
        self._check(addr // PAGE == (addr + 16 * length - 1) // PAGE,
                    f"burst {addr:#x}+{length} crosses 4 KB")
        self._check(burst_id not in self.outstanding, f"ID {burst_id} reused while outstanding")
        self._check(burst_id == self.issued % 16, f"ID {burst_id} at issue position {self.issued}")
        self.issued += 1
        self.classify(burst)
        self.outstanding[burst_id] = burst
        if self.w_ahead:
            self._complete(burst, self.w_ahead.pop(0), cycle)
        else:
            self.waiting_w.append(burst)

    def _take_w(self, dut, cycle):
        self._check(int(dut.m_axi_wstrb.value) == (1 << 16) - 1, "partial write strobes")
        self.w_current.append(int(dut.m_axi_wdata.value))
        if int(dut.m_axi_wlast.value):
            beats, self.w_current = self.w_current, []
            if self.waiting_w:
                self._complete(self.waiting_w.pop(0), beats, cycle)
            else:
                self.w_ahead.append(beats)
                self.w_lead_max = max(self.w_lead_max, len(self.w_ahead))
        elif self.waiting_w:
            self._check(len(self.w_current) < self.waiting_w[0].length,
                        "W burst longer than its AW")

    def _complete(self, burst, beats, cycle):
        self._check(len(beats) == burst.length,
                    f"W burst of {len(beats)} beats for AW of {burst.length}")
        burst.data = beats
        burst.resp = self.respond(burst)
        delay = self.slow_delay if self.rng.random() < self.slow_prob else self.b_delay
        burst.ready_at = cycle + self.rng.randint(*delay) + getattr(burst, "hold", 0)
        self.responses.append(burst)
