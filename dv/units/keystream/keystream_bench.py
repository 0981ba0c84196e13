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


class Prepared:
    """The stream that the prepared buffer holds: its name and when its preparation began."""

    def __init__(self, position, epoch, cycle):
        self.position = position
        self.epoch = epoch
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
        # Model
        self.last_valid = 0
        self.last_position = 0
        self.last_epoch = 0
        self.prepared = None
        self.claim = False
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
        self.prepared = None
        self.claim = False
        self.current = None
        self.current_live = False
        self.late_expected = None

    # Inputs that persist
    def set_scrambler(self, key, counter):
        """A new scrambler set: the epoch toggles, as control does at every scrambler commit."""
        self.epoch ^= 1
        self.key = key
        self.counter = counter
        self.dut.control_keystream_key.value = key
        self.dut.control_scramble_next.value = structs.pack(
            structs.SCRAMBLE_CFG_FIELDS,
            {"epoch": self.epoch, "enable": 1, "counter": counter,
             "burst_chips": self.rng.getrandbits(27), "anchor": self.rng.getrandbits(48)})

    def set_position(self, position, valid=1):
        self.next_valid = valid
        self.next_position = position % POSITION_MOD
        self.dut.resampler_keystream_next.value = structs.pack(
            structs.KEYSTREAM_NEXT_FIELDS, {"valid": valid, "position": self.next_position})

    def target(self):
        """Name of the next slot's stream as last driven, or None."""
        return (self.next_position, self.epoch) if self.next_valid else None

    def default_start(self):
        """The stream a start names when the test does not say: the prepared one, else the
        numberer's next position."""
        if self.prepared is not None:
            return self.prepared.name()
        if self.next_valid:
            return (self.next_position, self.epoch)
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
        prepared_target = (self.prepared is not None and last_target is not None
                           and self.prepared.name() == last_target)
        continuing = last_target is not None and current_name == last_target
        if ready:
            assert prepared_target or continuing, (
                f"cycle {self.cycle_index}: ready for no prepared or running stream")
            if prepared_target and not continuing:
                # Ready for the prepared stream alone
                latency = self.cycle_index - self.prepared.cycle
                assert latency >= READY_FLOOR, (
                    f"cycle {self.cycle_index}: ready {latency} cycles after the position")
                if not self.prepared.ready_seen:
                    self.ready_latencies.append(latency)
                self.prepared.ready_seen = True
        elif prepared_target:
            latency = self.cycle_index - self.prepared.bound_cycle
            assert latency <= READY_BOUND, (
                f"cycle {self.cycle_index}: not ready {latency} cycles after the position")

        # Drive this cycle's inputs
        if start and pulse is None:
            pulse = self.default_start()
        self.dut.livecorr_keystream_take.value = take
        self.dut.livecorr_keystream_start.value = int(pulse is not None)
        if pulse is not None:
            self.dut.livecorr_keystream_position.value = pulse[0] % POSITION_MOD
            self.dut.livecorr_keystream_epoch.value = pulse[1]
        self.dut.control_scramble_load.value = int(load)
        if announce is not None:
            self.dut.resampler_livecorr_start.value = structs.pack(
                structs.SCRAMBLED_START_FIELDS,
                {"valid": 1, "tag": self.rng.randrange(8), "epoch": announce[1],
                 "position": announce[0] % POSITION_MOD,
                 "code_length": self.rng.getrandbits(11), "burst_chips": self.rng.getrandbits(27)})
        else:
            self.dut.resampler_livecorr_start.value = 0
        self.model(pulse, announce, load)
        if DEBUG:
            prepared = self.prepared.name() + (self.prepared.cycle,) if self.prepared else None
            cocotb.log.info(
                f"{self.cycle_index}: ready {ready} count {count} take {take} load {int(load)} "
                f"announce {announce} pulse {pulse} target {self.target()} prepared {prepared} "
                f"claim {self.claim}")

        self.cycle_index += 1
        await FallingEdge(self.dut.clk)
        return take

    def model(self, pulse, announce, load):
        """The hand-over rules for the inputs of this cycle."""
        target = self.target()
        self.sets[self.epoch] = (self.key, self.counter)

        # A load names a new set, and streams of the same epoch belong to an older one
        if load:
            if self.prepared is not None and self.prepared.epoch == self.epoch:
                self.prepared = None
                self.claim = False
            if self.current is not None and self.current_epoch == self.epoch:
                self.current_live = False

        case = None
        if pulse is not None:
            pulse = (pulse[0] % POSITION_MOD, pulse[1])
            if self.prepared is not None and self.prepared.name() == pulse:
                case = "prepared"
            elif (self.current is not None and self.current_live
                  and (self.current_position(), self.current_epoch) == pulse):
                case = "continued"
            else:
                case = "late"
            self.cases[case] += 1

        claim_held = self.claim and case != "prepared" and self.prepared is not None
        claim_old = (announce is not None and case != "prepared" and self.prepared is not None
                     and self.prepared.name() == (announce[0] % POSITION_MOD, announce[1]))

        if case in ("prepared", "late"):
            key, counter = self.sets[pulse[1]]
            # A prepared stream is surely buffered once ready was seen for it alone, or once the
            # preparation bound has passed
            guaranteed = case == "prepared" and (
                self.prepared.ready_seen
                or self.cycle_index - self.prepared.bound_cycle >= READY_BOUND)
            if case == "prepared" and not guaranteed:
                self.unready_starts.append(self.cycle_index)
            self.current = Stream(key, counter, pulse[0])
            self.current_chip = 0
            self.current_epoch = pulse[1]
            self.current_live = True
            self.current_guaranteed = guaranteed
            self.current_start_cycle = self.cycle_index
        if case == "prepared":
            self.prepared = None
        if case == "late":
            self.late_expected = self.cycle_index
            # The restarted stream takes the engine first, so the preparation bound, which holds
            # only without late starts, counts again from here
            if self.prepared is not None:
                self.prepared.bound_cycle = self.cycle_index

        # Preparation of the next slot, unless a claim keeps the prepared stream. A late start
        # uses the restart of this cycle, so a new preparation follows a cycle later. With no
        # position the prepared stream is kept.
        if not (claim_held or claim_old):
            if target is not None and case != "late" and (
                    self.prepared is None or self.prepared.name() != target):
                self.prepared = Prepared(target[0], target[1], self.cycle_index)
        claim_new = (announce is not None and case == "prepared" and target is not None
                     and target == (announce[0] % POSITION_MOD, announce[1]))
        self.claim = claim_held or claim_old or claim_new

        self.last_valid = self.next_valid
        self.last_position = self.next_position
        self.last_epoch = self.epoch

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
