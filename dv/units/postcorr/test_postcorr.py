"""Unit tests of tbs_postcorr against an independent correlation of the specification."""

import functools
import random

import cocotb

import postcorr_model as model
from cocotb.triggers import SimTimeoutError

from postcorr_bench import (BIN_PHYSICAL, LIVE_TAPS, Bench, Job, ScrambledJob, ceil_div,
                            code_timing, random_bank, random_live_taps)

SEED = 20240611


@functools.lru_cache(maxsize=None)
def taps_of(degree):
    return model.maximal_taps(degree)


def degree_for(length):
    return max(4, min(10, (length).bit_length()))


def mseq(length, choice=0, seed=1):
    degree = degree_for(length)
    return model.Slot("mseq", lfsr_a=(taps_of(degree)[choice], seed, degree))


def gold(length, first=0, second=1, seed_a=1, seed_b=3):
    degree = degree_for(length)
    return model.Slot("gold", lfsr_a=(taps_of(degree)[first], seed_a, degree),
                      lfsr_b=(taps_of(degree)[second], seed_b, degree))


def memory_slot(rng, ternary=True):
    values = (1, -1, 0) if ternary else (1, -1)
    chips = [rng.choice(values) for _ in range(model.CODE_MEMORY_CHIPS)]
    return model.Slot("memory", memory=chips, base=rng.randrange(model.CODE_MEMORY_CHIPS))


async def new_bench(dut, seed=SEED, ready=1.0):
    bench = Bench(dut, seed)
    bench.ready_probability = ready
    await bench.start()
    await bench.reset()
    return bench


def budget(jobs):
    """Cycle watchdog for a list of jobs: four times their read cycles plus room for fills and
    backpressure."""
    total = 0
    for job in jobs:
        reads = job.pairs if job.clear_only else job.codes * job.passes * (job.pairs + 64)
        total += 4 * reads + 2000
    return total


async def run_jobs(bench, jobs):
    for job in jobs:
        bench.add_job(job)
    await bench.run_until_idle(budget(jobs))


def make_job(bench, length, slots, floor=None, buffer=None, bank=None, clear_only=False, tag=None):
    make_job.count = getattr(make_job, "count", 0) + 1
    if buffer is None:
        buffer = make_job.count % 2
    if tag is None:
        tag = make_job.count % 8
    floor = floor or [False] * len(slots)
    bank = bank or random_bank(bench.rng, length)
    return Job(buffer, tag, length, slots, floor, bank, clear_only=clear_only)


async def run_code_set(bench, length, slots, floor=None, bank=None):
    bench.set_slots(slots, length)
    job = make_job(bench, length, slots, floor=floor, bank=bank)
    await run_jobs(bench, [job])
    return job


# Reference

@cocotb.test()
async def reference_model(dut):
    """The testbench's own codes and correlation agree with the specification's examples, with
    scipy's m-sequences and with the project's NumPy model."""
    import numpy as np
    from scipy.signal import max_len_seq
    from tbs_model import codes as model_codes
    from tbs_model import core as model_core

    assert "".join(map(str, model.lfsr_bits(0b1100, 0b0001, 4, 15))) == "000100110101111"
    assert "".join(map(str, model.lfsr_bits(0b1001, 0b0001, 4, 15))) == "000111101011001"
    rng = random.Random(SEED)
    for degree in range(4, 11):
        length = (1 << degree) - 1
        for taps in taps_of(degree)[:3]:
            chips = model.chips_of_bits(model.lfsr_bits(taps, 1, degree, length))
            ours = model.correlate(chips, chips)
            assert ours[0] == length and all(v == -1 for v in ours[1:]), f"degree {degree} taps {taps:#x}"
            assert sum(chips) == -1
            other = model_codes.Lfsr(degree, taps, 1).bits(length)
            assert list(other) == model.lfsr_bits(taps, 1, degree, length)
            # scipy counts its taps from the output end and starts from another state
            scipy_taps = [degree - 1 - j for j in range(degree - 1) if (taps >> j) & 1]
            reference = "".join(map(str, max_len_seq(degree, taps=scipy_taps)[0]))
            assert "".join(map(str, other)) in reference + reference, f"degree {degree} taps {taps:#x}"
    for length in (15, 16, 127, 255, 1024):
        bank = random_bank(rng, length)
        chips = [rng.choice((1, -1, 0)) for _ in range(length)]
        for rail in bank.values():
            assert list(model.correlate(rail, chips)) == list(model_core.correlate(rail, chips))
        mseq_chips = model.chips_of_bits(model.lfsr_bits(taps_of(degree_for(length))[0], 1,
                                                        degree_for(length), length))
        physical = random_bank(rng, length, -BIN_PHYSICAL, BIN_PHYSICAL)
        ours, applied = model.expected_code(physical, mseq_chips, True)
        theirs = model_core.code_taps(tuple(np.asarray(physical[r]) for r in
                                            ("on_i", "on_q", "mid_i", "mid_q")), mseq_chips, True)
        assert applied == bool(theirs[4]) == (sum(mseq_chips) in (1, -1))
        for rail, other in zip(("on_i", "on_q", "mid_i", "mid_q"), theirs[:4]):
            assert ours[rail] == [int(v) for v in other], f"N = {length} {rail}"


