"""Restart latency of tbs_codegen's memory engines beside engines that stream memory codes."""

import cocotb

from test_codegen import (
    MEMORY_RESTART_LATENCY, CodegenBench, memory_slot, random_word,
)

# The specification's bound for several memory engines restarting together
GROUP_RESTART_LATENCY = 12


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_restarts_beside_streams(dut):
    """Four memory engines stream at their top rates, then one, some or all restart on short
    and long codes at random word offsets: a lone restart gets chips within 4 cycles and a
    group within 12, and a main or shadow engine past its first period never starves."""
    bench = CodegenBench(dut, 41)
    await bench.start()
    await bench.write_words({address: random_word(bench.rng, ternary=True) for address in range(64)})
    takes = {"tracking": 2, "acquisition": 2, "main": 3, "shadow": 3}
    for _ in range(60):
        length = bench.rng.choice([15, 16, 17, 18, 19, 20, 23, 31, 33, 34, 47, 63, 100, 255, 1024])
        bases = [(16 * bench.rng.randint(0, 63) + bench.rng.choice([0, 7, 13, 14, 15])) % 1024
                 for _ in range(4)]
        await bench.set_config(length=length, slots=[memory_slot(base) for base in bases])
        for engine in bench.engines:
            engine.take_policy = (lambda take: (lambda engine: take))(takes[engine.name])
        bench.memory_latency_limit = GROUP_RESTART_LATENCY
        await bench.cycle(restarts={index: index for index in range(4)})

        # Every engine is past its first period before the group restarts
        for _ in range(length // 2 + 20 + bench.rng.randint(0, 40)):
            await bench.cycle()
        group = [index for index in range(4) if bench.rng.random() < 0.6] or [bench.rng.randint(0, 3)]
        for engine in bench.engines:
            engine.starved_after_valid = 0
        bench.memory_latency_limit = (MEMORY_RESTART_LATENCY if len(group) == 1
                                      else GROUP_RESTART_LATENCY)
        await bench.cycle(restarts={index: bench.rng.randint(0, 3) for index in group})
        for _ in range(150):
            await bench.cycle()
        if len(group) < 4:
            for engine in bench.engines[2:]:
                assert engine.starved_after_valid == 0, (
                    f"N={length}, bases {bases}, restarts {group}: engine {engine.name} starved "
                    f"{engine.starved_after_valid} cycles")
