"""Tests of tbs_codegen: LFSR and memory codes on all four stream engines, the control port.

Expected chips come from code_reference, an independent Python implementation of the
specification, and from scipy.signal.max_len_seq.
"""

import random

import cocotb
import numpy as np
import scipy.signal
from cocotb.triggers import FallingEdge, Timer

from code_reference import (
    GOLD_PAIR_7, PRIMITIVE, chips_from_bits, lfsr_bits, periodic_correlation, runs, slot_code,
    taps_from_polynomial,
)
from front_bench import TYPES, reset, start_clock, value

ENGINES = ("tracking", "acquisition", "main", "shadow")
RTL_CHIPS = {0b00: 0, 0b01: 1, 0b11: -1}
# Restart to first valid chips: an LFSR slot is valid the next cycle. A memory slot alone needs
# one or two word reads; with every engine restarting at once their first reads queue up.
LFSR_RESTART_LATENCY = 1
MEMORY_RESTART_LATENCY = 4
MEMORY_RESTART_LATENCY_CONTENDED = 11
CONTROL_READ_LATENCY = 27


def engine_ports(dut, name):
    if name in ("main", "shadow"):
        prefix_in, prefix_out = f"postcorr_codegen_{name}", f"codegen_postcorr_{name}"
    else:
        prefix_in, prefix_out = f"{name}_codegen", f"codegen_{name}"
    return {
        "restart": getattr(dut, f"{prefix_in}_restart"),
        "slot": getattr(dut, f"{prefix_in}_slot"),
        "take": getattr(dut, f"{prefix_in}_take"),
        "chip": getattr(dut, f"{prefix_out}_chip"),
        "valid": getattr(dut, f"{prefix_out}_valid"),
    }


def mseq_slot(degree, exponents, seed=1):
    return {"kind": 0, "lfsr_a": {"degree": degree, "taps": taps_from_polynomial(degree, exponents),
                                  "seed": seed}}


def gold_slot(degree, first, second, seed_a, seed_b):
    return {"kind": 1,
            "lfsr_a": {"degree": degree, "taps": taps_from_polynomial(degree, first), "seed": seed_a},
            "lfsr_b": {"degree": degree, "taps": taps_from_polynomial(degree, second), "seed": seed_b}}


def memory_slot(base):
    return {"kind": 2, "mem_base": base}


