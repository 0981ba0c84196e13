"""Accumulator and post-correlator together at the gap-free limit of the requirements."""

import collections
import dataclasses
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, SimTimeoutError

import postcorr_model as model
from postcorr_bench import Engine, ceil_div

CLOCK_PERIOD_NS = 2.778
CONTEXTS = 8
LANES = 128
READY_CYCLES = 512
CHIP_W = 10
# chip_t: four samples, bin, three marks, two flags and the tag
CHIP_T_W = 4 * CHIP_W + 10 + 3 + 2 + 3
CHIP_LIMIT = 511
CAPTURES = 8
SEED = 20240715


def degree_for(length):
    return max(4, min(10, length.bit_length()))


def mseq(length, choice=0, seed=1):
    degree = degree_for(length)
    return model.Slot("mseq", lfsr_a=(model.maximal_taps(degree)[choice], seed, degree))


def gold(length, first=0, second=1):
    degree = degree_for(length)
    taps = model.maximal_taps(degree)
    return model.Slot("gold", lfsr_a=(taps[first], 1, degree), lfsr_b=(taps[second], 3, degree))


def memory_slot(rng):
    chips = [rng.choice((1, -1, 0)) for _ in range(model.CODE_MEMORY_CHIPS)]
    return model.Slot("memory", memory=chips, base=rng.randrange(model.CODE_MEMORY_CHIPS))


def pack_chip(sample_on, sample_mid, bin_index, tag, period_start, capture_start, capture_end):
    """chip_t: on-time and mid-chip (q, i), bin, three marks, the scrambled and no-context
    flags (0, as every capture here is periodic) and the tag, tag in the low bits."""
    mask = (1 << CHIP_W) - 1
    word = tag | capture_end << 5 | capture_start << 6 | period_start << 7 | bin_index << 8
    fields = (sample_mid[0], sample_mid[1], sample_on[0], sample_on[1])
    for index, field in enumerate(fields):
        word |= (field & mask) << (18 + CHIP_W * index)
    return word


@dataclasses.dataclass
class Capture:
    number: int
    tag: int
    length: int
    expected: list
    start_cycle: int = None
    end_cycle: int = None
    buffer: int = None
    take_cycle: int = None
    clean_cycle: int = None
    received: int = 0
    dropped: bool = False


class JointBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.engines = [Engine("main", self.rng), Engine("shadow", self.rng)]
        for engine in self.engines:
            engine.worst = True
        self.chip_words = collections.deque()  # (chip word, valid bits, capture starting, ending)
        self.captures = []
        self.untaken = collections.deque()
        self.pending_taps = collections.deque()
        self.in_flight = {}  # buffer -> capture whose buffer is not clean yet
        self.errors = []
        self.drops = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
        dut.rst_n.value = 0
        dut.control_run_cfg.value = 0
        dut.control_ctx_cfg.value = 0
        dut.control_codegen_mem_write.value = 0
        dut.resampler_accumulator_chip.value = 0
        dut.resampler_accumulator_valid.value = 0
        dut.codegen_postcorr_main_chip.value = 0
        dut.codegen_postcorr_main_valid.value = 0
        dut.codegen_postcorr_shadow_chip.value = 0
        dut.codegen_postcorr_shadow_valid.value = 0
        dut.compressor_postcorr_ready.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._cycles())
        await self.wait_for(lambda: int(dut.accumulator_control_ready.value), READY_CYCLES + 8,
                            "accumulator ready")

    async def wait_for(self, predicate, limit, what):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            assert not self.errors, self.errors[0]
            if predicate():
                return
        raise SimTimeoutError(f"watchdog: {what} not reached within {limit} cycles")

    # One run of back-to-back captures

    def configure(self, length, slots, floor):
        periods = 2 * len(slots) * ceil_div(length, LANES)
        floor_bits = sum(1 << k for k, flag in enumerate(floor) if flag)
        config = model.pack_capture_cfg(code_length=length, code_count=len(slots),
                                        periods=periods, floor_removal=floor_bits)
        self.dut.control_ctx_cfg.value = model.pack_contexts([config] * CONTEXTS)
        self.dut.control_run_cfg.value = model.pack_run_cfg(length, slots)
        codes = {k: slot.chips(length) for k, slot in enumerate(slots)}
        kinds = {k: slot.kind for k, slot in enumerate(slots)}
        for engine in self.engines:
            engine.codes = codes
            engine.kinds = kinds
        return periods

    def queue_captures(self, length, slots, floor, periods, count, first_tag):
        rng = self.rng
        chips = []
        start = len(self.captures)
        for number in range(count):
            tag = (first_tag + number) % CONTEXTS
            bank = {rail: [0] * length for rail in ("on_i", "on_q", "mid_i", "mid_q")}
            total = periods * length
            for index in range(total):
                bin_index = index % length
                full = rng.random() < 0.05
                samples = [rng.choice((-CHIP_LIMIT, CHIP_LIMIT)) if full
                           else rng.randint(-CHIP_LIMIT, CHIP_LIMIT) for _ in range(4)]
                bank["on_i"][bin_index] += samples[0]
                bank["on_q"][bin_index] += samples[1]
                bank["mid_i"][bin_index] += samples[2]
                bank["mid_q"][bin_index] += samples[3]
                word = pack_chip((samples[0], samples[1]), (samples[2], samples[3]), bin_index, tag,
                                 int(bin_index == 0), int(index == 0), int(index == total - 1))
                chips.append((word, start + number if index == 0 else None,
                              start + number if index == total - 1 else None))
            self.captures.append(Capture(start + number, tag, length,
                                         self._expected(bank, length, slots, floor, tag)))
        # Two chips every cycle; P x N is even at the limit, so no cycle is left half full
        assert len(chips) % 2 == 0
        for first, second in zip(chips[0::2], chips[1::2]):
            starting = first[1] if first[1] is not None else second[1]
            ending = first[2] if first[2] is not None else second[2]
            self.chip_words.append((first[0] | second[0] << CHIP_T_W, starting, ending))
        self.untaken.extend(self.captures[start:])
        self.pending_taps.extend(self.captures[start:])
        return self.captures[start:]

    def _expected(self, bank, length, slots, floor, tag):
        transfers = []
        pairs = ceil_div(length, 2)
        for code, slot in enumerate(slots):
            taps, applied = model.expected_code(bank, slot.chips(length), floor[code])
            for m in range(pairs):
                lower = 2 * m
                upper = lower + 1 < length
                transfers.append({
                    "index": lower, "upper_valid": int(upper), "code": code,
                    "code_last": int(m == pairs - 1),
                    "capture_last": int(m == pairs - 1 and code == len(slots) - 1),
                    "floor_applied": int(applied), "scrambled": 0, "tag": tag,
                    "ontime": [(taps["on_i"][lower], taps["on_q"][lower]),
                               (taps["on_i"][lower + 1], taps["on_q"][lower + 1]) if upper else None],
                    "midchip": [(taps["mid_i"][lower], taps["mid_q"][lower]),
                                (taps["mid_i"][lower + 1], taps["mid_q"][lower + 1]) if upper else None],
                })
        return transfers

    def idle(self):
        return not self.chip_words and not self.pending_taps and not self.in_flight

    # Cycle loop: drive at the falling edge, then sample the settled cycle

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
        if self.chip_words:
            word, starting, ending = self.chip_words.popleft()
            dut.resampler_accumulator_chip.value = word
            dut.resampler_accumulator_valid.value = 3
            # The chips sit in the input register in the next cycle
            if starting is not None:
                self.captures[starting].start_cycle = self.cycle + 1
            if ending is not None:
                self.captures[ending].end_cycle = self.cycle + 1
        else:
            dut.resampler_accumulator_valid.value = 0
        for engine, (valid_handle, chip_handle) in zip(self.engines, (
                (dut.codegen_postcorr_main_valid, dut.codegen_postcorr_main_chip),
                (dut.codegen_postcorr_shadow_valid, dut.codegen_postcorr_shadow_chip))):
            valid, word = engine.drive()
            valid_handle.value = valid
            chip_handle.value = word

    def _sample(self):
        dut = self.dut
        # A dropped capture gives neither a job nor taps, and fails its case
        dropped = int(dut.accumulator_control_dropped.value)
        if dropped >> 3 & 1:
            tag = dropped & 7
            capture = next((c for c in self.untaken if c.tag == tag), None)
            assert capture is not None, f"drop of tag {tag}, which no capture waiting for a job has"
            capture.dropped = True
            self.untaken.remove(capture)
            self.pending_taps.remove(capture)
            self.drops += 1

        # Job takes give each capture its buffer
        if int(dut.accumulator_postcorr_job_valid.value) and int(dut.postcorr_accumulator_job_ready.value):
            buffer = int(dut.accumulator_postcorr_job_buffer.value)
            tag = int(dut.accumulator_postcorr_job_tag.value)
            assert not int(dut.accumulator_postcorr_job_clear_only.value), "clear-only job"
            assert self.untaken, f"job of tag {tag} with no capture sent"
            capture = self.untaken.popleft()
            assert capture.tag == tag, \
                f"job of tag {tag}, expected capture {capture.number} tag {capture.tag}"
            capture.buffer = buffer
            capture.take_cycle = self.cycle
            assert buffer not in self.in_flight
            self.in_flight[buffer] = capture

        # First cycle in which a taken buffer is clean again
        clean = int(dut.u_accumulator.u_ownership.clean.value)
        for buffer, capture in list(self.in_flight.items()):
            if capture.take_cycle < self.cycle and clean >> buffer & 1:
                capture.clean_cycle = self.cycle
                del self.in_flight[buffer]

        # Engines
        waiting = [engine.waiting_on_memory for engine in self.engines]
        for index, (engine, prefix) in enumerate(zip(self.engines, ("main", "shadow"))):
            engine.commit(self.cycle,
                          int(getattr(dut, f"postcorr_codegen_{prefix}_restart").value),
                          int(getattr(dut, f"postcorr_codegen_{prefix}_slot").value),
                          int(getattr(dut, f"postcorr_codegen_{prefix}_take").value),
                          crowded=waiting[1 - index])

        # Taps, always taken
        if int(dut.postcorr_compressor_valid.value):
            got = model.unpack_tap_pair(int(dut.postcorr_compressor_taps.value))
            assert self.pending_taps, f"tap pair with no capture outstanding: {got}"
            capture = self.pending_taps[0]
            expect = capture.expected[capture.received]
            where = f"capture {capture.number} (N = {capture.length}) transfer {capture.received}"
            for key in ("index", "upper_valid", "code", "code_last", "capture_last", "floor_applied",
                        "scrambled", "tag"):
                assert got[key] == expect[key], f"{where}: {key} {got[key]}, expected {expect[key]}"
            for rail in ("ontime", "midchip"):
                for half in (0, 1):
                    if expect[rail][half] is not None:
                        assert got[rail][half] == expect[rail][half], (
                            f"{where}: {rail}[{half}] {got[rail][half]}, expected {expect[rail][half]}")
            capture.received += 1
            if capture.received == len(capture.expected):
                self.pending_taps.popleft()