# Raw taps

@cocotb.test()
async def odd_lengths(dut):
    """Raw on-time and mid-chip taps for N = 15, 31, 127 and 255 with one to four codes of
    m-sequences, Gold codes and ternary memory codes, full-scale bins, random backpressure."""
    bench = await new_bench(dut, ready=0.7)
    rng = bench.rng
    cases = [
        (15, [mseq(15), gold(15, 0, 1), memory_slot(rng), mseq(15, 1, 5)]),
        (31, [gold(31, 0, 2), mseq(31, 3)]),
        (127, [mseq(127, 2), memory_slot(rng), gold(127, 0, 5)]),
        (255, [mseq(255, 1)]),
        (255, [memory_slot(rng), gold(255, 1, 4)]),
    ]
    for length, slots in cases:
        job = await run_code_set(bench, length, slots)
        dut._log.info(f"N = {length}, K = {len(slots)}: {len(job.expected)} tap pairs checked")


@cocotb.test()
async def even_lengths(dut):
    """Raw taps for N = 16, 128 and 1024 with LFSR codes cut to N chips and memory codes."""
    bench = await new_bench(dut, ready=0.7)
    rng = bench.rng
    cases = [
        (16, [memory_slot(rng), mseq(16), memory_slot(rng, ternary=False)]),
        (128, [gold(128, 0, 1), memory_slot(rng)]),
        (1024, [memory_slot(rng)]),
    ]
    for length, slots in cases:
        job = await run_code_set(bench, length, slots)
        dut._log.info(f"N = {length}, K = {len(slots)}: {len(job.expected)} tap pairs checked")


# Floor removal

def single_path_bank(chips, delays, gains):
    """Average of a periodic code through one path per rail: B[b] = gain * c[(b - delay) mod N]."""
    length = len(chips)
    bank = {}
    for rail in ("on_i", "on_q", "mid_i", "mid_q"):
        delay, gain = delays[rail], gains[rail]
        bank[rail] = [gain * chips[(b - delay) % length] for b in range(length)]
    return bank