class Engine:
    """Model of one stream: the code of the slot it was restarted with and the position in it."""

    def __init__(self, bench, name):
        self.bench = bench
        self.name = name
        self.ports = engine_ports(bench.dut, name)
        self.code = None
        self.kind = None
        self.position = 0
        self.restart_cycle = None
        self.waiting = False  # restarted and not yet valid
        self.valid_cycles = 0
        self.chips_checked = 0
        self.starved_after_valid = 0
        self.seen_valid = False
        self.latency_limit = None  # per-restart memory limit, else the bench's
        self.old_chips = {}  # code position -> old chip that may still be shown
        self.latencies = []  # (limit, latency) of each memory restart
        self.take_policy = lambda engine: engine.bench.rng.randint(0, 3)

    def memory_limit(self):
        if self.latency_limit is not None:
            return self.latency_limit
        return self.bench.memory_latency_limit

    def idle_ports(self):
        self.ports["restart"].value = 0
        self.ports["slot"].value = 0
        self.ports["take"].value = 0

    def check(self, cycle):
        valid = value(self.ports["valid"])
        if self.code is None:
            assert valid == 0, f"{self.name}: valid before any restart"
            return 0
        if valid:
            raw = value(self.ports["chip"])
            chips = []
            for index in range(3):
                field = (raw >> (2 * index)) & 0b11
                assert field in RTL_CHIPS, f"{self.name}: reserved chip pattern in cycle {cycle}"
                chips.append(RTL_CHIPS[field])
            length = len(self.code)
            expected = [self.code[(self.position + index) % length] for index in range(3)]
            # A chip of a word written while the stream runs may still show its old value
            expected = [chip if chip == self.old_chips.get((self.position + index) % length)
                        else expected_chip for index, (chip, expected_chip)
                        in enumerate(zip(chips, expected))]
            assert chips == expected, (
                f"{self.name} cycle {cycle}: chips {chips} at position {self.position} of "
                f"{length}, expected {expected}")
            self.chips_checked += 1
            self.valid_cycles += 1
            if self.waiting:
                latency = cycle - self.restart_cycle
                limit = LFSR_RESTART_LATENCY if self.kind != 2 else self.memory_limit()
                assert latency <= limit, f"{self.name}: first chips {latency} cycles after restart"
                if self.kind != 2:
                    assert latency == LFSR_RESTART_LATENCY, f"{self.name}: LFSR valid after {latency}"
                else:
                    self.latencies.append((limit, latency))
                self.bench.restart_latencies.append((self.kind, latency))
                self.waiting = False
            self.seen_valid = True
        else:
            if self.waiting:
                limit = LFSR_RESTART_LATENCY if self.kind != 2 else self.memory_limit()
                assert cycle - self.restart_cycle < limit, (
                    f"{self.name}: no chips {cycle - self.restart_cycle} cycles after restart")
            elif self.seen_valid:
                self.starved_after_valid += 1
        return valid

    def drive(self, cycle, valid, restart_slot=None):
        ports = self.ports
        if restart_slot is not None:
            ports["restart"].value = 1
            ports["slot"].value = restart_slot
            # Take in a restart cycle is ignored
            ports["take"].value = self.bench.rng.randint(0, 3) if valid else 0
            slot = self.bench.config["slot"][restart_slot]
            self.code = slot_code(slot, self.bench.config["code_length"], self.bench.words)
            self.kind = slot["kind"]
            self.position = 0
            self.old_chips = {}
            self.restart_cycle = cycle
            self.waiting = True
            self.seen_valid = False
            return
        ports["restart"].value = 0
        take = self.take_policy(self) if valid else 0
        ports["take"].value = take
        if take:
            self.position = (self.position + take) % len(self.code)


class CodegenBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.config = {"mode": 0, "code_length": 15, "slot": [{"kind": 3}] * 4}
        self.words = [0] * 64
        self.engines = [Engine(self, name) for name in ENGINES]
        self.cycle_index = 0
        self.read_pending = None  # (address, expected word, issue cycle)
        self.reads_checked = 0
        self.memory_latency_limit = MEMORY_RESTART_LATENCY_CONTENDED
        self.restart_latencies = []

    def apply_config(self):
        self.dut.control_run_cfg.value = TYPES.pack("run_cfg_t", self.config)

    async def start(self):
        for engine in self.engines:
            engine.idle_ports()
        self.idle_control()
        self.apply_config()
        await start_clock(self.dut)
        await self.reset()

    async def reset(self):
        await reset(self.dut)
        self.words = [0] * 64
        self.cycle_index = 0
        self.read_pending = None
        for engine in self.engines:
            engine.code = None
            engine.waiting = False
            engine.seen_valid = False

    def idle_control(self):
        self.dut.control_codegen_mem_write.value = 0
        self.dut.control_codegen_mem_read.value = 0
        self.dut.control_codegen_mem_addr.value = 0
        self.dut.control_codegen_mem_wdata.value = 0

    def check_control(self):
        rvalid = value(self.dut.codegen_control_mem_rvalid)
        if self.read_pending is None:
            assert rvalid == 0, f"cycle {self.cycle_index}: read data with no read outstanding"
            return
        address, expected, issued = self.read_pending
        if rvalid:
            data = value(self.dut.codegen_control_mem_rdata)
            assert data == expected, f"read of word {address}: {data:#010x}, expected {expected:#010x}"
            self.read_pending = None
            self.reads_checked += 1
        else:
            assert self.cycle_index - issued < CONTROL_READ_LATENCY, (
                f"read of word {address} waited {self.cycle_index - issued} cycles")

    async def cycle(self, restarts=None, write=None, read=None):
        """Check outputs, drive one cycle. restarts maps engine index to slot; write is
        (address, word); read is an address, issued only when no read is outstanding."""
        restarts = restarts or {}
        self.check_control()
        for index, engine in enumerate(self.engines):
            valid = engine.check(self.cycle_index)
            engine.drive(self.cycle_index, valid, restarts.get(index))
        self.idle_control()
        if write is not None:
            self.dut.control_codegen_mem_write.value = 1
            self.dut.control_codegen_mem_addr.value = write[0]
            self.dut.control_codegen_mem_wdata.value = write[1]
            self.words[write[0]] = write[1]
        elif read is not None and self.read_pending is None:
            self.dut.control_codegen_mem_read.value = 1
            self.dut.control_codegen_mem_addr.value = read
            self.read_pending = (read, self.words[read], self.cycle_index)
        self.cycle_index += 1
        await FallingEdge(self.dut.clk)

    async def set_config(self, length=None, slots=None):
        """Change the run configuration between cycles; engines latch it at their restart."""
        if length is not None:
            self.config["code_length"] = length
        if slots is not None:
            self.config["slot"] = list(slots) + [{"kind": 3}] * (4 - len(slots))
        self.apply_config()

    async def write_words(self, words):
        for address, word in words.items():
            await self.cycle(write=(address, word))

    async def collect(self, engine_index, slot, count):
        """Restart one engine and gather count chips from it, taking up to three a cycle."""
        engine = self.engines[engine_index]
        gathered = []
        await self.cycle(restarts={engine_index: slot})
        limit = count + 64
        while len(gathered) < count:
            valid = value(engine.ports["valid"])
            if valid:
                raw = value(engine.ports["chip"])
                available = [RTL_CHIPS[(raw >> (2 * index)) & 0b11] for index in range(3)]
                take = min(3, count - len(gathered))
                gathered += available[:take]
                engine.take_policy = lambda _, take=take: take
            else:
                engine.take_policy = lambda _: 0
            await self.cycle()
            limit -= 1
            assert limit > 0, f"engine {engine.name} stalled while collecting"
        engine.take_policy = lambda _: 0
        await self.cycle()
        return gathered