def slots_for(rng, length, codes, kinds):
    """K slots: the leading ones of the kinds given ("mseq/memory"), the others mixed."""
    make = {"memory": lambda: memory_slot(rng), "mseq": lambda: mseq(length),
            "gold": lambda: gold(length)}
    slots = [make[kind]() for kind in kinds.split("/")]
    others = [gold(length, 1, 0), memory_slot(rng), mseq(length, 1, 5)]
    return (slots + others[len(slots) - 1:])[:codes]


# Chips arrive two a cycle and captures follow each other at P = 2K x ceil(N/128) with the tap
# stream always ready. h is the cycle in which a capture's end chip sits in the accumulator's
# input register, and the next capture's start chip sits there in cycle h + 1. Capture c + 2
# needs the buffer of capture c, and its start chip arrives in cycle h + L + 1 for captures of
# L cycles. D counts the cycles from h to the first cycle in which the buffer is clean again,
# and the slack the cycles from there to that start (L + 1 - D). A slack of 0 just avoids a drop,
# and we ask for one more cycle, which covers a capture shortened by a slip. The first capture
# of a run is shown apart, because its job may find no code window filled ahead.
async def run_limit(dut, cases, captures=CAPTURES):
    """Each case: (N, K, kinds of the leading codes). Returns the rows of the slack table."""
    bench = JointBench(dut, SEED)
    await bench.start()
    rng = bench.rng
    rows = []
    failures = []
    tag = 0
    dut._log.info("    N  K   P  codes               capture L   D first  D later   slack first  "
                  "slack later  captures  tap pairs")
    for length, codes, first in cases:
        await FallingEdge(dut.clk)
        slots = slots_for(rng, length, codes, first)
        floor = [slot.kind == "mseq" or rng.random() < 0.5 for slot in slots]
        periods = bench.configure(length, slots, floor)
        # Control changes the run settings with the back end idle and starts a few cycles later.
        # Memory codes are written to the code memory first, which strobes its write line.
        dut.control_codegen_mem_write.value = int(any(slot.kind == "memory" for slot in slots))
        for _ in range(4):
            await FallingEdge(dut.clk)
            dut.control_codegen_mem_write.value = 0
        sent = bench.queue_captures(length, slots, floor, periods, captures, tag)
        tag = (tag + captures) % CONTEXTS
        capture_cycles = periods * length // 2
        limit = captures * capture_cycles + 4 * codes * ceil_div(length, 2) * ceil_div(length, LANES) + 2000
        await bench.wait_for(bench.idle, limit, f"N = {length}, K = {codes} run")
        for k in range(len(sent) - 1):
            assert sent[k + 1].start_cycle == sent[k].end_cycle + 1, "captures not back to back"
        assert all(c.end_cycle - c.start_cycle + 1 == capture_cycles for c in sent)
        kept = [c for c in sent if not c.dropped]
        handover = [c.clean_cycle - c.end_cycle for c in kept]
        slack = [sent[k + 2].start_cycle - sent[k].clean_cycle for k in range(len(sent) - 2)
                 if not sent[k].dropped]
        pairs = sum(len(c.expected) for c in kept)
        dropped = [c.number - sent[0].number for c in sent if c.dropped]
        rows.append((length, codes, periods, first, capture_cycles, handover, slack))
        dut._log.info(f"{length:5d} {codes:2d} {periods:3d}  {first:18s}  {capture_cycles:9d}  "
                      f"{handover[0]:8d} {max(handover[1:]):8d}  {slack[0]:12d} {min(slack[1:]):12d}"
                      f"  {len(kept):8d}  {pairs:9d}" + (f"  dropped {dropped}" if dropped else ""))
        if dropped:
            failures.append(f"N = {length}, K = {codes}, codes {first}: captures {dropped} "
                            "of the run dropped")
        elif min(slack) < 1:
            failures.append(f"N = {length}, K = {codes}: slack {min(slack)} leaves no room for a slip")
    assert not failures, "; ".join(failures)
    return rows


