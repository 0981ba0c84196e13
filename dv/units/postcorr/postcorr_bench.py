"""Testbench for tbs_postcorr: stand-ins for the accumulator's read port, the two code stream
engines and the live correlator's result bank, a tap sink with backpressure, and a scoreboard
fed by postcorr_model."""

import bisect
import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, SimTimeoutError, Timer

import postcorr_model as model

CLOCK_PERIOD_NS = 2.778
ACC_READ_LATENCY = 3
LANES = 128
CONTEXTS = 8
BIN_MAX = (1 << (model.BIN_W - 1)) - 1
BIN_MIN = -(1 << (model.BIN_W - 1))
# Largest bin the specification allows: 511 x 65,536 periods
BIN_PHYSICAL = 511 * 65536
# A pass end may wait for the holding bank to drain, and the bank drains one pair a cycle once
# the tap stream moves again, so every idle cycle inside a job must follow a refused tap
# transfer by at most a bank's worth of pairs and the pipeline.
STALL_WINDOW = LANES // 2 + 24
LIVE_TAPS = 64


def ceil_div(a, b):
    return -(-a // b)


class Job:
    """One buffer handed to the post-correlator, with what it must produce."""

    serial = 0

    def __init__(self, buffer, tag, length, slots, floor_flags, bank, clear_only=False):
        Job.serial += 1
        self.serial = Job.serial
        self.buffer = buffer
        self.tag = tag
        self.length = length
        self.slots = slots
        self.floor_flags = floor_flags
        self.bank = bank
        self.clear_only = clear_only
        self.reads = []  # (cycle, pair, clear)
        self.offer_at = 0  # earliest cycle of the offer, the capture's end
        # Cycle of the capture's last chip where a test gives it, else the offer stands for it
        self.last_chip = None
        # The offer found the job's buffer still held, which the accumulator never allows
        self.buffer_waited = False
        self.end_cycle = None
        self.take_cycle = None
        self.release_cycle = None
        self.expected = [] if clear_only else self._expected_transfers()
        self.received = 0

    @property
    def codes(self):
        return len(self.slots)

    @property
    def pairs(self):
        return ceil_div(self.length, 2)

    @property
    def passes(self):
        return ceil_div(self.length, LANES)

    def context(self):
        floor_bits = sum(1 << k for k, flag in enumerate(self.floor_flags) if flag)
        return model.pack_capture_cfg(code_length=self.length, code_count=max(1, self.codes),
                                      periods=1, floor_removal=floor_bits)

    def _expected_transfers(self):
        transfers = []
        for k, slot in enumerate(self.slots):
            chips = slot.chips(self.length)
            taps, applied = model.expected_code(self.bank, chips, self.floor_flags[k])
            count = self.pairs
            for m in range(count):
                lower = 2 * m
                upper = lower + 1 < self.length
                transfers.append({
                    "index": lower,
                    "upper_valid": int(upper),
                    "code": k,
                    "code_last": int(m == count - 1),
                    "capture_last": int(m == count - 1 and k == self.codes - 1),
                    "floor_applied": int(applied),
                    "scrambled": 0,
                    "tag": self.tag,
                    "ontime": [(taps["on_i"][lower], taps["on_q"][lower]),
                               (taps["on_i"][lower + 1], taps["on_q"][lower + 1]) if upper else None],
                    "midchip": [(taps["mid_i"][lower], taps["mid_q"][lower]),
                                (taps["mid_i"][lower + 1], taps["mid_q"][lower + 1]) if upper else None],
                })
        return transfers


class ScrambledJob:
    """A scrambled capture's result bank: 64 on-time and 64 mid-chip taps that the live
    correlator offers a few cycles after the capture's end, and that must leave as one code.

    Job pending is high from `pending_latency` cycles after the capture's last chip until the
    job is offered. The bank is taken, or the capture dropped for a held bank, `decide_latency`
    cycles after the last chip (at the offer unless given), and a dropped capture lowers pending
    in the next cycle, or at the offer if that comes first. `drop` drops it whatever the bank."""

    serial = 0
    clear_only = False

    def __init__(self, tag, end_cycle, latency, taps, pending_latency=1, decide_latency=None,
                 drop=False):
        ScrambledJob.serial += 1
        self.serial = ScrambledJob.serial
        self.tag = tag
        self.end_cycle = end_cycle
        self.offer_at = end_cycle + latency
        self.pending_at = end_cycle + pending_latency
        self.decide_at = self.offer_at if decide_latency is None else end_cycle + decide_latency
        self.force_drop = drop
        self.taps = taps  # rail -> 64 values
        self.length = LIVE_TAPS
        self.reads = []  # (cycle, pair)
        self.take_cycle = None
        self.release_cycle = None
        self.dropped = False
        self.received = 0
        self.expected = []
        for pair in range(LIVE_TAPS // 2):
            lower = 2 * pair
            last = int(pair == LIVE_TAPS // 2 - 1)
            self.expected.append({
                "index": lower, "upper_valid": 1, "code": 0, "code_last": last,
                "capture_last": last, "floor_applied": 0, "scrambled": 1, "tag": tag,
                "ontime": [(taps["on_i"][lower], taps["on_q"][lower]),
                           (taps["on_i"][lower + 1], taps["on_q"][lower + 1])],
                "midchip": [(taps["mid_i"][lower], taps["mid_q"][lower]),
                            (taps["mid_i"][lower + 1], taps["mid_q"][lower + 1])],
            })

    @property
    def pending_until(self):
        """First cycle in which pending is low again."""
        if self.dropped:
            return min(self.decide_at + 1, self.offer_at)
        return self.offer_at

    def read(self, pair):
        words = []
        for prefix in ("on", "mid"):
            words.append(model.pack_tap_pair(
                *[(self.taps[f"{prefix}_i"][t], self.taps[f"{prefix}_q"][t])
                  for t in (2 * pair, 2 * pair + 1)]))
        return tuple(words)


def random_live_taps(rng):
    top = (1 << (model.TAP_W - 1)) - 1
    return {rail: [rng.randint(-top - 1, top) for _ in range(LIVE_TAPS)]
            for rail in ("on_i", "on_q", "mid_i", "mid_q")}


def random_bank(rng, length, low=BIN_MIN, high=BIN_MAX):
    return {rail: [rng.randint(low, high) for _ in range(length)]
            for rail in ("on_i", "on_q", "mid_i", "mid_q")}


class Engine:
    """Behavioural code stream engine: the next three chips with valid, restart at chip 0.

    First chips after a restart come as the specification allows: an LFSR slot's the next
    cycle, a memory slot's within 4 cycles, or within 12 while the other engine is still
    waiting on a memory restart of its own. `worst` takes the longest of each."""

    def __init__(self, name, rng):
        self.name = name
        self.rng = rng
        self.worst = False
        self.starve = 0.0
        self.codes = {}
        self.kinds = {}
        self.reset()

    def reset(self):
        self.chips = None
        self.kind = None
        self.position = 0
        self.countdown = 0
        self.valid = 0
        self.restarts = []

    @property
    def waiting_on_memory(self):
        return self.kind == "memory" and self.countdown > 0

    def latency(self, kind, crowded):
        if kind != "memory":
            return 1
        limit = 12 if crowded else 4
        return limit if self.worst else self.rng.randint(1, limit)

    def drive(self):
        self.valid = int(self.chips is not None and self.countdown == 0
                         and not (self.starve and self.rng.random() < self.starve))
        if not self.valid:
            return 0, self.rng.getrandbits(6)
        word = 0
        for lane in range(3):
            chip = self.chips[(self.position + lane) % len(self.chips)]
            word |= model.CHIP_OF_VALUE[chip] << (2 * lane)
        return 1, word

    def commit(self, cycle, restart, slot, take, crowded):
        assert 0 <= take <= 3, f"{self.name}: take {take}"
        if take:
            assert self.valid, f"{self.name}: take {take} while valid is low (cycle {cycle})"
            self.position += take
        if self.countdown:
            self.countdown -= 1
        if restart:
            assert slot in self.codes, f"{self.name}: restart of slot {slot}, which holds no code"
            self.chips = self.codes[slot]
            self.kind = self.kinds[slot]
            self.position = 0
            self.countdown = self.latency(self.kind, crowded) - 1
            self.restarts.append((cycle, slot))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.engines = [Engine("main", self.rng), Engine("shadow", self.rng)]
        self.ready_probability = 1.0
        # Cycles in which the tap sink may be ready at all, repeating, or None for every cycle
        self.ready_pattern = None
        self.contexts = [0] * CONTEXTS
        self.pending = collections.deque()  # jobs not yet offered
        self.offered = None
        self.owned = {0: None, 1: None}  # buffer -> job being correlated
        self.outstanding = collections.deque()  # jobs in output order
        self.responses = {}
        self.done = []
        self.taps_seen = 0
        self.in_reset = False
        self.reset_cycles = 0
        self.refused = []  # cycles with a tap pair offered and not taken
        self.explain_stalls = True
        self.errors = []
        # Speculative fills of a job's first code taken over by a job, and thrown away
        self.claims = 0
        self.flushes = 0
        # Control changes the run settings only with no job in the back end, well before the
        # next job of the new run, so jobs wait a few cycles after a change here
        self.run_cfg_cycle = 0
        # Code memory write strobe for the next cycle
        self.memory_write = False
        # Live correlator: captures not yet decided, kept ones not yet offered, dropped ones whose
        # pending has not yet fallen, the offer, the bank's job, read data due
        self.live_pending = collections.deque()
        self.live_kept = collections.deque()
        self.live_fading = []
        self.live_offered = None
        self.live_bank = None
        self.live_response = None
        self.live_dropped = []
        # Jobs that produce taps, in the order their captures ended
        self.order = []

    # Set-up

    async def start(self):
        Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
        self.drive_idle()
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        self.cycle_task = cocotb.start_soon(self._cycles())

    def drive_idle(self):
        dut = self.dut
        dut.control_run_cfg.value = 0
        dut.control_ctx_cfg.value = 0
        dut.control_codegen_mem_write.value = 0
        dut.accumulator_postcorr_job_valid.value = 0
        dut.accumulator_postcorr_job_buffer.value = 0
        dut.accumulator_postcorr_job_tag.value = 0
        dut.accumulator_postcorr_job_clear_only.value = 0
        dut.accumulator_postcorr_read_valid.value = 0
        dut.accumulator_postcorr_read_ontime.value = 0
        dut.accumulator_postcorr_read_midchip.value = 0
        dut.codegen_postcorr_main_chip.value = 0
        dut.codegen_postcorr_main_valid.value = 0
        dut.codegen_postcorr_shadow_chip.value = 0
        dut.codegen_postcorr_shadow_valid.value = 0
        dut.compressor_postcorr_ready.value = 0
        dut.livecorr_postcorr_job_pending.value = 0
        dut.livecorr_postcorr_job_valid.value = 0
        dut.livecorr_postcorr_job_tag.value = 0
        dut.livecorr_postcorr_read_valid.value = 0
        dut.livecorr_postcorr_read_ontime.value = 0
        dut.livecorr_postcorr_read_midchip.value = 0

    def set_slots(self, slots, length, run_length=None):
        """Slots of the run, and the run's N as control shows it (the jobs' N unless given).
        Memory slots are written to the code memory, which strobes its write line."""
        codes = {k: slot.chips(length) for k, slot in enumerate(slots)}
        kinds = {k: slot.kind for k, slot in enumerate(slots)}
        for engine in self.engines:
            engine.codes = codes
            engine.kinds = kinds
        self.dut.control_run_cfg.value = model.pack_run_cfg(
            length if run_length is None else run_length, slots)
        self.run_cfg_cycle = self.cycle
        self.memory_write = any(slot.kind == "memory" for slot in slots)

    def add_job(self, job):
        self.pending.append(job)

    def add_scrambled(self, job):
        """Queue a scrambled capture; the bank must be free when the job is due, else the
        capture is dropped as the live correlator drops it."""
        self.live_pending.append(job)

    def _ordered(self, job):
        keys = [(j.end_cycle, j.serial, isinstance(j, ScrambledJob)) for j in self.order]
        key = (job.end_cycle, job.serial, isinstance(job, ScrambledJob))
        self.order.insert(bisect.bisect(keys, key), job)

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def reset(self, cycles=3):
        """Hold reset for `cycles` cycles from the next falling edge. Jobs queued after this call
        are offered from the first cycle after reset."""
        self.reset_cycles = cycles
        while self.reset_cycles or self.in_reset:
            await FallingEdge(self.dut.clk)

    def clear_state(self):
        for engine in self.engines:
            engine.reset()
        self.responses = {}
        self.offered = None
        self.owned = {0: None, 1: None}
        self.outstanding.clear()
        self.pending.clear()
        self.live_pending.clear()
        self.live_kept.clear()
        self.live_fading = []
        self.live_offered = None
        self.live_bank = None
        self.live_response = None
        self.order = []

    async def run_until_idle(self, limit):
        """Wait until every queued job has been released and all its taps seen."""
        start = self.cycle
        while (self.pending or self.offered or self.outstanding or any(self.owned.values())
               or self.live_pending or self.live_kept or self.live_offered or self.live_bank
               or self.order):
            assert not self.errors, self.errors[0]
            if self.cycle - start >= limit:
                raise SimTimeoutError(
                    f"watchdog: not idle after {limit} cycles "
                    f"(pending {len(self.pending)}, outstanding {len(self.outstanding)})")
            await FallingEdge(self.dut.clk)
        assert not self.errors, self.errors[0]

    # Cycle loop

    async def _cycles(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self._drive()
            await ReadOnly()
            try:
                self._sample()
            except AssertionError as error:
                self.errors.append(f"cycle {self.cycle}: {error}")

    def _drive(self):
        dut = self.dut
        if self.reset_cycles:
            self.reset_cycles -= 1
            if not self.in_reset:
                self.clear_state()
            self.in_reset = True
            dut.rst_n.value = 0
        elif self.in_reset:
            self.in_reset = False
            dut.rst_n.value = 1
        dut.control_codegen_mem_write.value = int(self.memory_write)
        self.memory_write = False
        # Job offer: a job goes out once its buffer is free
        if (self.offered is None and self.pending and not self.in_reset
                and self.cycle > self.run_cfg_cycle + 2 and self.cycle >= self.pending[0].offer_at):
            job = self.pending[0]
            job.buffer_waited |= self.owned[job.buffer] is not None
            if self.owned[job.buffer] is None:
                self.pending.popleft()
                self.contexts[job.tag] = job.context()
                dut.control_ctx_cfg.value = model.pack_contexts(self.contexts)
                self.offered = job
                self.owned[job.buffer] = job
                job.end_cycle = self.cycle if job.last_chip is None else job.last_chip
                if not job.clear_only:
                    self._ordered(job)
        job = self.offered
        dut.accumulator_postcorr_job_valid.value = int(job is not None)
        if job is not None:
            dut.accumulator_postcorr_job_buffer.value = job.buffer
            dut.accumulator_postcorr_job_tag.value = job.tag
            dut.accumulator_postcorr_job_clear_only.value = int(job.clear_only)

        # Read data, exactly ACC_READ_LATENCY cycles after the request
        response = self.responses.pop(self.cycle, None)
        if response is None:
            dut.accumulator_postcorr_read_valid.value = 0
            dut.accumulator_postcorr_read_ontime.value = self.rng.getrandbits(4 * model.BIN_W)
            dut.accumulator_postcorr_read_midchip.value = self.rng.getrandbits(4 * model.BIN_W)
        else:
            dut.accumulator_postcorr_read_valid.value = 1
            dut.accumulator_postcorr_read_ontime.value = response[0]
            dut.accumulator_postcorr_read_midchip.value = response[1]

        # Live correlator: a capture that finds the bank held when it is decided is dropped
        while (self.live_pending and not self.in_reset
               and self.cycle >= self.live_pending[0].decide_at):
            job = self.live_pending.popleft()
            if self.live_bank is None and not job.force_drop:
                self.live_bank = job
                self.live_kept.append(job)
                self._ordered(job)
            else:
                job.dropped = True
                self.live_dropped.append(job)
                self.live_fading.append(job)
        if (self.live_offered is None and self.live_kept
                and self.cycle >= self.live_kept[0].offer_at):
            self.live_offered = self.live_kept.popleft()
        self.live_fading = [job for job in self.live_fading if self.cycle < job.pending_until]
        pending = any(job.pending_at <= self.cycle < job.pending_until
                      for job in list(self.live_pending) + list(self.live_kept) + self.live_fading)
        dut.livecorr_postcorr_job_pending.value = int(pending and not self.in_reset)
        dut.livecorr_postcorr_job_valid.value = int(self.live_offered is not None)
        dut.livecorr_postcorr_job_tag.value = (
            self.live_offered.tag if self.live_offered is not None else self.rng.randrange(8))
        if self.live_response is None:
            dut.livecorr_postcorr_read_valid.value = 0
            dut.livecorr_postcorr_read_ontime.value = self.rng.getrandbits(4 * model.TAP_W)
            dut.livecorr_postcorr_read_midchip.value = self.rng.getrandbits(4 * model.TAP_W)
        else:
            dut.livecorr_postcorr_read_valid.value = 1
            dut.livecorr_postcorr_read_ontime.value = self.live_response[0]
            dut.livecorr_postcorr_read_midchip.value = self.live_response[1]
        self.live_response = None

        for engine, (valid_handle, chip_handle) in zip(self.engines, (
                (dut.codegen_postcorr_main_valid, dut.codegen_postcorr_main_chip),
                (dut.codegen_postcorr_shadow_valid, dut.codegen_postcorr_shadow_chip))):
            valid, word = engine.drive() if not self.in_reset else (0, 0)
            if self.in_reset:
                engine.valid = 0
            valid_handle.value = valid
            chip_handle.value = word

        self.ready = int(self.rng.random() < self.ready_probability)
        if self.ready_pattern is not None:
            self.ready &= self.ready_pattern[self.cycle % len(self.ready_pattern)]
        dut.compressor_postcorr_ready.value = self.ready

    def _sample(self):
        dut = self.dut
        if self.in_reset:
            self._check_quiet()
            return

        # Job handshake
        if self.offered is not None and int(dut.postcorr_accumulator_job_ready.value):
            self.offered.take_cycle = self.cycle
            self.outstanding.append(self.offered)
            self.offered = None

        # Live correlator's job, reads and release
        if self.live_offered is not None and int(dut.postcorr_livecorr_job_ready.value):
            self.live_offered.take_cycle = self.cycle
            self.live_offered = None
        if int(dut.postcorr_livecorr_read_valid.value):
            job = self.live_bank
            assert job is not None and job.take_cycle is not None, (
                "result bank read with no drain job taken")
            pair = int(dut.postcorr_livecorr_read_pair.value)
            assert pair < LIVE_TAPS // 2, f"bank pair {pair}"
            job.reads.append((self.cycle, pair))
            self.live_response = job.read(pair)
        if int(dut.postcorr_livecorr_release.value):
            job = self.live_bank
            assert job is not None and job.take_cycle is not None, "bank release with no drain job"
            assert [pair for _, pair in job.reads] == list(range(LIVE_TAPS // 2)), (
                f"drain {job.serial} read pairs {[pair for _, pair in job.reads]}")
            assert self.cycle == job.reads[-1][0] + 1, "bank release not right after its last read"
            job.release_cycle = self.cycle
            self.live_bank = None

        # Read requests
        if int(dut.postcorr_accumulator_read_valid.value):
            buffer = int(dut.postcorr_accumulator_read_buffer.value)
            pair = int(dut.postcorr_accumulator_read_pair.value)
            clear = int(dut.postcorr_accumulator_read_clear.value)
            job = self.owned[buffer]
            assert job is not None and job not in self.pending and job is not self.offered, (
                f"read of buffer {buffer}, which holds no accepted job")
            assert job.release_cycle is None, f"read of buffer {buffer} after its release"
            job.reads.append((self.cycle, pair, clear))
            self.responses[self.cycle + ACC_READ_LATENCY] = self._read(job, pair, clear)

        # Release
        if int(dut.postcorr_accumulator_release_valid.value):
            buffer = int(dut.postcorr_accumulator_release_buffer.value)
            job = self.owned[buffer]
            assert job is not None, f"release of buffer {buffer}, which holds no job"
            assert job.release_cycle is None, f"second release of buffer {buffer}"
            job.release_cycle = self.cycle
            self._check_reads(job)
            self.owned[buffer] = None
            if job.clear_only:
                self._retire(job)

        # Engines
        waiting = [engine.waiting_on_memory for engine in self.engines]
        for index, (engine, prefix) in enumerate(zip(self.engines, ("main", "shadow"))):
            engine.commit(
                self.cycle,
                int(getattr(dut, f"postcorr_codegen_{prefix}_restart").value),
                int(getattr(dut, f"postcorr_codegen_{prefix}_slot").value),
                int(getattr(dut, f"postcorr_codegen_{prefix}_take").value),
                crowded=waiting[1 - index],
            )

        self.claims += int(dut.u_sequencer.claim.value)
        self.flushes += int(dut.u_sequencer.flush.value)

        # Tap stream
        if int(dut.postcorr_compressor_valid.value):
            if self.ready:
                self._check_transfer(model.unpack_tap_pair(int(dut.postcorr_compressor_taps.value)))
            else:
                self.refused.append(self.cycle)

    def _check_quiet(self):
        dut = self.dut
        for name in ("postcorr_accumulator_job_ready", "postcorr_accumulator_read_valid",
                     "postcorr_livecorr_job_ready", "postcorr_livecorr_read_valid",
                     "postcorr_livecorr_release",
                     "postcorr_accumulator_release_valid", "postcorr_compressor_valid",
                     "postcorr_codegen_main_restart", "postcorr_codegen_shadow_restart",
                     "postcorr_codegen_main_take", "postcorr_codegen_shadow_take"):
            value = getattr(dut, name).value
            assert value.is_resolvable and int(value) == 0, f"{name} is {value} during reset"

    def _read(self, job, pair, clear):
        if job.clear_only:
            assert clear, "clear-only job made a read without clear"
            assert 0 <= pair < job.pairs, f"clear-only read of pair {pair} outside a code of {job.length} chips"
            return self.rng.getrandbits(4 * model.BIN_W), self.rng.getrandbits(4 * model.BIN_W)
        assert pair < job.pairs, f"pair {pair} outside a code of {job.length} chips"
        first = 2 * pair
        second = first + 1
        words = []
        for prefix in ("on", "mid"):
            bins = []
            for index in (first, second):
                if index < job.length:
                    bins.append((job.bank[f"{prefix}_i"][index], job.bank[f"{prefix}_q"][index]))
                else:
                    bins.append((0, 0))
            words.append(model.pack_bin_pair(*bins))
        return tuple(words)

    def _check_reads(self, job):
        """Every pair of the job read once per pass, the last pass with clear, and the release
        after the last clearing read."""
        reads = job.reads
        if job.clear_only:
            pairs = sorted(pair for _, pair, _ in reads)
            assert pairs == list(range(job.pairs)), \
                f"clear-only job at N = {job.length} did not read pairs 0..{job.pairs - 1} once each"
            assert all(clear for _, _, clear in reads)
        else:
            assert len(reads) == job.codes * job.passes * job.pairs, (
                f"job of {job.codes} codes at N = {job.length} made {len(reads)} reads")
            clears = [pair for _, pair, clear in reads if clear]
            assert sorted(clears) == list(range(job.pairs)), "last pass did not clear every pair once"
            first_clear = min(index for index, (_, _, clear) in enumerate(reads) if clear)
            assert all(clear for _, _, clear in reads[first_clear:]), "a plain read after a clearing one"
            for start in range(0, len(reads), job.pairs):
                chunk = sorted(pair for _, pair, _ in reads[start:start + job.pairs])
                assert chunk == list(range(job.pairs)), "a pass did not read every pair once"
        assert job.release_cycle > reads[-1][0], "release before the last clearing read"
        if self.explain_stalls and not job.clear_only:
            for (cycle, _, _), (following, _, _) in zip(reads, reads[1:]):
                for idle in range(cycle + 1, following):
                    index = bisect.bisect_right(self.refused, idle) - 1
                    assert index >= 0 and idle - self.refused[index] <= STALL_WINDOW, (
                        f"idle read cycle {idle} of job {job.serial} with no backpressure before it")

    def _check_transfer(self, got):
        # Taps belong to the capture that ended first among those still owing taps
        assert self.order, f"tap transfer with no capture outstanding: {got}"
        job = self.order[0]
        kind = "scrambled capture" if isinstance(job, ScrambledJob) else "job"
        assert job.take_cycle is not None, (
            f"tap transfer while the {kind} {job.serial} that ended first is not yet taken: {got}")
        expect = job.expected[job.received]
        where = f"{kind} {job.serial} (N = {job.length}) transfer {job.received}"
        for key in ("index", "upper_valid", "code", "code_last", "capture_last", "floor_applied",
                    "scrambled", "tag"):
            assert got[key] == expect[key], f"{where}: {key} {got[key]}, expected {expect[key]}"
        for rail in ("ontime", "midchip"):
            for half in (0, 1):
                if expect[rail][half] is not None:
                    assert got[rail][half] == expect[rail][half], (
                        f"{where}: {rail}[{half}] (tap {expect['index'] + half}, code {expect['code']}) "
                        f"{got[rail][half]}, expected {expect[rail][half]}")
        job.received += 1
        self.taps_seen += 1
        if job.received == len(job.expected):
            self.order.pop(0)
            if job in self.outstanding:
                self.outstanding.remove(job)
            self.done.append(job)

    def _retire(self, job):
        if job in self.outstanding:
            self.outstanding.remove(job)
            self.done.append(job)


def code_timing(job):
    """Cycles from each code's first read to the next code's first read (or past the last
    read), and the idle cycles inside the job."""
    reads = job.reads
    per_code = job.passes * job.pairs
    starts = [reads[k * per_code][0] for k in range(job.codes)] + [reads[-1][0] + 1]
    spans = [starts[k + 1] - starts[k] for k in range(job.codes)]
    idle = (reads[-1][0] - reads[0][0] + 1) - len(reads)
    return spans, idle
