"""Code memory bandwidth of tbs_codegen: four memory engines taking three chips every cycle."""

import cocotb
from cocotb.triggers import RisingEdge

from test_codegen import MEMORY_RESTART_LATENCY, CodegenBench, memory_slot, random_word

GROUP_RESTART_LATENCY = 12
LENGTHS = (15, 16, 17, 31, 1023, 1024)
RANDOM_RESTART_PROBABILITY = 0.02


def base_sets(rng, length):
    # Every first read on the even bank at the worst word offset, then mixed banks and offsets,
    # then codes that run past chip 1023, then random bases
    sets = [(15, 47, 79, 111), (14, 31, 46, 63), (1023, 1015 - length % 16, 1009, 1020)]
    sets.append(tuple(rng.randint(0, 1023) for _ in range(4)))
    return sets


class BandwidthBench(CodegenBench):
    """Restarts sorted into lone ones and groups. A restart is alone when no other engine is
    waiting for its first chips, none restarts in the same cycle, and none restarts before it
    shows chips. Any other restart belongs to a group, and so do the others it overlaps."""

    def waiting_engines(self):
        return [engine for engine in self.engines if engine.waiting]

    async def restart(self, group):
        overlapping = self.waiting_engines()
        alone = len(group) == 1 and not overlapping
        for engine in overlapping:
            engine.latency_limit = GROUP_RESTART_LATENCY
        for index in group:
            self.engines[index].latency_limit = (MEMORY_RESTART_LATENCY if alone
                                                 else GROUP_RESTART_LATENCY)
        await self.cycle(restarts={index: self.rng.randint(0, 3) for index in group},
                         read=self.rng.randint(0, 63))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle(read=self.rng.randint(0, 63))


def check_streams(bench, label):
    for engine in bench.engines:
        assert engine.starved_after_valid == 0, (
            f"{label}: engine {engine.name} showed no chips for {engine.starved_after_valid} "
            f"cycles while taking three a cycle")


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_four_engines_three_chips(dut):
    """Four memory engines take three chips every cycle while control reads the memory in
    every cycle it may. For N = 15, 16, 17, 31, 1023 and 1024 and several base sets they restart
    together, one at a time beside three streaming engines, and at random. Every engine shows
    chips in every cycle once it is valid, a lone restart shows chips within 4 cycles and a
    group within 12, and every chip matches code_reference."""
    bench = BandwidthBench(dut, 42)
    await bench.start()
    await bench.write_words({address: random_word(bench.rng, ternary=True) for address in range(64)})
    for engine in bench.engines:
        engine.take_policy = lambda engine: 3

    for length in LENGTHS:
        period_cycles = (length + 2) // 3
        for bases in base_sets(bench.rng, length):
            label = f"N={length} bases {bases}"
            await bench.set_config(length=length, slots=[memory_slot(base) for base in bases])
            for engine in bench.engines:
                engine.starved_after_valid = 0

            # Together, then through the first period and the wrap
            await bench.restart(range(4))
            await bench.run(period_cycles + 30)
            check_streams(bench, f"{label}, together")

            # One at a time beside three streaming engines
            for index in bench.rng.sample(range(4), 4):
                await bench.restart([index])
                await bench.run(bench.rng.randint(12, 40))
            await bench.run(period_cycles + 10)
            check_streams(bench, f"{label}, one at a time")

            # At random
            for _ in range(max(300, 2 * period_cycles)):
                group = [index for index in range(4)
                         if bench.rng.random() < RANDOM_RESTART_PROBABILITY]
                if group:
                    await bench.restart(group)
                else:
                    await bench.run(1)
            await bench.run(period_cycles + 10)
            check_streams(bench, f"{label}, at random")

    latencies = [entry for engine in bench.engines for entry in engine.latencies]
    alone = [latency for limit, latency in latencies if limit == MEMORY_RESTART_LATENCY]
    grouped = [latency for limit, latency in latencies if limit == GROUP_RESTART_LATENCY]
    dut._log.info(f"{len(alone)} lone restarts, longest {max(alone)} cycles; {len(grouped)} "
                  f"grouped restarts, longest {max(grouped)} cycles; {bench.reads_checked} "
                  f"control reads")
    assert len(alone) >= 150 and len(grouped) >= 150, (len(alone), len(grouped))
    assert bench.reads_checked > 1000, f"only {bench.reads_checked} control reads served"
    checked = sum(engine.chips_checked for engine in bench.engines)
    assert checked > 50000, f"only {checked} chip windows checked"


@cocotb.test(timeout_time=5000, timeout_unit="us")
async def test_length_18_last_chip_base(dut):
    """N = 18 from a base on the last chip of a word, with all four engines on that one slot and
    taking three chips a cycle. Such a code spans three words, so only its middle word is read again
    in every period. The engines restart together, one at a time and at random, and must never
    starve once valid. The engine reads per cycle on each bank are logged."""
    bench = BandwidthBench(dut, 18)
    await bench.start()
    await bench.write_words({address: random_word(bench.rng, ternary=True) for address in range(64)})
    for engine in bench.engines:
        engine.take_policy = lambda engine: 3
    reads = [0, 0]
    counted = [0]

    async def count_reads():
        while True:
            await RisingEdge(dut.clk)
            grants = int(dut.engine_grant_any.value)
            reads[0] += grants & 1
            reads[1] += grants >> 1 & 1
            counted[0] += 1

    # Word offsets of 15 in words 0, 2, 32 and 62, the last running over chip 1023 into word 0
    for base in (15, 47, 527, 1007):
        label = f"N=18 base {base}, four engines on one slot"
        await bench.set_config(length=18, slots=[memory_slot(base)] * 4)
        for engine in bench.engines:
            engine.starved_after_valid = 0

        await bench.restart(range(4))
        await bench.run(30)
        reads[:] = [0, 0]
        counted[0] = 0
        counter = cocotb.start_soon(count_reads())
        await bench.run(300)
        counter.cancel()
        dut._log.info(f"{label}: engine reads per cycle {reads[0] / counted[0]:.2f} on the even bank "
                      f"and {reads[1] / counted[0]:.2f} on the odd bank over {counted[0]} cycles")
        check_streams(bench, f"{label}, together")

        for index in bench.rng.sample(range(4), 4):
            await bench.restart([index])
            await bench.run(bench.rng.randint(6, 20))
        await bench.run(30)
        check_streams(bench, f"{label}, one at a time")

        for _ in range(400):
            group = [index for index in range(4) if bench.rng.random() < 0.05]
            if group:
                await bench.restart(group)
            else:
                await bench.run(1)
        await bench.run(30)
        check_streams(bench, f"{label}, at random")

    checked = sum(engine.chips_checked for engine in bench.engines)
    assert checked > 5000, f"only {checked} chip windows checked"
