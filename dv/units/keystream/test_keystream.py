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
    """Starts at the edges of preparation, each naming the stream the prepared buffer holds: a
    start before ready (chips come late, still right), a start in the cycle the position moves,
    a second start of the same stream, a start together with a load, and a start as the position
    goes away."""
    bench = KeystreamBench(dut, 8)
    await bench.start()
    bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
    bench.set_position(bench.rng.getrandbits(64))
    await bench.run(3)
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

    # A commit's load in the cycle of a start: the start keeps the stream of its own epoch
    bench.set_position(bench.rng.getrandbits(64))
    await bench.wait_ready()
    bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
    await bench.cycle(bench.random_want(), start=True, load=True)
    await bench.run(300)

    # The position goes invalid in the cycle of a start: the prepared stream still starts
    bench.set_position(bench.rng.getrandbits(64))
    await bench.wait_ready()
    bench.set_position(0, valid=0)
    await bench.cycle(bench.random_want(), start=True)
    await bench.run(50)
    assert bench.cases["late"] == 0 and bench.cases["prepared"] == 10, bench.cases
    assert bench.chips_checked > 2000


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_prepared_kept_without_position(dut):
    """A prepared stream survives a spell with no position: a start that names it is served at
    once and at full rate, and the same position shown again is ready in the next cycle."""
    bench = KeystreamBench(dut, 10)
    await bench.start()
    bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
    await bench.cycle(load=True)
    for trial in range(24):
        position = bench.rng.getrandbits(64)
        bench.set_position(position)
        if trial % 3 == 0:
            # The position goes away while its blocks are still on their way
            await bench.run(bench.rng.randint(1, 8))
        else:
            # Ready reads a cycle behind the position
            await bench.cycle(bench.random_want())
            await bench.wait_ready()
        bench.set_position(0, valid=0)
        await bench.run(bench.rng.randint(1, 120))
        if trial % 2 == 0:
            bench.set_position(position)
            await bench.cycle(bench.random_want())
            await bench.cycle(bench.random_want())
            assert bench.last_ready, f"trial {trial}: not ready a cycle after the position returned"
        await bench.run(READY_BOUND)
        await bench.cycle(bench.random_want(), pulse=(position, bench.epoch))
        assert bench.current_guaranteed, f"trial {trial}: the kept stream was not ready at its start"
        await bench.run(60, want=full_rate)
    assert bench.cases["late"] == 0 and bench.cases["prepared"] == 24, bench.cases
    assert bench.full_rate_cycles > 24 * 50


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
        # A commit in the first cycle after reset, or the slot start of the position that stayed
        # valid through reset, which finds nothing prepared yet and claims nothing
        if trial % 2 == 0:
            bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
            await bench.cycle(bench.random_want(), load=True)
        else:
            await bench.cycle(bench.random_want(), announce=bench.target())
        await bench.wait_ready()
        await bench.cycle(bench.random_want(), start=True)
        await bench.run(200)
    assert bench.cases["late"] == 0, bench.cases
    assert bench.chips_checked > 4000


# Numberer order
# The numberer announces each slot and moves its position to the next slot in the same cycle. The
# live correlator's start for the slot comes 5 to 60 cycles later, once the capture before has
# taken its burst, and the capture then takes exactly its burst.

HOLD_CYCLES = 96
POSITION_DELAY = 10
LIVE_START_LATEST = 60


def slot_plan(rng, slot_count, spacing, burst, commits, first_slot, anchored):
    """Slots and numberer positions around scrambler commits.

    commits[0] is the load that starts the run. A slot takes the newest set whose hold has ended
    at its start. With anchored, every set counts its slots from its own random base, else the
    positions run on across the commits as after a key or counter change. Returns the slot start
    cycles, each slot's set and position, and the position of slot j under set s."""
    starts = [first_slot + k * spacing for k in range(slot_count)]
    slot_set = [max(s for s, cycle in enumerate(commits) if cycle + HOLD_CYCLES <= start)
                for start in starts]
    base = [rng.getrandbits(64) for _ in commits]
    first = [next((k for k in range(slot_count) if slot_set[k] == s), slot_count)
             for s in range(len(commits))]

    def position(j, s):
        if not anchored:
            return (base[0] + j * burst) % (1 << 64)
        return (base[s] + max(0, j - first[s]) * burst) % (1 << 64)

    slots = [position(k, slot_set[k]) for k in range(slot_count)]
    return starts, slot_set, slots, position