@cocotb.test()
async def floor_removal(dut):
    """Floor removal on a single-path m-sequence leaves every tap but the path exactly zero,
    the same code in a slot without removal keeps its floor, and a code whose chips do not sum
    to +1 or -1 leaves with floor_applied low."""
    bench = await new_bench(dut, ready=0.8)
    rng = bench.rng
    for length in (15, 127, 255):
        code = mseq(length, 1)
        chips = code.chips(length)
        assert sum(chips) == -1
        delays = {rail: rng.randrange(length) for rail in ("on_i", "on_q", "mid_i", "mid_q")}
        gains = {rail: rng.choice((-1, 1)) * rng.randint(BIN_PHYSICAL // 2, BIN_PHYSICAL)
                 for rail in delays}
        unbalanced = memory_slot(rng)
        while sum(unbalanced.chips(length)) in (-1, 1):
            unbalanced = memory_slot(rng)
        slots = [code, code, unbalanced]
        job = await run_code_set(bench, length, slots, floor=[True, False, True],
                                 bank=single_path_bank(chips, delays, gains))
        # The expected values come from the model; here we also hold them to the physics
        removed = [t for t in job.expected if t["code"] == 0]
        assert all(t["floor_applied"] for t in removed)
        assert not any(t["floor_applied"] for t in job.expected if t["code"] == 2)
        for rail, key, half_index in (("ontime", "on", 0), ("midchip", "mid", 1)):
            for part, name in ((0, "i"), (1, "q")):
                values = {}
                for transfer in removed:
                    for half in (0, 1):
                        if transfer[rail][half] is not None:
                            values[transfer["index"] + half] = transfer[rail][half][part]
                delay = delays[f"{key}_{name}"]
                nonzero = {t: v for t, v in values.items() if v}
                assert nonzero == {delay: (length + 1) * gains[f"{key}_{name}"]}, (
                    f"N = {length} {rail}.{name}: nonzero taps {nonzero}")
        dut._log.info(f"N = {length}: single path leaves one nonzero tap per rail after removal")


# Throughput

async def measure(bench, slots, length, jobs_per_set):
    bench.set_slots(slots, length)
    jobs = [make_job(bench, length, slots) for _ in range(jobs_per_set)]
    await run_jobs(bench, jobs)
    results = [code_timing(job) for job in jobs]
    gaps = [jobs[i + 1].reads[0][0] - jobs[i].reads[-1][0] - 1 for i in range(len(jobs) - 1)]
    return results, gaps


async def throughput_table(dut, lengths, memory_lengths=()):
    """Cycles per code against ceil(N/2) x ceil(N/128), two jobs back to back per row, with
    the capture length at the requirement's limit alongside."""
    bench = await new_bench(dut, ready=1.0)
    rng = bench.rng
    for engine in bench.engines:
        engine.worst = True
    rows = [(length, codes, "mixed") for length in lengths for codes in range(1, 5)]
    rows += [(length, 4, "memory") for length in memory_lengths]
    failures = []
    dut._log.info("   N  K  codes   cycles per code        target  idle  correlation  capture")
    for length, codes, kind in rows:
        if kind == "mixed":
            slots = [mseq(length, 0), gold(length, 0, 1), memory_slot(rng), mseq(length, 1)][:codes]
        else:
            slots = [memory_slot(rng) for _ in range(codes)]
        results, gaps = await measure(bench, slots, length, jobs_per_set=2)
        target = ceil_div(length, 2) * ceil_div(length, 128)
        # A capture of P = 2K x ceil(N/128) periods of N/2 cycles each
        capture = codes * ceil_div(length, 128) * length
        for spans, idle in results:
            dut._log.info(f"{length:4d} {codes:2d}  {kind:6s}  {str(spans):22s} {target:6d}  {idle:4d}"
                          f"  {sum(spans):11d}  {capture:7d}")
            if any(span != target for span in spans) or idle:
                failures.append(f"N = {length}, K = {codes} ({kind}): spans {spans}, idle {idle}")
        dut._log.info(f"                 idle cycles between the two jobs: {gaps}")
        if any(gaps):
            failures.append(f"N = {length}, K = {codes} ({kind}): {gaps} idle cycles between jobs")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def throughput_short(dut):
    """No idle cycle between passes, codes or jobs with an always-ready tap stream, for
    N = 15, 31, 127 and 255 and K = 1..4, with the engines at their worst restart latency, and
    for four memory codes in a row."""
    await throughput_table(dut, (15, 31, 127, 255), memory_lengths=(15, 127))


@cocotb.test()
async def throughput_1023(dut):
    """As throughput_short for N = 1023."""
    await throughput_table(dut, (1023,))


# Speculative fill of the next job's first code

async def until(bench, predicate, limit, what):
    for _ in range(limit):
        assert not bench.errors, bench.errors[0]
        if predicate():
            return
        await bench.wait_cycles(1)
    raise SimTimeoutError(f"watchdog: {what} not seen within {limit} cycles")


def reads_done(job):
    return len(job.reads) == job.codes * job.passes * job.pairs


def start_delay(job):
    return job.reads[0][0] - job.take_cycle


# Cycles from the take to the first read of a job whose code 0 is filled: two intake stages,
# the queue and the read request register
FILLED_START = 4


@cocotb.test()
async def speculative_fill(dut):
    """Code 0 of the next job is filled ahead and taken over by the next job, which then reads
    four cycles after its take. Every fill waits through idle time. A code memory fill is
    thrown away on a code memory write, any fill when slot 0 changes, and a fill is kept
    across a clear-only job."""
    bench = await new_bench(dut, ready=1.0)
    rng = bench.rng
    for engine in bench.engines:
        engine.worst = True

    async def follow(job, claimed, what):
        """Run job to the end and check whether it took a fill over."""
        claims = bench.claims
        await run_jobs(bench, [job])
        if claimed is None:
            return
        if claimed:
            assert bench.claims == claims + 1, f"N = {job.length}: {what}: fill not taken over"
            assert start_delay(job) == FILLED_START, \
                f"N = {job.length}: {what}: first read {start_delay(job)} cycles after the take"
        else:
            assert bench.claims == claims, f"N = {job.length}: {what}: a fill was taken over"
            assert start_delay(job) > FILLED_START

    async def in_flight(job):
        """Offer job and return once all its reads are made and a fill has had time."""
        bench.add_job(job)
        await until(bench, lambda: reads_done(job), budget([job]), "all reads of a job")
        await bench.wait_cycles(8)

    cases = [(15, [mseq(15)], [mseq(15, 1, 7)]),
             (31, [memory_slot(rng), gold(31)], [gold(31, 1, 2), gold(31)]),
             (127, [gold(127, 0, 3)], [mseq(127, 2)])]
    for length, slots, changed in cases:
        lfsr = slots[0].kind != "memory"
        bench.set_slots(slots, length)
        await bench.wait_cycles(60)

        # The first job of a run finds its code filled while idle
        first = make_job(bench, length, slots, buffer=0)
        await in_flight(first)
        cold = start_delay(first)
        assert cold == FILLED_START, f"N = {length}: first job started after {cold} cycles"

        # The next job arrives while this one is in flight
        await follow(make_job(bench, length, slots, buffer=1), True, "job behind a job in flight")

        # Software may rewrite the code memory while no capture is live, which we do here at
        # the same base, so the run settings do not change and only the new chips show whether
        # the old fill was used. The write throws the fill away, and a new one is made while
        # idle.
        flushes = bench.flushes
        if not lfsr:
            rewritten = memory_slot(rng)
            rewritten.base = slots[0].base
            slots = [rewritten] + slots[1:]
            bench.set_slots(slots, length)
            await bench.wait_cycles(60)
            assert bench.flushes > flushes, f"N = {length}: fill kept over a code memory write"
        await follow(make_job(bench, length, slots), True, "job after an idle spell")

        # A job right behind a code memory write finds no fill of the old chips
        if not lfsr:
            await in_flight(make_job(bench, length, slots, buffer=0))
            rewritten = memory_slot(rng)
            rewritten.base = slots[0].base
            slots = [rewritten] + slots[1:]
            bench.set_slots(slots, length)
            await follow(make_job(bench, length, slots, buffer=1), None, "job behind a write")

        # Slot 0 changes while a job is in flight: the old fill goes, and the taps show that no
        # chip of the old code reached the next job
        await in_flight(make_job(bench, length, slots, buffer=0))
        flushes = bench.flushes
        bench.set_slots(changed, length)
        await follow(make_job(bench, length, changed, buffer=1), None, "job after a slot 0 change")
        assert bench.flushes > flushes

        # A clear-only job in between, with the tap stream holding a job in flight
        await in_flight(make_job(bench, length, changed, buffer=0))
        bench.ready_probability = 0.0
        cleared = make_job(bench, length, changed, buffer=1, clear_only=True)
        last = make_job(bench, length, changed, buffer=0)
        claims = bench.claims
        bench.add_job(cleared)
        bench.add_job(last)
        await until(bench, lambda: last.take_cycle is not None, budget([cleared, last]),
                    "take of the job behind a clear-only job")
        bench.ready_probability = 1.0
        await bench.run_until_idle(budget([cleared, last]))
        assert bench.claims == claims + 1, f"N = {length}: fill lost across a clear-only job"
        dut._log.info(f"N = {length}, code 0 {slots[0].kind}: start-up {cold} cycles for the "
                      f"first job, {FILLED_START} with a fill taken over")


# Half-chip tap spacing

# Raw taps at half-chip spacing pack 16 taps (four tap pairs) into 9 beats of one a cycle, so
# the compressor is ready in at most 4 cycles of every 9, bunched or spread
HALF_CHIP_READY = {
    "bunched": (1, 1, 1, 1, 0, 0, 0, 0, 0),
    "spread": (1, 0, 1, 0, 1, 0, 1, 0, 0),
}


@cocotb.test()
async def half_chip_ready(dut):
    """Exact taps, none lost or repeated, with the tap stream's ready following the raw
    half-chip pattern of 4 cycles in 9 and random stalls on top, for N = 15, 31, 127 and 255
    and K = 1 and 4. From N = 127 on, the holding bank must hold the correlator."""
    bench = await new_bench(dut, ready=0.8)
    rng = bench.rng
    for length in (15, 31, 127, 255):
        for codes in (1, 4):
            for name, pattern in HALF_CHIP_READY.items():
                phase = rng.randrange(len(pattern))
                bench.ready_pattern = pattern[phase:] + pattern[:phase]
                slots = [mseq(length), gold(length, 0, 1), memory_slot(rng),
                         mseq(length, 1)][:codes]
                floor = [rng.random() < 0.5 for _ in range(codes)]
                bench.set_slots(slots, length)
                jobs = [make_job(bench, length, slots, floor=floor, buffer=index % 2)
                        for index in range(2)]
                taps_before = bench.taps_seen
                await run_jobs(bench, jobs)

                expected = sum(len(job.expected) for job in jobs)
                assert bench.taps_seen - taps_before == expected, (
                    f"N = {length}, K = {codes}, {name}: {bench.taps_seen - taps_before} tap "
                    f"pairs taken, {expected} expected")
                assert all(job in bench.done for job in jobs)
                idle = [code_timing(job)[1] for job in jobs]
                if length >= 127:
                    assert sum(idle), (
                        f"N = {length}, K = {codes}, {name}: no read waited on the holding "
                        f"bank ({idle})")
                dut._log.info(f"N = {length}, K = {codes}, {name} ready: {expected} tap pairs "
                              f"checked, read cycles held {idle}")
    bench.ready_pattern = None


@cocotb.test()
async def flush_while_held(dut):
    """With the tap stream held to the half-chip pattern at N = 15 and 16, K = 4, the run's N
    changes while the speculative fill stands and a job still has reads to make. The fill is
    thrown away, and every job in flight still completes with exact taps."""
    bench = await new_bench(dut, ready=0.8)
    bench.ready_pattern = HALF_CHIP_READY["bunched"]
    for length in (15, 16):
        slots = [mseq(length), gold(length, 0, 1), mseq(length, 1), mseq(length, 0, 3)]
        bench.set_slots(slots, length)
        await bench.wait_cycles(10)
        jobs = [make_job(bench, length, slots, buffer=index % 2) for index in range(4)]
        for job in jobs:
            bench.add_job(job)
        flushes = bench.flushes
        await until(bench, lambda: int(dut.u_sequencer.spec_q.value)
                    and not reads_done(jobs[-1]) and jobs[-1].take_cycle is not None,
                    budget(jobs), "speculative fill standing behind a job in flight")
        bench.set_slots(slots, length, run_length=length + 2)
        await bench.run_until_idle(budget(jobs))
        assert bench.flushes > flushes, f"N = {length}: the fill was not thrown away"
        assert all(job in bench.done for job in jobs)
        dut._log.info(f"N = {length}: fill thrown away behind a held job, "
                      f"{sum(len(job.expected) for job in jobs)} tap pairs checked")
    bench.ready_pattern = None


# Job handling

@cocotb.test()
async def clear_only(dut):
    """A clear-only job reads and clears pairs 0 to (N-1)/2 of its own N once each, releases its
    buffer and gives no taps, alone and between correlation jobs, also when its N is not the N of
    the jobs around it, as after an abort followed by a run of another N. Alone it takes no more
    than a correlation job's start-up and one cycle per pair, so an aborted short capture gives its
    buffer back long before the next capture ends."""
    bench = await new_bench(dut, ready=0.6)
    length = 31
    slots = [gold(length, 0, 1), mseq(length)]
    bench.set_slots(slots, length)
    for cleared in (15, 31, 128, 255, 1023):
        alone = make_job(bench, cleared, slots, clear_only=True)
        await run_jobs(bench, [alone])
        span = alone.release_cycle - alone.take_cycle
        assert span == FILLED_START + alone.pairs, \
            f"clear-only job at N = {cleared} released {span} cycles after its take, expected " \
            f"{FILLED_START} + {alone.pairs}"
    mixed = [make_job(bench, length, slots, buffer=0),
             make_job(bench, length, slots, buffer=1, clear_only=True),
             make_job(bench, length, slots, buffer=0),
             make_job(bench, 255, slots, buffer=1, clear_only=True),
             make_job(bench, length, slots, buffer=0),
             make_job(bench, 15, slots, buffer=1, clear_only=True)]
    taps_before = bench.taps_seen
    await run_jobs(bench, mixed)
    assert bench.taps_seen - taps_before == sum(len(job.expected) for job in mixed)


@cocotb.test()
async def back_to_back(dut):
    """Eight jobs queued on alternating buffers with changing K, floor flags and tags, under
    backpressure and with starved code engines."""
    bench = await new_bench(dut, ready=0.5)
    rng = bench.rng
    length = 63
    slots = [mseq(length), gold(length, 0, 1), memory_slot(rng), mseq(length, 2)]
    bench.set_slots(slots, length)
    for engine in bench.engines:
        engine.starve = 0.2
    # Starved engines may hold up a request as well
    bench.explain_stalls = False
    jobs = []
    for index in range(8):
        codes = rng.randint(1, 4)
        floor = [rng.random() < 0.5 for _ in range(codes)]
        jobs.append(make_job(bench, length, slots[:codes], floor=floor, buffer=index % 2))
    await run_jobs(bench, jobs)


@cocotb.test()
async def random_jobs(dut):
    """Random code lengths, code counts and kinds."""
    bench = await new_bench(dut, ready=0.75)
    rng = bench.rng
    for _ in range(6):
        length = rng.randint(15, 300)
        codes = rng.randint(1, 4)
        slots = [rng.choice((mseq(length, rng.randrange(2)), gold(length), memory_slot(rng)))
                 for _ in range(codes)]
        floor = [rng.random() < 0.5 for _ in range(codes)]
        job = await run_code_set(bench, length, slots, floor=floor)
        dut._log.info(f"N = {length}, K = {codes}: {len(job.expected)} tap pairs checked")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of a correlation and of a clear-only job; nothing moves during reset,
    and a job offered in the first cycle after reset is served correctly."""
    bench = await new_bench(dut, ready=0.7)
    rng = bench.rng
    length = 127
    slots = [mseq(length), gold(length, 0, 3)]
    bench.set_slots(slots, length)
    for stop_after, clear in ((150, False), (40, True), (5, False)):
        bench.add_job(make_job(bench, length, slots, clear_only=clear))
        bench.add_job(make_job(bench, length, slots))
        await bench.wait_cycles(stop_after + rng.randrange(20))
        assert bench.outstanding or bench.offered, "nothing in flight at the reset"
        reset = cocotb.start_soon(bench.reset(4))
        await bench.wait_cycles(2)
        # Queued during reset, so it is offered in the first cycle after reset
        job = make_job(bench, length, slots)
        bench.add_job(job)
        await reset
        await bench.run_until_idle(budget([job]))
        assert job in bench.done



# Scrambled captures

def live_job(bench, end_cycle, latency=None, tag=None):
    """A scrambled capture ending at end_cycle, offered 1 to 4 cycles later."""
    rng = bench.rng
    latency = rng.randint(1, 4) if latency is None else latency
    tag = rng.randrange(8) if tag is None else tag
    return ScrambledJob(tag, end_cycle, latency, random_live_taps(rng))


def periodic_job(bench, length, slots, end_cycle):
    job = make_job(bench, length, slots)
    job.offer_at = end_cycle
    return job


@cocotb.test()
async def scrambled_drain(dut):
    """Scrambled captures alone: each result bank leaves as one code of 64 taps in tap order
    with the scrambled flag, every pair is read once in order, and the bank is released right
    after its last read. At full rate a drain takes 32 read cycles; under backpressure nothing
    is lost or repeated."""
    bench = await new_bench(dut)
    for ready in (1.0, 0.5, 0.1):
        bench.ready_probability = ready
        jobs = []
        start = bench.cycle + 5
        for index in range(6):
            job = live_job(bench, start + int(60 / ready) * index)
            jobs.append(job)
            bench.add_scrambled(job)
        await bench.run_until_idle(6 * int(600 / ready))
        assert not bench.live_dropped, "a scrambled capture was dropped with the bank free"
        for job in jobs:
            assert job in bench.done and job.received == LIVE_TAPS // 2
            span = job.reads[-1][0] - job.reads[0][0] + 1
            if ready == 1.0:
                assert job.reads[0][0] - job.take_cycle <= 3, (
                    f"drain {job.serial} started {job.reads[0][0] - job.take_cycle} cycles "
                    "after its take")
                assert span == LIVE_TAPS // 2, f"drain {job.serial} read the bank in {span} cycles"
        dut._log.info(f"ready {ready}: {len(jobs)} drains checked, last one read in {span} cycles")


async def run_pattern(bench, length, slots, periods, burst_periods, patterns, spread=None):
    """A receiver pattern run back to back: A periodic captures of P periods, then one scrambled
    capture of P_S + G periods, with the capture ends as the chip stream would give them."""
    rng = bench.rng
    period_cycles = length / 2
    guard = ceil_div(64, length)
    time = bench.cycle + 20.0
    jobs = []
    for _ in range(patterns):
        for _ in range(rng.choice(spread or (0, 1, 2))):
            time += rng.choice(periods) * period_cycles
            job = periodic_job(bench, length, slots, int(time))
            jobs.append(job)
            bench.add_job(job)
        time += (rng.choice(burst_periods) + guard) * period_cycles
        job = live_job(bench, int(time))
        jobs.append(job)
        bench.add_scrambled(job)
    await bench.run_until_idle(int(time - bench.cycle) * 3 + 5000)
    return jobs


@cocotb.test()
async def scrambled_order(dut):
    """Scrambled and periodic captures mixed as the pattern gives them, N = 15 and 127: taps
    leave in the order in which the captures ended, a drain waits for the correlation of the
    periodic capture before it, and a periodic job that ends during a drain waits for it."""
    bench = await new_bench(dut)
    waited = blocked = 0
    for length, codes, periods, burst in ((15, 1, (2, 3), (1, 2, 4)),
                                          (127, 2, (4, 5), (1, 3)),
                                          (31, 1, (1, 2), (1,))):
        slots = [mseq(length), gold(length, 0, 1)][:codes]
        bench.set_slots(slots, length)
        await bench.wait_cycles(4)
        for ready in (1.0, 0.6):
            bench.ready_probability = ready
            dropped = len(bench.live_dropped)
            jobs = await run_pattern(bench, length, slots, periods, burst, patterns=12)
            live = [job for job in jobs if isinstance(job, ScrambledJob) and not job.dropped]
            periodic = [job for job in jobs if not isinstance(job, ScrambledJob)]
            assert all(job in bench.done for job in live + periodic)
            waited += sum(job.reads[0][0] - job.take_cycle > 8 for job in live)
            blocked += sum(job.take_cycle - job.end_cycle > 3 for job in periodic)
            dut._log.info(
                f"N = {length}, K = {codes}, ready {ready}: {len(periodic)} periodic and "
                f"{len(live)} scrambled captures in order, "
                f"{len(bench.live_dropped) - dropped} scrambled dropped for a held bank")
            if ready == 1.0 and length != 31:
                assert len(bench.live_dropped) == dropped, "scrambled capture dropped at full rate"
    assert waited, "no drain waited for a correlation ahead of it"
    assert blocked, "no periodic job waited for a drain ahead of it"


@cocotb.test()
async def scrambled_order_tie(dut):
    """A periodic capture that ends while a drain is held by backpressure waits for it, and a
    scrambled job offered in the cycle in which it could be taken, or later, goes after it."""
    bench = await new_bench(dut)
    length = 31
    slots = [mseq(length)]
    bench.set_slots(slots, length)
    await bench.wait_cycles(4)
    seen_tie = 0
    for delay in range(0, 10):
        bench.ready_probability = 0.0
        start = bench.cycle + 5
        first = live_job(bench, start, latency=1)
        bench.add_scrambled(first)
        await until(bench, lambda: len(first.reads) >= 3, 400, "drain under backpressure")
        held = periodic_job(bench, length, slots, bench.cycle + 2)
        bench.add_job(held)
        await until(bench, lambda: held.end_cycle is not None, 100, "offer of the periodic job")
        await bench.wait_cycles(5)
        assert held.take_cycle is None, "periodic job taken during a drain"
        bench.ready_probability = 1.0
        await until(bench, lambda: first.release_cycle is not None, 400, "release of the bank")
        second = live_job(bench, first.release_cycle + delay, latency=1)
        bench.add_scrambled(second)
        await bench.run_until_idle(2000)
        assert second in bench.done and held in bench.done
        seen_tie += int(held.take_cycle == second.offer_at)
        dut._log.info(f"delay {delay}: periodic taken at release + "
                      f"{held.take_cycle - first.release_cycle}, scrambled offered at release + "
                      f"{second.offer_at - first.release_cycle}, taken at release + "
                      f"{second.take_cycle - first.release_cycle}")
    assert seen_tie, "no scrambled offer met a periodic take"


@cocotb.test()
async def scrambled_reset(dut):
    """Reset in the middle of a drain and of a drain waiting for a correlation: nothing moves in
    reset, and a scrambled job offered in the first cycle after reset is drained whole."""
    bench = await new_bench(dut, ready=0.7)
    length = 63
    slots = [mseq(length)]
    bench.set_slots(slots, length)
    await bench.wait_cycles(4)
    for stop_after, with_periodic in ((12, False), (20, True)):
        start = bench.cycle + 2
        if with_periodic:
            bench.add_job(periodic_job(bench, length, slots, start))
        bench.add_scrambled(live_job(bench, start + 3))
        await bench.wait_cycles(stop_after)
        assert bench.live_bank is not None, "no drain in flight at the reset"
        reset = cocotb.start_soon(bench.reset(4))
        await bench.wait_cycles(2)
        await reset
        job = live_job(bench, bench.cycle, latency=0)
        bench.add_scrambled(job)
        await bench.run_until_idle(1000)
        assert job in bench.done


# Job latencies of the real units, in cycles after the capture's last chip
ACC_JOB_LATENCY = 2
LIVE_DECIDE_LATENCY = 4


def periodic_after(bench, length, slots, last_chip):
    """A periodic capture whose last chip comes at last_chip, offered as the accumulator does."""
    job = make_job(bench, length, slots)
    job.last_chip = last_chip
    job.offer_at = last_chip + ACC_JOB_LATENCY
    return job


def live_after(bench, last_chip, job_latency, pending_latency, drop=False):
    return ScrambledJob(bench.rng.randrange(8), last_chip, job_latency,
                        random_live_taps(bench.rng), pending_latency=pending_latency,
                        decide_latency=LIVE_DECIDE_LATENCY, drop=drop)


@cocotb.test()
async def scrambled_order_pending(dut):
    """A scrambled capture followed by a periodic capture of one period at N = 15. The live
    correlator raises pending 1 or 2 cycles after the scrambled capture's last chip and offers
    its job 7 to 12 cycles after it, and the accumulator offers its job 2 cycles after the
    periodic capture's last chip. The periodic capture has 15 chips, or 13 past a slipped unit,
    and starts beside the scrambled capture's last chip or in the next cycle. The drain must go
    first in every case, including those in which the periodic job is offered first. A capture
    that lowers pending without a job holds no periodic job back."""
    bench = await new_bench(dut)
    length = 15
    slots = [mseq(length)]
    bench.set_slots(slots, length)
    await bench.wait_cycles(4)
    cases = periodic_first = 0
    for pending_latency in (1, 2):
        for job_latency in (7, 8, 9, 12):
            for chips in (15, 13):
                for beside in (True, False):
                    # One pattern of A = 1, P = 1, P_S = 1 and G = 5: a periodic capture, the
                    # scrambled one 45 cycles later, and the next periodic capture
                    start = bench.cycle + 4
                    before = periodic_after(bench, length, slots, start)
                    live_end = start + 45
                    live = live_after(bench, live_end, job_latency, pending_latency)
                    spread = ceil_div(chips - 1, 2) if beside else ceil_div(chips, 2)
                    after = periodic_after(bench, length, slots, live_end + spread)
                    bench.add_job(before)
                    bench.add_scrambled(live)
                    bench.add_job(after)
                    await bench.run_until_idle(1000)
                    assert all(job in bench.done for job in (before, live, after))
                    assert live.take_cycle < after.take_cycle, (
                        f"pending +{pending_latency}, job +{job_latency}, {chips} chips: periodic "
                        f"job taken at +{after.take_cycle - live_end}, drain at "
                        f"+{live.take_cycle - live_end}")
                    cases += 1
                    periodic_first += int(after.offer_at <= live.offer_at)
    dut._log.info(f"{cases} cases in order, {periodic_first} with the periodic job offered no "
                  "later than the drain job")
    assert periodic_first >= 8, "too few cases that the job offer alone would order wrongly"

    # Pending that falls without a job: the periodic job behind it waits at most until the fall
    for pending_latency in (1, 2):
        for spread in (1, 7):
            start = bench.cycle + 4
            live = live_after(bench, start, 7, pending_latency, drop=True)
            after = periodic_after(bench, length, slots, start + spread)
            bench.add_scrambled(live)
            bench.add_job(after)
            await bench.run_until_idle(1000)
            assert after in bench.done and live.dropped
            assert after.take_cycle <= max(after.offer_at, live.pending_until), (
                f"periodic job offered at +{after.offer_at - start} taken at "
                f"+{after.take_cycle - start} behind a pending that fell at "
                f"+{live.pending_until - start}")


@cocotb.test()
async def scrambled_order_real_latency(dut):
    """Patterns at N = 15 with the job latencies of the real units: one or two periodic captures,
    the first of them a single period (sometimes 13 chips, past a slipped unit), then a scrambled
    capture of P_S + G periods, with the chips at two a cycle. Under backpressure some drains are
    held, periodic jobs wait behind them and scrambled captures are dropped for a held bank. The
    taps must leave in the order in which the captures ended."""
    length = 15
    guard = ceil_div(64, length)
    bench = await new_bench(dut)
    slots = [mseq(length)]
    bench.set_slots(slots, length)
    await bench.wait_cycles(4)
    for ready, patterns in ((1.0, 40), (0.7, 40)):
        bench.ready_probability = ready
        base = bench.cycle + 10
        chip = 0
        jobs = []
        for _ in range(patterns):
            for index in range(bench.rng.choice((1, 2))):
                periods = 1 if index == 0 and bench.rng.random() < 0.6 else bench.rng.choice((4, 6))
                chips = periods * length
                if periods == 1 and bench.rng.random() < 0.3:
                    chips -= 2
                chip += chips
                job = periodic_after(bench, length, slots, base + (chip - 1) // 2)
                jobs.append(job)
                bench.add_job(job)
            chip += (bench.rng.choice((1, 2)) + guard) * length
            job = live_after(bench, base + (chip - 1) // 2, 7, 1)
            jobs.append(job)
            bench.add_scrambled(job)
        await bench.run_until_idle(chip + 5000)
        periodic = [job for job in jobs if not isinstance(job, ScrambledJob)]
        live = [job for job in jobs if isinstance(job, ScrambledJob)]
        assert not any(job.buffer_waited for job in periodic), (
            "a periodic job waited for its buffer, so the pattern is too dense for this case")
        kept = [job for job in live if not job.dropped]
        assert all(job in bench.done for job in periodic + kept)
        close = sum(1 for job in periodic for other in kept
                    if 0 < job.offer_at - other.end_cycle <= 9)
        dut._log.info(f"ready {ready}: {len(periodic)} periodic and {len(kept)} scrambled "
                      f"captures in order, {len(live) - len(kept)} scrambled dropped, "
                      f"{close} periodic jobs offered within 9 cycles of a scrambled end")
        assert close >= 10, "too few periodic captures right behind a scrambled one"
