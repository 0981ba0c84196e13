"""Tests of tbs_keystream against AES-128 of the cryptography package and FIPS-197."""

import cocotb
from cocotb.triggers import Timer

from keystream_bench import CHIPS_PER_CYCLE, READY_BOUND, KeystreamBench, signal_value
from keystream_reference import BLOCK_MOD, aes_block

FIPS_KEY = 0x000102030405060708090A0B0C0D0E0F
FIPS_PLAINTEXT = 0x00112233445566778899AABBCCDDEEFF
FIPS_CIPHERTEXT = 0x69C4E0D86A7B0430D8CDB78070B4C55A


def full_rate():
    return CHIPS_PER_CYCLE


async def numbered_slots(bench, key, counter, first_position, burst_chips, slots, want=None,
                         gap=None):
    """Slots as the numberer gives them: each start takes the prepared position, and the position
    then moves by burst_chips. Every stream is read for burst_chips chips or until the next
    start."""
    position = first_position
    bench.set_scrambler(key, counter)
    bench.set_position(position)
    await bench.cycle(load=True)
    await bench.wait_ready(want)
    for _ in range(slots):
        await bench.cycle(want() if want else bench.random_want(), start=True)
        position = (position + burst_chips) % (1 << 64)
        bench.set_position(position)
        taken = 0
        cycles = 0
        limit = gap or (burst_chips // 2 + READY_BOUND + 4)
        while cycles < limit and (taken < burst_chips or cycles <= READY_BOUND):
            taken += await bench.cycle(want() if want else bench.random_want())
            cycles += 1
        await bench.wait_ready(want)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_fips197_c1(dut):
    """FIPS-197 Appendix C.1 as the stream at counter 00112233..eeff, position 0."""
    bench = KeystreamBench(dut, 1)
    await bench.start()
    assert aes_block(FIPS_KEY, FIPS_PLAINTEXT) == FIPS_CIPHERTEXT, "reference AES disagrees"
    bench.set_scrambler(FIPS_KEY, FIPS_PLAINTEXT)
    bench.set_position(0)
    await bench.cycle(load=True)
    await bench.wait_ready(want=lambda: 0)
    await bench.cycle(start=True)
    bits = []
    while len(bits) < 128:
        chips = signal_value(dut.keystream_livecorr_chips)
        take = await bench.cycle(CHIPS_PER_CYCLE)
        bits += [(chips >> k) & 1 for k in range(take)]
    word = int("".join(str(bit) for bit in bits[:128]), 2)
    assert word == FIPS_CIPHERTEXT, f"block 0 is {word:032x}, expected {FIPS_CIPHERTEXT:032x}"
    assert bits[:4] == [0, 1, 1, 0], "the stream must start with chips +1, -1, -1, +1"
    await bench.run(200, want=full_rate)
    assert bench.chips_checked >= 900


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_random_streams(dut):
    """Random keys, counters and positions (every bit offset class, block boundaries), random
    takes of 0..4 chips with stalls, slots numbered as the numberer does."""
    bench = KeystreamBench(dut, 2)
    await bench.start()
    offsets = [0, 1, 2, 3, 4, 63, 64, 124, 125, 126, 127]
    for run in range(40):
        key = bench.rng.getrandbits(128)
        counter = bench.rng.getrandbits(128)
        offset = offsets[run] if run < len(offsets) else bench.rng.randrange(128)
        position = (bench.rng.getrandbits(56) << 7) | offset
        burst = bench.rng.choice([15 * 8, 255, 255 * 4, 127 * 3 + 1, 1023])
        await numbered_slots(bench, key, counter, position, burst, 3)
    assert bench.chips_checked > 40000, f"only {bench.chips_checked} chips checked"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_counter_wrap(dut):
    """Counter blocks that wrap at 2^128 - 1, also through floor(pos / 128)."""
    bench = KeystreamBench(dut, 3)
    await bench.start()
    cases = [
        (BLOCK_MOD - 1, 0),
        (BLOCK_MOD - 2, 127),
        (BLOCK_MOD - 1, 100),
        (BLOCK_MOD - 3, (1 << 64) - 1),
        (BLOCK_MOD - (1 << 57) + 1, (1 << 64) - 300),
    ]
    for counter, position in cases:
        key = bench.rng.getrandbits(128)
        await numbered_slots(bench, key, counter, position, 640, 2, want=full_rate)
    assert bench.chips_checked > 4000


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_full_rate_bursts(dut):
    """Four chips every cycle for long streams while the next slot is prepared beside them: the
    stream never offers fewer than four chips after its start."""
    bench = KeystreamBench(dut, 4)
    await bench.start()
    for run in range(16):
        key = bench.rng.getrandbits(128)
        counter = bench.rng.getrandbits(128)
        position = bench.rng.getrandbits(64)
        burst = bench.rng.choice([120, 255, 1020, 2048])
        await numbered_slots(bench, key, counter, position, burst, 4, want=full_rate,
                             gap=max(burst // 4, READY_BOUND + 2) + 400)
    assert bench.full_rate_cycles > 10000, f"only {bench.full_rate_cycles} full-rate cycles"


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_average_rate(dut):
    """Two chips a cycle on average in bursts of four and pauses, over long streams."""
    bench = KeystreamBench(dut, 5)
    await bench.start()
    pattern = []

    def bursty():
        if not pattern:
            length = bench.rng.randint(1, 40)
            pattern.extend([CHIPS_PER_CYCLE] * length + [0] * length)
        return pattern.pop(0)

    for run in range(8):
        key = bench.rng.getrandbits(128)
        counter = bench.rng.getrandbits(128)
        await numbered_slots(bench, key, counter, bench.rng.getrandbits(64), 4000, 3,
                             want=bursty, gap=2200)
    assert bench.full_rate_cycles > 30000


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_restart_mid_stream(dut):
    """New positions and loads of a new key while a stream runs: the running stream stays right
    and the next start takes the last position under the last key."""
    bench = KeystreamBench(dut, 6)
    await bench.start()
    key = bench.rng.getrandbits(128)
    counter = bench.rng.getrandbits(128)
    bench.set_scrambler(key, counter)
    bench.set_position(bench.rng.getrandbits(64))
    await bench.cycle(load=True)
    await bench.wait_ready()
    for round_index in range(40):
        await bench.cycle(bench.random_want(), start=True)
        for change in range(bench.rng.randint(1, 6)):
            kind = bench.rng.random()
            if kind < 0.3:
                # A commit: new key and counter, the same or a new position, and a load
                bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
                if bench.rng.random() < 0.5:
                    bench.set_position(bench.rng.getrandbits(64))
                await bench.cycle(bench.random_want(), load=True)
            elif kind < 0.4:
                # The position goes away and comes back
                bench.set_position(0, valid=0)
                await bench.run(bench.rng.randint(1, 20))
                bench.set_position(bench.rng.getrandbits(64))
            else:
                bench.set_position(bench.rng.getrandbits(64))
            await bench.run(bench.rng.randint(1, 70))
        await bench.wait_ready()
        await bench.run(bench.rng.randint(0, 30))
    assert bench.chips_checked > 10000
    assert len(bench.ready_latencies) > 40


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_ready_bound(dut):
    """Positions presented at every phase of a full-rate stream are buffered within 56 cycles."""
    bench = KeystreamBench(dut, 7)
    await bench.start()
    bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
    bench.set_position(5)
    await bench.cycle(load=True)
    await bench.wait_ready()
    await bench.cycle(CHIPS_PER_CYCLE, start=True)
    for trial in range(600):
        bench.set_position(bench.rng.getrandbits(64))
        if trial % 10 == 0:
            bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
            await bench.cycle(CHIPS_PER_CYCLE, load=True)
        # Every cycle checks the bound, and the position may move again before it is met
        await bench.run(bench.rng.choice([READY_BOUND + 1, bench.rng.randint(1, 60)]),
                        want=full_rate)
    worst = max(bench.ready_latencies)
    dut._log.info("ready latencies: worst %d, best %d cycles over %d positions", worst,
                  min(bench.ready_latencies), len(bench.ready_latencies))
    assert worst <= READY_BOUND and len(bench.ready_latencies) > 300


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_start_edges(dut):
    """A start before ready (chips come late, still right), a start in the cycle the position
    moves (the moved position is taken), a second start without a new position and one with no
    position (no chips), a start together with a load, and a start as the position goes away."""
    bench = KeystreamBench(dut, 8)
    await bench.start()
    bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
    for early in (0, 1, 5, 12, 23, 30):
        bench.set_position(bench.rng.getrandbits(64))
        await bench.run(early)
        await bench.cycle(bench.random_want(), start=True)
        await bench.run(300)
        assert bench.current is not None
    bench.set_position(bench.rng.getrandbits(64))
    await bench.wait_ready()
    bench.set_position(bench.rng.getrandbits(64))
    await bench.cycle(bench.random_want(), start=True)
    await bench.run(300)
    await bench.cycle(bench.random_want(), start=True)
    await bench.run(50)
    bench.set_position(0, valid=0)
    await bench.run(3)
    await bench.cycle(bench.random_want(), start=True)
    await bench.run(50)

    # A commit's load in the cycle of a start, with the position unchanged: the new key applies
    bench.set_position(bench.rng.getrandbits(64))
    await bench.wait_ready()
    bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
    await bench.cycle(bench.random_want(), start=True, load=True)
    await bench.run(300)

    # The position goes invalid in the cycle of a start: no stream
    bench.set_position(bench.rng.getrandbits(64))
    await bench.wait_ready()
    bench.set_position(0, valid=0)
    await bench.cycle(bench.random_want(), start=True)
    await bench.run(50)
    assert bench.current is None
    assert bench.chips_checked > 2000


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_mid_stream(dut):
    """Reset in mid-stream and mid-preparation, then a start in the first cycle after reset."""
    bench = KeystreamBench(dut, 9)
    await bench.start()
    for trial in range(20):
        bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
        bench.set_position(bench.rng.getrandbits(64))
        await bench.cycle(load=True)
        await bench.wait_ready()
        await bench.cycle(bench.random_want(), start=True)
        bench.set_position(bench.rng.getrandbits(64))
        await bench.run(bench.rng.randint(1, 120))
        # Asynchronous reset away from the clock edges
        await Timer(bench.rng.randint(1, 1000), unit="ps")
        await bench.reset(cycles=bench.rng.randint(1, 4), check_outputs=True)
        assert signal_value(dut.keystream_livecorr_count) == 0
        assert signal_value(dut.keystream_control_ready) == 0
        # The position that stayed valid through reset is new to the unit
        await bench.cycle(bench.random_want(), start=trial % 2 == 0)
        await bench.run(200)
    assert bench.chips_checked > 4000


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_random_events(dut):
    """Moves, losses of the position, loads and starts at random cycles, also together, with
    random takes, against the model for 40,000 cycles."""
    bench = KeystreamBench(dut, 10)
    await bench.start()
    rng = bench.rng
    bench.set_scrambler(rng.getrandbits(128), rng.getrandbits(128))
    starts = 0
    for _ in range(40000):
        event = rng.random()
        load = False
        if event < 0.004:
            bench.set_scrambler(rng.getrandbits(128), rng.getrandbits(128))
            load = True
        elif event < 0.006:
            bench.set_position(0, valid=0)
        elif event < 0.016:
            # Near the last position, across its block boundary, or anywhere
            if bench.next_valid and rng.random() < 0.5:
                bench.set_position((bench.next_position + rng.randint(1, 300)) % (1 << 64))
            else:
                bench.set_position(rng.getrandbits(64))
        start = rng.random() < 0.01
        starts += start
        await bench.cycle(bench.random_want(), start=start, load=load)
    assert starts > 300 and bench.chips_checked > 30000, (
        f"{starts} starts, {bench.chips_checked} chips checked")
