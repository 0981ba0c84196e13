"""Driver, model and scoreboard of the keystream unit.

Every cycle the bench reads the registered outputs after the falling edge, takes chips within
the offered count and checks them against the reference stream, then drives the inputs for the
next rising edge. The model follows the interface. A scrambler set is named by its epoch, and a
start names the stream it wants by position and epoch, so the expected chips are always those of
that position under the key and counter of that epoch. Which way the unit finds the stream
(prepared, running on, or restarted late) is modelled from the rules of the hand-over, so that a
late start is expected exactly where the rules give one.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import tbs_structs as structs
from keystream_reference import Stream

DEBUG = bool(os.environ.get("TBS_KEYSTREAM_DEBUG"))
CLOCK_PERIOD_NS = 2.778
CHIPS_PER_CYCLE = 4
BLOCK_CYCLES = 11
POSITION_MOD = 1 << structs.KS_POS_W

# The first two blocks of a new position must be buffered this many cycles after it is valid
READY_BOUND = 56

# Two blocks cannot be done sooner than this after a position is presented
READY_FLOOR = 2 * BLOCK_CYCLES


def signal_value(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._name} is unknown: {value}"
    return int(value)


CLAIM_CYCLES = 64
BANKS = 3


class Bank:
    """One stream buffer as the model sees it: the name it restarted at, the set it restarted
    under, whether a slot has claimed it or a load keeps it, and when its preparation began."""

    def __init__(self):
        self.valid = False
        self.in_force = False
        self.epoch = 0
        self.position = 0
        self.key = 0
        self.counter = 0
        self.claimed = False
        self.timer = 0
        self.kept = False
        self.cycle = 0
        self.bound_cycle = 0
        self.ready_seen = False

    def restart(self, name, in_force, key, counter, cycle):
        self.valid = True
        self.in_force = in_force
        self.position, self.epoch = name
        self.key = key
        self.counter = counter
        self.cycle = cycle
        self.bound_cycle = cycle
        self.ready_seen = False

    def name(self):
        return (self.position, self.epoch)


class KeystreamBench:
    def __init__(self, dut, seed):
        self.dut = dut
        # The entry's seed varies the stimulus of every test when the runner is given --seed
        self.rng = random.Random(seed + 1000 * cocotb.RANDOM_SEED)
        self.cycle_index = 0
        # Inputs as driven
        self.epoch = 0
        self.key = 0
        self.counter = 0
        self.sets = {0: (0, 0), 1: (0, 0)}
        self.next_valid = 0
        self.next_position = 0
        # Epoch in force. Unless a test drives it, it follows the committed epoch in the first
        # cycle without a load, as if the hold were that short.
        self.force_epoch = 0
        self.auto_force = True
        # Model
        self.last_valid = 0
        self.last_position = 0
        self.last_epoch = 0
        self.last_force = 0
        self.banks = [Bank() for _ in range(BANKS)]
        self.current_bank = 0
        self.current = None
        self.current_chip = 0
        self.current_epoch = 0
        self.current_live = False
        self.current_guaranteed = False
        self.current_start_cycle = None
        self.late_expected = None
        # Results
        self.chips_checked = 0
        self.ready_latencies = []
        self.full_rate_cycles = 0
        self.cases = {"prepared": 0, "continued": 0, "late": 0}
        self.late_cycles = []
        self.unready_starts = []
        self.unready_first_slots = 0
        self.last_ready = 0
        self.load_to_ready = []

    async def start(self):
        assert len(self.dut.control_scramble_next) == structs.width(structs.SCRAMBLE_CFG_FIELDS), (
            "scramble_cfg_t mirror does not match the port width")
        assert len(self.dut.resampler_keystream_next) == structs.width(
            structs.KEYSTREAM_NEXT_FIELDS), "keystream_next_t mirror does not match the port width"
        assert len(self.dut.resampler_livecorr_start) == structs.width(
            structs.SCRAMBLED_START_FIELDS), "scrambled_start_t mirror does not match the port width"
        self.dut.control_scramble_next.value = 0
        self.dut.control_keystream_key.value = 0
        self.dut.control_scramble_load.value = 0
        self.drive_force()
        self.dut.resampler_keystream_next.value = 0
        self.dut.resampler_livecorr_start.value = 0
        self.dut.livecorr_keystream_start.value = 0
        self.dut.livecorr_keystream_position.value = 0
        self.dut.livecorr_keystream_epoch.value = 0
        self.dut.livecorr_keystream_take.value = 0
        clock = Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns", period_high=CLOCK_PERIOD_NS / 2)
        clock.start(start_high=False)
        await Timer(1, unit="ns")
        await self.reset()

    async def reset(self, cycles=3, check_outputs=False):
        """Hold rst_n low for some cycles; the outputs must be idle throughout."""
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            if check_outputs:
                assert signal_value(self.dut.keystream_livecorr_count) == 0, "count set in reset"
                assert signal_value(self.dut.keystream_control_ready) == 0, "ready set in reset"
                assert signal_value(self.dut.keystream_control_late) == 0, "late set in reset"
        self.dut.livecorr_keystream_start.value = 0
        self.dut.livecorr_keystream_take.value = 0
        self.dut.control_scramble_load.value = 0
        self.dut.resampler_livecorr_start.value = 0
        await ClockCycles(self.dut.clk, 1)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.last_valid = 0
        self.last_position = 0
        self.banks = [Bank() for _ in range(BANKS)]
        self.current_bank = 0
        self.current = None
        self.current_live = False
        self.late_expected = None
        # The unit's registered epochs restart at 0, which is where control restarts them too
        self.epoch_registered = 0
        self.force_registered = 0

    # Inputs that persist
    def set_scrambler(self, key, counter):
        """A new scrambler set. It takes the epoch that is not in force, as control gives it, so a
        second set before the first comes into force takes the same epoch and replaces it."""
        self.epoch = 1 - self.force_epoch
        self.key = key
        self.counter = counter
        self.dut.control_keystream_key.value = key
        self.dut.control_scramble_next.value = structs.pack(
            structs.SCRAMBLE_CFG_FIELDS,
            {"epoch": self.epoch, "enable": 1, "counter": counter,
             "burst_chips": self.rng.getrandbits(27), "anchor": self.rng.getrandbits(48)})

    def set_force(self, epoch):
        """The epoch in force, for tests that model the hold themselves."""
        self.auto_force = False
        self.force_epoch = epoch

    def drive_force(self):
        # A unit without the port has no notion of the set in force, and its tests still run
        if hasattr(self.dut, "control_keystream_epoch"):
            self.dut.control_keystream_epoch.value = self.force_epoch

    def set_position(self, position, valid=1):
        self.next_valid = valid
        self.next_position = position % POSITION_MOD
        self.dut.resampler_keystream_next.value = structs.pack(
            structs.KEYSTREAM_NEXT_FIELDS, {"valid": valid, "position": self.next_position})

    def target(self):
        """Name of the next slot's stream as last driven, or None."""
        return (self.next_position, self.epoch) if self.next_valid else None

    def preparing(self):
        return [bank for index, bank in enumerate(self.banks) if index != self.current_bank]

    def default_start(self):
        """The stream a start names when the test does not say: the next slot's if a buffer
        holds it, else the latest prepared one, else the numberer's next position."""
        target = self.target()
        named = [bank for bank in self.preparing() if bank.valid and bank.in_force]
        if target is not None and any(bank.name() == target for bank in named):
            return target
        if named:
            return max(named, key=lambda bank: bank.cycle).name()
        if target is not None:
            return target
        return (0, self.epoch)

    def current_position(self):
        return (self.current.position + self.current_chip) % POSITION_MOD

    async def cycle(self, want=0, start=False, load=False, announce=None, pulse=None):
        """One clock cycle: check the outputs, take up to want chips, drive the slot start
        (announce), the live correlator's start (start, or pulse with its name) and load."""
        count = signal_value(self.dut.keystream_livecorr_count)
        chips = signal_value(self.dut.keystream_livecorr_chips)
        ready = signal_value(self.dut.keystream_control_ready)
        late = signal_value(self.dut.keystream_control_late)
        self.last_ready = ready
        assert count <= CHIPS_PER_CYCLE, f"cycle {self.cycle_index}: count {count}"

        # Late status, one cycle after the start that was late
        expected_late = self.late_expected == self.cycle_index - 1
        assert late == int(expected_late), (
            f"cycle {self.cycle_index}: late status {late}, expected {int(expected_late)}")
        if late:
            self.late_cycles.append(self.cycle_index - 1)

        # Position of the current stream before this cycle's take, for ready below
        current_name = ((self.current_position(), self.current_epoch)
                        if self.current is not None and self.current_live else None)

        # Offered chips
        if self.current is None:
            assert count == 0, f"cycle {self.cycle_index}: {count} chips with no stream"
        elif self.current_guaranteed and self.cycle_index > self.current_start_cycle:
            assert count == CHIPS_PER_CYCLE, (
                f"cycle {self.cycle_index}: the stream starved with {count} chips, "
                f"{self.cycle_index - self.current_start_cycle} cycles after its start")
            self.full_rate_cycles += 1
        take = min(want, count)
        if take:
            expected = self.current.bits(self.current_chip, take)
            got = [(chips >> k) & 1 for k in range(take)]
            assert got == expected, (
                f"cycle {self.cycle_index}: chips {got} at stream chip {self.current_chip} "
                f"(position {self.current.position}), expected {expected}")
            self.current_chip += take
            self.chips_checked += take

        # Ready: the next slot's blocks, prepared no sooner than two blocks and within the
        # bound, or the current stream running on into the next slot
        last_target = (self.last_position, self.last_epoch) if self.last_valid else None
        target_in_force = self.last_epoch == self.last_force
        holding = [bank for bank in self.preparing()
                   if last_target is not None and bank.valid and bank.name() == last_target
                   and bank.in_force == target_in_force]
        continuing = (last_target is not None and target_in_force
                      and current_name == last_target)
        if ready:
            assert holding or continuing, (
                f"cycle {self.cycle_index}: ready for no prepared or running stream")
            if holding and not continuing:
                # Ready for a prepared stream alone
                bank = min(holding, key=lambda bank: bank.cycle)
                latency = self.cycle_index - bank.cycle
                assert latency >= READY_FLOOR, (
                    f"cycle {self.cycle_index}: ready {latency} cycles after the position")
                if not bank.ready_seen:
                    self.ready_latencies.append(latency)
                for bank in holding:
                    bank.ready_seen = True
        elif holding:
            # A claimed or kept stream that may still lack its blocks goes to the engine first
            # and adds its two blocks to the bound
            latency = self.cycle_index - min(bank.bound_cycle for bank in holding)
            ahead = sum(1 for bank in self.preparing()
                        if (bank.claimed or bank.kept) and bank not in holding
                        and self.cycle_index - bank.cycle < READY_BOUND + latency)
            # So does a current stream that started before its blocks were buffered
            if (self.current is not None and not self.current_guaranteed
                    and self.cycle_index - self.current_start_cycle < READY_BOUND + latency):
                ahead += 1
            bound = READY_BOUND + 2 * BLOCK_CYCLES * ahead
            assert latency <= bound, (
                f"cycle {self.cycle_index}: not ready {latency} cycles after the position")

        # Drive this cycle's inputs
        if self.auto_force and not load:
            self.force_epoch = self.epoch
        if start and pulse is None:
            pulse = self.default_start()
        self.dut.livecorr_keystream_take.value = take
        self.dut.livecorr_keystream_start.value = int(pulse is not None)
        if pulse is not None:
            self.dut.livecorr_keystream_position.value = pulse[0] % POSITION_MOD
            self.dut.livecorr_keystream_epoch.value = pulse[1]
        self.dut.control_scramble_load.value = int(load)
        self.drive_force()
        if announce is not None:
            self.dut.resampler_livecorr_start.value = structs.pack(
                structs.SCRAMBLED_START_FIELDS,
                {"valid": 1, "tag": self.rng.randrange(8), "epoch": announce[1],
                 "position": announce[0] % POSITION_MOD,
                 "code_length": self.rng.getrandbits(11), "burst_chips": self.rng.getrandbits(27)})
        else:
            self.dut.resampler_livecorr_start.value = 0
        self.model(pulse, announce, load, take)
        if DEBUG:
            banks = [(bank.name(), int(bank.valid), int(bank.in_force), int(bank.claimed),
                      int(bank.kept)) for bank in self.banks]
            cocotb.log.info(
                f"{self.cycle_index}: ready {ready} count {count} take {take} load {int(load)} "
                f"announce {announce} pulse {pulse} target {self.target()} force "
                f"{self.force_epoch} current {self.current_bank} banks {banks}")

        self.cycle_index += 1
        await FallingEdge(self.dut.clk)
        return take

    def model(self, pulse, announce, load, take):
        """The hand-over rules for the inputs of this cycle, as the next clock edge applies them."""
        target = self.target()
        next_epoch = self.epoch
        force_epoch = self.force_epoch
        force_switch = force_epoch != self.force_registered
        ports_set = (self.key, self.counter)
        registered_sets = dict(self.sets)

        # Names after the load and the end of the hold
        valid_now = []
        in_force_now = []
        for bank in self.banks:
            switched = force_switch and bank.epoch == force_epoch
            superseded = (load and bank.epoch == next_epoch and not bank.in_force
                          and not switched)
            retired = switched and bank.in_force
            valid_now.append(bank.valid and not superseded and not retired)
            in_force_now.append(bank.in_force or switched)
        stream_retired = force_switch and self.current_epoch == force_epoch

        def holds(index, name, in_force=True):
            bank = self.banks[index]
            return (valid_now[index] and in_force_now[index] == in_force
                    and bank.name() == name)

        # The start
        case = None
        taken = None
        current = self.current_bank
        if pulse is not None:
            pulse = (pulse[0] % POSITION_MOD, pulse[1])
            named = [index for index in range(BANKS)
                     if index != current and holds(index, pulse)]
            if named:
                taken = named[0]
                case = "prepared"
            elif (self.current is not None and self.current_live and not stream_retired
                  and (self.current_position(), self.current_epoch) == pulse):
                case = "continued"
            else:
                case = "late"
            self.cases[case] += 1
        current_next = taken if taken is not None else current
        preparing = [index for index in range(BANKS) if index not in (current, current_next)]

        # Claims and the kept stream
        announced = None if announce is None else (announce[0] % POSITION_MOD, announce[1])
        outgoing_live = load and target is not None and next_epoch != self.epoch_registered
        outgoing = (self.next_position, self.epoch_registered)
        claimed_next = [False] * BANKS
        kept_next = [False] * BANKS
        announce_named = [False] * BANKS
        for index in preparing:
            bank = self.banks[index]
            announce_named[index] = announced is not None and holds(index, announced)
            keep_named = outgoing_live and holds(index, outgoing)
            claimed_next[index] = valid_now[index] and (
                announce_named[index] or (bank.claimed and bank.timer != 0))
            kept_next[index] = valid_now[index] and announced is None and (
                keep_named or (bank.kept and not (load and bank.epoch == next_epoch)))
        protect = [claimed_next[index] or kept_next[index] for index in range(BANKS)]

        # Preparation of the committed set's next slot
        target_in_force = next_epoch == force_epoch
        target_held = any(holds(index, target, target_in_force) for index in preparing
                          if target is not None)
        free = [index for index in range(BANKS)
                if index != current_next and not protect[index]
                and not (index in preparing and target is not None
                         and holds(index, target, target_in_force))]
        prepare_bank = free[0] if (target is not None and not target_held and free) else None

        # A late start restarts the current bank under its epoch's set
        late_set = None
        if case == "late":
            late_set = ports_set if pulse[1] == next_epoch else registered_sets[pulse[1]]

        # Bank updates
        if taken is not None:
            served = self.banks[taken]
            guaranteed = served.ready_seen or self.cycle_index - served.bound_cycle >= READY_BOUND
            if not guaranteed:
                self.unready_starts.append(self.cycle_index)
            self.current = Stream(served.key, served.counter, pulse[0])
            self.current_guaranteed = guaranteed
        for index, bank in enumerate(self.banks):
            restarted = False
            if case == "late" and index == current:
                bank.restart(pulse, True, *late_set, self.cycle_index)
                restarted = True
            elif index == prepare_bank:
                bank.restart(target, target_in_force, *ports_set, self.cycle_index)
                restarted = True
            if not restarted:
                handed_back = taken is not None and index == current
                killed = index in preparing and bank.valid and not valid_now[index]
                bank.valid = valid_now[index] and not handed_back and not killed
                bank.in_force = in_force_now[index]
            bank.claimed = claimed_next[index]
            bank.kept = kept_next[index]
            if announce_named[index]:
                bank.timer = CLAIM_CYCLES
            elif bank.timer:
                bank.timer -= 1
        self.current_bank = current_next

        if case in ("prepared", "late"):
            if case == "late":
                self.current = Stream(*late_set, pulse[0])
                self.current_guaranteed = False
                self.late_expected = self.cycle_index
                # The restarted stream takes the engine first, so the preparation bound, which
                # holds only without late starts, counts again from here
                for bank in self.preparing():
                    bank.bound_cycle = self.cycle_index
            self.current_chip = 0
            self.current_epoch = pulse[1]
            self.current_live = True
            self.current_start_cycle = self.cycle_index
        elif stream_retired:
            self.current_live = False

        self.sets[next_epoch] = ports_set
        self.epoch_registered = next_epoch
        self.force_registered = force_epoch
        self.last_valid = self.next_valid
        self.last_position = self.next_position
        self.last_epoch = self.epoch
        self.last_force = force_epoch

    async def run(self, cycles, want=None):
        """Cycles with takes from want(), by default random 0..4 with stalls."""
        taken = 0
        for _ in range(cycles):
            taken += await self.cycle(self.random_want() if want is None else want())
        return taken

    def random_want(self):
        if self.rng.random() < 0.2:
            return 0
        return self.rng.randint(1, CHIPS_PER_CYCLE)

    async def wait_ready(self, want=None):
        """Cycles until ready is seen; the bound itself is checked in every cycle."""
        for _ in range(READY_BOUND + 2):
            if signal_value(self.dut.keystream_control_ready):
                return
            await self.cycle(self.random_want() if want is None else want())
        raise AssertionError("ready never came")