async def numbered_run(bench, slot_count, spacing, burst, delay, commits=(0,), anchored=False,
                       want=None, first_slot=None):
    """A run of slots in numberer order, with scrambler commits at the given cycles."""
    rng = bench.rng
    commits = list(commits)
    if first_slot is None:
        first_slot = HOLD_CYCLES + rng.randint(0, 20)
    starts, slot_set, slots, position = slot_plan(rng, slot_count, spacing, burst, commits,
                                                  first_slot, anchored)
    set_epoch = []
    announce_at = {cycle: k for k, cycle in enumerate(starts)}
    commit_at = {cycle: s for s, cycle in enumerate(commits)}
    # The set of a commit comes into force when its hold ends
    force_at = {}
    queue = []
    remaining = 0
    pulses = 0
    cases_before = dict(bench.cases)
    next_slot = 0
    latest = -1
    cycle = 0
    load_cycle = None
    load_to_ready = []
    run_start = bench.cycle_index
    first_set_pulses = set()
    while pulses < slot_count or remaining:
        # Cycles from a load to ready under the new set; ready is read a cycle after its inputs
        if load_cycle is not None and bench.last_ready and cycle > load_cycle + 1:
            load_to_ready.append(cycle - 1 - load_cycle)
            load_cycle = None
        load = False
        announce = None
        pulse = None
        if cycle in force_at:
            bench.set_force(force_at[cycle])
        if cycle in commit_at:
            latest = commit_at[cycle]
            bench.set_scrambler(rng.getrandbits(128), rng.getrandbits(128))
            set_epoch.append(bench.epoch)
            force_at[cycle + HOLD_CYCLES] = bench.epoch
            load = True
            load_cycle = cycle
            if latest:
                bench.set_position(position(next_slot, latest))
        if cycle == POSITION_DELAY:
            bench.set_position(position(0, latest))
        if cycle in announce_at:
            k = announce_at[cycle]
            announce = (slots[k], set_epoch[slot_set[k]])
            queue.append((k, cycle + delay(k)))
            next_slot = k + 1
            bench.set_position(position(next_slot, latest))
        take_want = 0
        if remaining:
            take_want = min(remaining, want() if want else bench.random_want())
        elif queue and cycle >= queue[0][1]:
            k, _ = queue.pop(0)
            pulse = (slots[k], set_epoch[slot_set[k]])
            pulses += 1
            if k and slot_set[k] != slot_set[k - 1]:
                first_set_pulses.add(cycle)
        taken = await bench.cycle(take_want, load=load, announce=announce, pulse=pulse)
        remaining = burst if pulse else remaining - taken
        cycle += 1
    await bench.run(20, want=lambda: 0)
    cases = {name: bench.cases[name] - cases_before[name] for name in bench.cases}
    assert cases["late"] == 0, f"late starts in numberer order: {cases}"
    assert sum(cases.values()) == slot_count
    in_hold = sum(1 for start in starts
                  if any(commit <= start < commit + HOLD_CYCLES for commit in commits[1:]))
    bench.load_to_ready += load_to_ready
    # Starts of the first slot of a new set whose stream may not have been buffered yet
    unready = [cycle - run_start for cycle in bench.unready_starts
               if cycle >= run_start and cycle - run_start in first_set_pulses]
    if unready:
        cocotb.log.info("first slot of a new set started before ready at run cycles %s",
                        unready)
    bench.unready_first_slots += len(unready)
    return cases, in_hold


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_numbered_back_to_back(dut):
    """A = 0, N = 15, P_S = 1: slots 45 cycles apart, each live start 5 to 60 cycles after its
    slot, so a slot is often announced before the start of the one before and is prepared in the
    third buffer. Every run begins with the first slot after a load."""
    bench = KeystreamBench(dut, 11)
    await bench.start()
    delays = [lambda k: 5, lambda k: 60, lambda k: 5 if k % 2 else 60,
              lambda k: bench.rng.randint(5, 60)]
    totals = {"prepared": 0, "continued": 0}
    for run, delay in enumerate(delays * 2):
        cases, _ = await numbered_run(bench, 30, 45, 15, delay,
                                      want=full_rate if run >= len(delays) else None)
        for name in totals:
            totals[name] += cases[name]
    dut._log.info("starts: %s", totals)
    assert totals["prepared"], totals
    assert bench.chips_checked == 8 * 30 * 15


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_numbered_longer_slots(dut):
    """Slots of other lengths and spacings (A = 1 and more, bursts across block boundaries)."""
    bench = KeystreamBench(dut, 12)
    await bench.start()
    for burst, spacing in ((255, 500), (127 * 3, 700), (1023, 1200), (31, 90)):
        await numbered_run(bench, 6, spacing, burst, lambda k: bench.rng.randint(5, 60))
    assert bench.chips_checked == 6 * (255 + 381 + 1023 + 31)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_numbered_commit_in_hold(dut):
    """Commits swept across the slot period at A = 0, N = 15, P_S = 1: slots that start in the
    96-cycle hold take the old epoch while the prepared buffer holds the new one. Commits that
    keep the positions running (key or counter) and ones that move them (anchor) both come, and
    the epochs wrap, so a stream of an older set of the same epoch is never taken."""
    bench = KeystreamBench(dut, 13)
    await bench.start()
    in_hold = 0
    for run in range(12):
        offset = run * 4
        commits = [0] + [HOLD_CYCLES + 20 + offset + 45 * 5 * index for index in range(1, 5)]
        cases, held = await numbered_run(
            bench, 26, 45, 15, lambda k: bench.rng.randint(5, 60), commits=commits,
            anchored=run % 2 == 1)
        in_hold += held
    dut._log.info("load to ready: worst %d cycles over %d commits", max(bench.load_to_ready),
                  len(bench.load_to_ready))
    assert in_hold >= 12 * 4, f"only {in_hold} slots started in a hold"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_numbered_commit_spaced_slots(dut):
    """Slots far apart, as with periodic captures between them: a commit up to 95 cycles before
    a slot, so the slot starts in the hold and takes the old set's stream, which the load kept in
    its buffer."""
    bench = KeystreamBench(dut, 14)
    await bench.start()
    for run in range(8):
        spacing = 300
        first_slot = HOLD_CYCLES + 20
        commit = first_slot + 2 * spacing - bench.rng.randint(0, HOLD_CYCLES - 1)
        cases, held = await numbered_run(bench, 6, spacing, 255,
                                         lambda k: bench.rng.randint(5, 60),
                                         commits=[0, commit], anchored=run % 2 == 1,
                                         first_slot=first_slot)
        assert held == 1 and cases["prepared"] + cases["continued"] == 6, (held, cases)


