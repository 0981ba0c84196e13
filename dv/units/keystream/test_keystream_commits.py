"""Scrambler commits just before consecutive slots: every slot is served under the set it takes."""

import cocotb

from keystream_bench import CHIPS_PER_CYCLE, POSITION_MOD, KeystreamBench

# A load's set comes into force this many cycles after the load, unless another load comes first
HOLD_CYCLES = 128
# The numberer decides a slot this many cycles before it announces it
DECISION_LEAD = 4
# The next slot's position shows this many cycles after the announcement of the slot before
POSITION_SHOW = 2
# After a load the position is invalid until this many cycles later
LOAD_BLANK = 3
# Control holds back the load of a commit that comes this soon after a hold's end
SETTLE_CYCLES = 8


class SetPlan:
    """Commits at given cycles and the set that each cycle has in force, as control holds them.

    A commit's hold starts at its cycle, and its load comes then or, within SETTLE_CYCLES of a
    hold's end, once they have passed. Commits whose loads fall together load the last one."""

    def __init__(self, commits):
        self.commits = sorted(commits)
        self.in_force_from = []
        for index, commit in enumerate(self.commits):
            later = [other for other in self.commits[index + 1:] if other <= commit + HOLD_CYCLES]
            self.in_force_from.append(None if later else commit + HOLD_CYCLES)
        switches = [cycle for cycle in self.in_force_from if cycle is not None]
        self.loads = []
        for commit in self.commits:
            settling = [switch for switch in switches if switch <= commit < switch + SETTLE_CYCLES]
            self.loads.append(settling[0] + SETTLE_CYCLES if settling else commit)

    def in_force(self, cycle):
        """Index of the set in force at cycle, or None before the first one."""
        chosen = None
        for index, start in enumerate(self.in_force_from):
            if start is not None and start <= cycle:
                chosen = index
        return chosen

    def committed(self, cycle):
        """Index of the last set loaded at or before cycle."""
        chosen = None
        for index, load in enumerate(self.loads):
            if load <= cycle and self.loaded_at(load) == index:
                chosen = index
        return chosen

    def loaded_at(self, cycle):
        """Index of the set that loads in cycle, the last of those that fall together, or None."""
        loaded = [index for index, load in enumerate(self.loads) if load == cycle]
        return loaded[-1] if loaded else None


async def commit_run(bench, spacing, burst, loads, anchored, delay, want, slot_count,
                     first_slot):
    """Slots every spacing cycles from first_slot, each taking burst chips, with loads at the
    given cycles. The unit is driven as the numberer and control drive it, and every start is
    checked against the set that was in force at its slot's decision."""
    rng = bench.rng
    plan = SetPlan(loads)
    announces = [first_slot + k * spacing for k in range(slot_count)]
    slot_set = [plan.in_force(cycle - DECISION_LEAD) for cycle in announces]
    assert None not in slot_set, "a slot comes before the first set is in force"
    keys = [rng.getrandbits(128) for _ in plan.loads]
    counters = [rng.getrandbits(128) for _ in plan.loads]
    bases = [rng.getrandbits(64) for _ in plan.loads]
    if not anchored:
        bases = [bases[0]] * len(bases)
    epochs = [None] * len(plan.loads)

    def position(slot, set_index):
        return (bases[set_index] + slot * burst) % POSITION_MOD

    def next_slot(cycle):
        return next((k for k, announce in enumerate(announces)
                     if announce + POSITION_SHOW > cycle), slot_count)

    # This test drives the set in force itself
    bench.set_force(bench.force_epoch)
    late_before = bench.cases["late"]
    queue = []
    remaining = 0
    started = 0
    cycle = 0
    while started < slot_count or remaining:
        # Control: the set in force and a load
        index = plan.loaded_at(cycle)
        load = index is not None
        if load:
            bench.set_scrambler(keys[index], counters[index])
            epochs[index] = bench.epoch
        in_force = plan.in_force(cycle)
        if in_force is not None:
            bench.set_force(epochs[in_force])

        # Numberer: the committed set's next slot, blank for a few cycles after a load
        committed = plan.committed(cycle)
        last_load = plan.loads[committed] if committed is not None else None
        if committed is None:
            bench.set_position(0, valid=0)
        elif last_load < cycle < last_load + LOAD_BLANK:
            bench.set_position(0, valid=0)
        else:
            # In a load's own cycle the position is still the one of the set loaded before it
            shown = committed
            if cycle == last_load and committed:
                shown = plan.committed(cycle - 1)
            slot = next_slot(cycle)
            bench.set_position(position(slot, shown), valid=int(slot < slot_count))

        announce = None
        if cycle in announces:
            k = announces.index(cycle)
            announce = (position(k, slot_set[k]), epochs[slot_set[k]])
            queue.append((k, cycle + delay()))

        pulse = None
        take_want = 0
        expected = None
        if remaining:
            take_want = min(remaining, want())
        elif queue and cycle >= queue[0][1]:
            k, _ = queue.pop(0)
            expected = (k, slot_set[k])
            pulse = (position(k, slot_set[k]), epochs[slot_set[k]])
        taken = await bench.cycle(take_want, load=load, announce=announce, pulse=pulse)
        if pulse is not None:
            k, set_index = expected
            # A stream that runs on keeps its first start's reference, read on from there
            stream = bench.current
            assert (stream.key, stream.counter, bench.current_position()) == (
                keys[set_index], counters[set_index], position(k, set_index)), (
                f"slot {k} was served under another set than set {set_index}, which was in "
                f"force at its decision (loads {plan.loads}, slots {announces})")
            started += 1
            remaining = burst
        else:
            remaining -= taken
        cycle += 1
    await bench.run(10, want=lambda: 0)
    assert bench.cases["late"] == late_before, (
        f"late start with loads {plan.loads} and slots {announces}")
    return slot_set