def random_word(rng, ternary):
    word = 0
    for index in range(16):
        if ternary:
            chip = rng.choice([0b00, 0b01, 0b11, 0b10])
        else:
            chip = rng.choice([0b01, 0b11])
        word |= chip << (2 * index)
    return word


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reference_thesis_sequences(dut):
    """The two 15-chip sequences of the reference thesis, section 2.4, from its taps and seed."""
    bench = CodegenBench(dut, 31)
    await bench.start()
    thesis = {0b1100: "000100110101111", 0b1001: "000111101011001"}
    slots = [{"kind": 0, "lfsr_a": {"degree": 4, "taps": taps, "seed": 0b0001}} for taps in thesis]
    await bench.set_config(length=15, slots=slots)
    for slot, text in enumerate(thesis.values()):
        expected = chips_from_bits([int(character) for character in text])
        for engine_index in range(4):
            chips = await bench.collect(engine_index, slot, 45)
            assert chips == expected * 3, f"slot {slot} on engine {engine_index}: {chips}"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_msequences_against_scipy(dut):
    """Every degree 4..10 against scipy.signal.max_len_seq, with balance, runs and correlation.

    scipy's generator keeps a circular buffer and computes a[i+n] = a[i] + sum of a[i+t] over its
    taps t, so its polynomial is x^n + 1 + sum of x^t; we pass it the exponents of the same
    primitive polynomial. Two registers with one polynomial and different non-zero states give
    the same m-sequence up to a cyclic shift, and scipy's bits 0 and 1 are our LFSR output bits,
    which the generator maps to chips +1 and -1. So we map the chips back to bits and look for
    the shift that makes the two periods equal.
    """
    bench = CodegenBench(dut, 32)
    await bench.start()
    for degree, exponents in PRIMITIVE.items():
        period = (1 << degree) - 1
        seed = bench.rng.randint(1, period)
        await bench.set_config(length=period, slots=[mseq_slot(degree, exponents, seed)])
        chips = await bench.collect(degree % 4, 0, period + 5)
        assert chips[period:] == chips[:5], f"degree {degree}: the stream did not wrap at N"
        chips = chips[:period]
        bits = [1 if chip == -1 else 0 for chip in chips]
        assert bits == lfsr_bits(taps_from_polynomial(degree, exponents), seed, degree, period)

        scipy_taps = [exponent for exponent in exponents if exponent != 0]
        reference, _ = scipy.signal.max_len_seq(degree, taps=scipy_taps)
        reference = [int(bit) for bit in reference]
        shifts = [shift for shift in range(period) if np.array_equal(
            np.roll(reference, -shift), np.array(bits))]
        assert len(shifts) == 1, f"degree {degree}: {len(shifts)} cyclic shifts match scipy"

        # Balance: 2^(k-1) ones and 2^(k-1) - 1 zeros, so the chips sum to -1
        assert sum(chips) == -1, f"degree {degree}: chips sum to {sum(chips)}"
        # Runs: half of all runs have length 1, a quarter length 2, and so on
        lengths = runs(bits)
        assert len(lengths) == 1 << (degree - 1), f"degree {degree}: {len(lengths)} runs"
        for length in range(1, degree - 1):
            count = sum(1 for _, run in lengths if run == length)
            assert count == 1 << (degree - 1 - length), f"degree {degree}: {count} runs of {length}"
        assert sorted((bit, run) for bit, run in lengths if run >= degree - 1) == [
            (0, degree - 1), (1, degree)], f"degree {degree}: longest runs wrong"
        # Two-valued periodic autocorrelation
        for shift in range(period):
            correlation = periodic_correlation(chips, chips, shift)
            assert correlation == (period if shift == 0 else -1), (
                f"degree {degree}: autocorrelation {correlation} at shift {shift}")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_gold_degree7(dut):
    """Degree-7 Gold codes of a preferred pair against the Python LFSR, with three-valued
    cross-correlation."""
    bench = CodegenBench(dut, 33)
    await bench.start()
    period = 127
    first, second = GOLD_PAIR_7
    taps_a = taps_from_polynomial(7, first)
    taps_b = taps_from_polynomial(7, second)
    chips_a = chips_from_bits(lfsr_bits(taps_a, 1, 7, period))
    chips_b = chips_from_bits(lfsr_bits(taps_b, 1, 7, period))
    allowed = {-1, -17, 15}
    # Preferred pair: the cross-correlation of the two m-sequences takes three values
    assert {periodic_correlation(chips_a, chips_b, shift) for shift in range(period)} <= allowed

    seeds = [(1, 1), (0x55, 0x2A), (0x7F, 0x01), (0x13, 0x64)]
    slots = [gold_slot(7, first, second, seed_a, seed_b) for seed_a, seed_b in seeds]
    await bench.set_config(length=period, slots=slots)
    codes = []
    for slot, (seed_a, seed_b) in enumerate(seeds):
        chips = await bench.collect(slot, slot, period)
        expected = chips_from_bits([x ^ y for x, y in zip(lfsr_bits(taps_a, seed_a, 7, period),
                                                          lfsr_bits(taps_b, seed_b, 7, period))])
        assert chips == expected, f"Gold slot {slot} differs from the Python LFSR"
        codes.append(chips)
    for index in range(len(codes)):
        for other in range(index + 1, len(codes)):
            values = {periodic_correlation(codes[index], codes[other], shift)
                      for shift in range(period)}
            assert values <= allowed, f"Gold codes {index} and {other}: cross-correlation {values}"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_memory_codes(dut):
    """Binary and ternary memory codes at unaligned bases, wrapping past chip 1023, with
    register read-back, unwritten words reading zero and the reserved pattern reading as 0."""
    bench = CodegenBench(dut, 34)
    await bench.start()
    # Unwritten words read zero
    for address in (0, 17, 63):
        await bench.cycle(read=address)
        for _ in range(4):
            await bench.cycle()
    words = {address: random_word(bench.rng, ternary=address >= 32) for address in range(64)}
    await bench.write_words(words)
    for address in bench.rng.sample(range(64), 12):
        await bench.cycle(read=address)
        for _ in range(4):
            await bench.cycle()
    assert bench.reads_checked == 15, f"{bench.reads_checked} reads checked"

    cases = [(15, 0), (15, 1015), (31, 14), (33, 15), (100, 1000), (127, 513), (255, 700),
             (1024, 3), (1023, 1020), (200, 990)]
    for length, base in cases:
        await bench.set_config(length=length, slots=[memory_slot(base)])
        engine_index = bench.rng.randint(0, 3)
        chips = await bench.collect(engine_index, 0, min(2 * length + 7, 1100))
        code = slot_code(memory_slot(base), length, bench.words)
        expected = [code[index % length] for index in range(len(chips))]
        assert chips == expected, f"memory code N={length} base={base} differs"