# Late starts, provoked on purpose. These run with the checker's late assertion off, and the
# bench expects the late status exactly where the hand-over rules give one.


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_late_provoked(dut):
    """Starts that name a stream that is neither prepared nor running on: a skipped slot, a
    capture that stopped short of its burst, a start under the older epoch after a commit (its
    key comes from the kept set), and a start in the first cycle after reset."""
    bench = KeystreamBench(dut, 21)
    await bench.start()
    rng = bench.rng
    bench.set_scrambler(rng.getrandbits(128), rng.getrandbits(128))
    position = rng.getrandbits(64)
    bench.set_position(position)
    await bench.cycle(load=True)
    await bench.wait_ready()
    await bench.cycle(announce=(position, bench.epoch))
    await bench.run(10, want=lambda: 0)
    await bench.cycle(pulse=(position, bench.epoch))
    bench.set_position(position + 15)
    await bench.run(30, want=lambda: 0)
    expected = []

    # A skipped slot: the start names the slot after the prepared one
    expected.append(bench.cycle_index)
    await bench.cycle(pulse=(position + 30, bench.epoch))
    await bench.run(100)

    # A capture that stops short: the next slot is neither running on nor prepared
    bench.set_position(position + 1000)
    await bench.wait_ready()
    await bench.cycle(start=True)
    await bench.run(3, want=lambda: 1)
    expected.append(bench.cycle_index)
    await bench.cycle(pulse=(position + 1000 + 15, bench.epoch))
    await bench.run(100)

    # A commit, then a start under the older epoch at a new position
    old_epoch = bench.epoch
    bench.set_scrambler(rng.getrandbits(128), rng.getrandbits(128))
    bench.set_position(rng.getrandbits(64))
    await bench.cycle(load=True)
    await bench.run(20)
    expected.append(bench.cycle_index)
    await bench.cycle(pulse=(rng.getrandbits(64), old_epoch))
    await bench.run(150)

    # A start in the first cycle after reset
    await bench.reset(check_outputs=True)
    expected.append(bench.cycle_index)
    await bench.cycle(pulse=bench.target())
    await bench.run(150)
    assert bench.late_cycles == expected, f"late at {bench.late_cycles}, expected {expected}"
    assert bench.chips_checked > 500


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_late_swap_without_position(dut):
    """A start takes the prepared stream while no position is shown, and a second start names the
    same stream again. The bank handed back by the swap must not serve it from its old name, so
    the second start is late and its chips restart at the stream's first chip."""
    bench = KeystreamBench(dut, 22)
    await bench.start()
    expected = []
    bench.set_scrambler(bench.rng.getrandbits(128), bench.rng.getrandbits(128))
    await bench.cycle(load=True)
    for trial in range(8):
        first = bench.rng.getrandbits(64)
        second = bench.rng.getrandbits(64)
        bench.set_position(first)
        await bench.cycle(bench.random_want())
        await bench.wait_ready()
        await bench.cycle(start=True)
        await bench.run(bench.rng.randint(12, 40))
        bench.set_position(second)
        await bench.cycle(bench.random_want())
        await bench.wait_ready()
        bench.set_position(0, valid=0)
        await bench.cycle(bench.random_want(), pulse=(second, bench.epoch))
        await bench.run(bench.rng.randint(2, 30))
        expected.append(bench.cycle_index)
        await bench.cycle(bench.random_want(), pulse=(second, bench.epoch))
        await bench.run(120)
    assert bench.late_cycles == expected, f"late at {bench.late_cycles}, expected {expected}"
    assert bench.chips_checked > 1000


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_late_random_events(dut):
    """Moves, losses of the position, loads, slot starts and live starts at random cycles, also
    together, with random takes, against the model for 40,000 cycles."""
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
        announce = None
        if rng.random() < 0.01:
            announce = bench.default_start() if rng.random() < 0.8 else (
                rng.getrandbits(64), rng.randrange(2))
        pulse = None
        if rng.random() < 0.01:
            choice = rng.random()
            if choice < 0.6:
                pulse = bench.default_start()
            elif choice < 0.8 and bench.current is not None:
                pulse = (bench.current_position(), bench.current_epoch)
            else:
                pulse = (rng.getrandbits(64), rng.randrange(2))
        starts += pulse is not None
        await bench.cycle(bench.random_want(), load=load, announce=announce, pulse=pulse)
    dut._log.info("starts: %s", bench.cases)
    assert starts > 300 and bench.chips_checked > 30000, (
        f"{starts} starts, {bench.chips_checked} chips checked")
    assert all(bench.cases.values()), bench.cases


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_numbered_commit_after_claim(dut):
    """Commits 0 to 8 cycles after a slot start whose live start comes 60 cycles late: the slot
    has claimed the prepared stream, so the new set's preparation waits for that start."""
    bench = KeystreamBench(dut, 15)
    await bench.start()
    worst = 0
    for run in range(18):
        first_slot = HOLD_CYCLES + 20
        commit = first_slot + 2 * 45 + run % 9
        before = len(bench.load_to_ready)
        await numbered_run(bench, 8, 45, 15, lambda k: 60, commits=[0, commit],
                           anchored=run >= 9, first_slot=first_slot)
        worst = max([worst] + bench.load_to_ready[before + 1:])
    dut._log.info("load to ready after a claim: worst %d cycles", worst)
    assert 0 < worst <= LIVE_START_LATEST + READY_BOUND, worst