def spread(values, count):
    return [values[(k * len(values)) // count] for k in range(count)]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_two_commits_before_consecutive_slots(dut):
    """Commit B lands 60 to 330 cycles before slot 2 and commit C 60 to 330 cycles before slot 3,
    slots 201 cycles apart with bursts of 62 chips (A = 1, N = 31, P_S = 2), so slot 2 starts in
    B's hold and slot 3 in C's hold, or either commit lands in the other's hold. Counter-only
    commits and commits that move the positions alternate."""
    bench = KeystreamBench(dut, 31)
    await bench.start()
    offsets = list(range(60, 331, 30)) + [66, 127, 128, 129]
    spacing = 201
    first_slot = HOLD_CYCLES + 20
    runs = 0
    previous_sets = 0
    for before_b in offsets:
        for before_c in offsets:
            slot_b = first_slot + 2 * spacing
            loads = {0, slot_b - before_b, slot_b + spacing - before_c}
            slot_set = await commit_run(
                bench, spacing, 62, loads, anchored=runs % 2 == 1,
                delay=lambda: bench.rng.randint(1, 8),
                want=lambda: 2 if bench.rng.random() < 0.8 else CHIPS_PER_CYCLE,
                slot_count=6, first_slot=first_slot)
            # The slot after a slot that started in a hold takes a set that no earlier slot took
            previous_sets += sum(1 for k in range(1, 6) if slot_set[k] != slot_set[k - 1])
            runs += 1
    dut._log.info("%d runs, %d set changes between slots, %d chips checked", runs,
                  previous_sets, bench.chips_checked)
    assert runs == len(offsets) ** 2 and previous_sets > runs


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_three_commits_in_a_row(dut):
    """Three commits before three consecutive slots at random offsets of 0 to 340 cycles, with
    slot spacings of 45 (A = 0, N = 15, P_S = 1), 100, 201 and 300 cycles, live starts 1 to 60
    cycles after their slots and random takes. Commits land in each other's holds, during the
    slot before, and in the last cycles of a hold."""
    bench = KeystreamBench(dut, 32)
    await bench.start()
    rng = bench.rng
    cases = [(45, 15), (100, 62), (201, 62), (300, 255)]
    runs = 0
    for round_index in range(96):
        spacing, burst = cases[round_index % len(cases)]
        first_slot = HOLD_CYCLES + 20 + rng.randrange(spacing)
        slot = first_slot + rng.randint(2, 3) * spacing
        loads = {0}
        for k in range(3):
            loads.add(max(HOLD_CYCLES + 1, slot + k * spacing - rng.randint(0, 340)))
        if round_index % 8 == 7:
            # The second load in the last cycle that still restarts the first one's hold
            first = min(load for load in loads if load)
            loads.add(first + HOLD_CYCLES)
        slot_count = max(6, (max(loads) - first_slot) // spacing + 4)
        late = round_index % 3 == 0
        await commit_run(
            bench, spacing, burst, loads, anchored=round_index % 2 == 0,
            delay=(lambda: rng.randint(1, 60)) if late else (lambda: rng.randint(1, 8)),
            want=bench.random_want, slot_count=slot_count, first_slot=first_slot)
        runs += 1
    dut._log.info("%d runs, %d chips checked", runs, bench.chips_checked)
    assert bench.chips_checked > 60000