async def random_traffic(bench, cycles, restart_probability, read_probability, restart_first=True):
    for cycle in range(cycles):
        restarts = {}
        for index in range(4):
            if ((restart_first and cycle == 0) or bench.engines[index].code is None
                    or bench.rng.random() < restart_probability):
                restarts[index] = bench.rng.randint(0, 3)
        read = bench.rng.randint(0, 63) if bench.rng.random() < read_probability else None
        await bench.cycle(restarts=restarts, read=read)


def random_slots(bench):
    slots = []
    for _ in range(4):
        kind = bench.rng.choice([0, 1, 2, 2])
        if kind == 0:
            degree_here = bench.rng.randint(4, 10)
            slots.append(mseq_slot(degree_here, PRIMITIVE[degree_here],
                                   bench.rng.randint(1, (1 << degree_here) - 1)))
        elif kind == 1:
            slots.append(gold_slot(7, GOLD_PAIR_7[0], GOLD_PAIR_7[1],
                                   bench.rng.randint(1, 127), bench.rng.randint(1, 127)))
        else:
            slots.append(memory_slot(bench.rng.randint(0, 1023)))
    return slots


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_random_takes_every_engine(dut):
    """Random takes of 0..3 on all four engines at once, restarts in mid-stream, control reads,
    N from 15 to 1024 including lengths that are not 2^k - 1."""
    bench = CodegenBench(dut, 35)
    await bench.start()
    await bench.write_words({address: random_word(bench.rng, ternary=bench.rng.random() < 0.5)
                             for address in range(64)})
    for length in (15, 16, 18, 31, 37, 100, 127, 255, 256, 511, 1000, 1023, 1024):
        await bench.set_config(length=length, slots=random_slots(bench))
        await random_traffic(bench, 450, restart_probability=0.01, read_probability=0.05)
    checked = sum(engine.chips_checked for engine in bench.engines)
    assert checked > 15000, f"only {checked} chip windows checked"
    assert bench.reads_checked > 100, f"only {bench.reads_checked} reads checked"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_two_chip_consumers_never_starve(dut):
    """Four memory engines at the worst word alignment, each taking two chips every cycle, with
    control reads going on: once valid, no engine ever drops valid."""
    bench = CodegenBench(dut, 36)
    await bench.start()
    await bench.write_words({address: random_word(bench.rng, ternary=True) for address in range(64)})
    for length, bases in ((18, (15, 47, 79, 111)), (15, (15, 31, 1007, 14)),
                          (34, (15, 255, 511, 1023)), (255, (1, 15, 500, 1000))):
        await bench.set_config(length=length, slots=[memory_slot(base) for base in bases])
        for engine in bench.engines:
            engine.take_policy = lambda engine: 2
            engine.starved_after_valid = 0
        await bench.cycle(restarts={index: index for index in range(4)})
        for _ in range(600):
            await bench.cycle(read=bench.rng.randint(0, 63))
        for engine in bench.engines:
            assert engine.starved_after_valid == 0, (
                f"N={length}: engine {engine.name} starved {engine.starved_after_valid} cycles")
            assert engine.chips_checked > 500
    assert bench.reads_checked > 100, f"only {bench.reads_checked} reads served"


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_correlator_engines_take_three(dut):
    """The correlator's main and shadow engines take three chips every cycle on memory slots at
    the worst word alignment, restarting together and in turn, while the acquisition engine
    restarts with them and the tracking engine streams, both at two a cycle: once valid, no
    engine ever drops valid."""
    bench = CodegenBench(dut, 40)
    await bench.start()
    await bench.write_words({address: random_word(bench.rng, ternary=True) for address in range(64)})
    takes = {"tracking": 2, "acquisition": 2, "main": 3, "shadow": 3}
    for length, bases in ((18, (15, 47, 79, 111)), (15, (15, 31, 1007, 14)), (17, (15, 31, 63, 95)),
                          (34, (15, 255, 511, 1023)), (255, (1, 15, 500, 1000)), (1024, (15, 31, 63, 95))):
        await bench.set_config(length=length, slots=[memory_slot(base) for base in bases])
        for engine in bench.engines:
            engine.take_policy = (lambda take: (lambda engine: take))(takes[engine.name])
            engine.starved_after_valid = 0
        await bench.cycle(restarts={0: 0})
        for _ in range(100):
            await bench.cycle(read=bench.rng.randint(0, 63))
        await bench.cycle(restarts={1: 1, 2: 2, 3: 3})
        for _ in range(300):
            await bench.cycle(read=bench.rng.randint(0, 63))
        for turn in range(6):
            await bench.cycle(restarts={2 + turn % 2: bench.rng.randint(1, 3)})
            for _ in range(bench.rng.randint(20, 60)):
                await bench.cycle(read=bench.rng.randint(0, 63))
        for engine in bench.engines:
            assert engine.starved_after_valid == 0, (
                f"N={length}: engine {engine.name} starved {engine.starved_after_valid} cycles")
            assert engine.chips_checked > 300
    assert bench.reads_checked > 100, f"only {bench.reads_checked} reads served"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_restart_latency(dut):
    """One engine restarting alone gets chips within 4 cycles for every word offset of the
    base, and an LFSR slot gets them the next cycle, while the others stream."""
    bench = CodegenBench(dut, 37)
    await bench.start()
    await bench.write_words({address: random_word(bench.rng, ternary=False) for address in range(64)})
    bench.memory_latency_limit = MEMORY_RESTART_LATENCY
    slots = [memory_slot(0), memory_slot(100), mseq_slot(5, PRIMITIVE[5], 3), memory_slot(200)]
    await bench.set_config(length=63, slots=slots)
    for engine in bench.engines:
        engine.take_policy = lambda engine: 2
    await bench.cycle(restarts={0: 0})
    for index in range(1, 4):
        for _ in range(6):
            await bench.cycle()
        await bench.cycle(restarts={index: index})
    for _ in range(10):
        await bench.cycle()
    for offset in range(16):
        slots[0] = memory_slot(16 * bench.rng.randint(0, 63) + offset)
        await bench.set_config(slots=slots)
        for engine_index, slot in ((bench.rng.randint(0, 3), 0), (bench.rng.randint(0, 3), 2)):
            await bench.cycle(restarts={engine_index: slot})
            for _ in range(8):
                await bench.cycle()
    memory = [latency for kind, latency in bench.restart_latencies if kind == 2]
    assert max(memory) <= MEMORY_RESTART_LATENCY and len(memory) >= 16, memory


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic: engines fall idle, the code memory reads zero again, and a restart
    and a read in the first cycle after reset are served."""
    bench = CodegenBench(dut, 38)
    await bench.start()
    for round_index in range(3):
        await bench.write_words({address: random_word(bench.rng, ternary=True)
                                 for address in bench.rng.sample(range(64), 40)})
        length = (15, 77, 255)[round_index]
        await bench.set_config(length=length, slots=random_slots(bench))
        await random_traffic(bench, 300, restart_probability=0.02, read_probability=0.1)
        await Timer(1.1, unit="ns")
        await bench.reset()
        first = {index: bench.rng.randint(0, 3) for index in range(4)}
        await bench.cycle(restarts=first, read=bench.rng.randint(0, 63))
        await random_traffic(bench, 100, restart_probability=0.02, read_probability=0.1,
                             restart_first=False)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_control_reads_under_load(dut):
    """Four memory engines taking three chips whenever they can keep the banks busy; control
    reads are still served within their bound and return the right words."""
    bench = CodegenBench(dut, 39)
    await bench.start()
    await bench.write_words({address: random_word(bench.rng, ternary=True) for address in range(64)})
    for length, bases in ((18, (15, 47, 79, 111)), (16, (14, 30, 46, 62))):
        await bench.set_config(length=length, slots=[memory_slot(base) for base in bases])
        for engine in bench.engines:
            engine.take_policy = lambda engine: 3
        await bench.cycle(restarts={index: index for index in range(4)})
        for _ in range(800):
            await bench.cycle(read=bench.rng.randint(0, 63))
    assert bench.reads_checked > 100, f"only {bench.reads_checked} reads served"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_write_meets_stream(dut):
    """Code-memory writes that meet a register read and four engines streaming a memory slot
    at three chips a cycle. A read in the write's cycle returns the old word. A word read after
    its write shows the new chips at once. The word holding the code's first
    and last chips is kept by every engine, so it may show its old chips until the engines
    restart, and after the restart it shows the new ones."""
    bench = CodegenBench(dut, 43)
    await bench.start()
    await bench.write_words({address: random_word(bench.rng, ternary=True) for address in range(64)})

    # With the engines idle a register read is served the cycle after its request, so a write
    # in that cycle meets it and the read returns the old word, and the next read the new one
    for address in (17, 40):
        await bench.cycle(read=address)
        await bench.cycle(write=(address, random_word(bench.rng, ternary=True)))
        assert value(dut.codegen_control_mem_rvalid) == 1, "read not served in the write's cycle"
        await bench.cycle()
        await bench.cycle(read=address)
        for _ in range(3):
            await bench.cycle()
    assert bench.reads_checked == 4, f"{bench.reads_checked} reads checked"

    length, base = 1024, 5
    slot = memory_slot(base)
    await bench.set_config(length=length, slots=[slot])
    for engine in bench.engines:
        engine.take_policy = lambda engine: 3
    await bench.cycle(restarts={index: 0 for index in range(4)})
    for _ in range(100):
        await bench.cycle()
    assert all(engine.seen_valid for engine in bench.engines)

    # Word 0 is kept (chips 0..10 and 1019..1023), word 40 is ahead of every stream
    old_code = slot_code(slot, length, bench.words)
    for address in (0, 40):
        word = random_word(bench.rng, ternary=True)
        while word == bench.words[address]:
            word = random_word(bench.rng, ternary=True)
        await bench.cycle(write=(address, word))
    new_code = slot_code(slot, length, bench.words)
    kept = {position for position in range(length)
            if ((base + position) % length) // 16 == 0}
    changed = {position for position in range(length) if new_code[position] != old_code[position]}
    assert changed & kept and changed - kept, "the writes changed no kept or no streamed chip"
    for engine in bench.engines:
        engine.code = new_code
        engine.old_chips = {position: old_code[position] for position in kept}
    for _ in range(800):
        await bench.cycle()

    # After a restart only the new chips
    await bench.cycle(restarts={index: 0 for index in range(4)})
    for _ in range(400):
        await bench.cycle()
    for engine in bench.engines:
        assert engine.starved_after_valid == 0, f"engine {engine.name} starved"
        assert engine.chips_checked > 1000