@cocotb.test()
async def limit_short(dut):
    """N = 15, 16 and 31, K = 1..4, with LFSR codes and code memory codes in slots 0 and 1."""
    kinds = {1: "mseq", 2: "gold", 3: "memory", 4: "memory"}
    cases = [(n, k, kinds[k]) for n in (15, 16, 31) for k in range(1, 5)]
    cases += [(15, 1, "gold"), (31, 1, "gold"), (16, 2, "memory"), (31, 2, "memory"),
              (15, 2, "mseq/memory"), (31, 3, "gold/memory/memory")]
    await run_limit(dut, cases)


@cocotb.test()
async def limit_127(dut):
    """N = 127 and 128, K = 1..4."""
    cases = [(n, k, "memory" if k % 2 else "gold") for n in (127, 128) for k in range(1, 5)]
    await run_limit(dut, cases)


@cocotb.test()
async def limit_255(dut):
    """N = 255, K = 1..4."""
    cases = [(255, k, "memory" if k % 2 else "mseq") for k in range(1, 5)]
    await run_limit(dut, cases)


@cocotb.test()
async def limit_1023(dut):
    """N = 1023, K = 1, P = 16."""
    await run_limit(dut, [(1023, 1, "mseq")])


@cocotb.test()
async def limit_memory_first(dut):
    """A code memory slot 0 at N = 15, 16 and 31 with K = 1, and at N = 15 with K = 2. The first
    job of a run must find its code 0 filled ahead while idle, or capture 2 is late."""
    await run_limit(dut, [(15, 1, "memory"), (16, 1, "memory"), (31, 1, "memory"),
                          (15, 2, "memory")])
