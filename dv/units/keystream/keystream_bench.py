"""Driver, model and scoreboard of the keystream unit.

Every cycle the bench reads the registered outputs after the falling edge, takes chips within
the offered count and checks them against the reference stream, then drives the inputs for the
next rising edge. The model follows the interface: a new valid position or a load prepares the
stream (key, counter, position) of that cycle, and a start makes the prepared stream current
from the next cycle, with the position as it stood in the start's cycle.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import tbs_structs as structs
from keystream_reference import Stream

CLOCK_PERIOD_NS = 2.778
CHIPS_PER_CYCLE = 4
BLOCK_CYCLES = 11

# The first two blocks of a new position must be buffered this many cycles after it is valid
READY_BOUND = 56

# Two blocks cannot be done sooner than this after a position is presented
READY_FLOOR = 2 * BLOCK_CYCLES


def signal_value(handle):
    value = handle.value
    assert value.is_resolvable, f"{handle._name} is unknown: {value}"
    return int(value)


class KeystreamBench:
    def __init__(self, dut, seed):
        self.dut = dut
        # The entry's seed varies the stimulus of every test when the runner is given --seed
        self.rng = random.Random(seed + 1000 * cocotb.RANDOM_SEED)
        self.cycle_index = 0
        # Inputs as driven
        self.key = 0
        self.counter = 0
        self.next_valid = 0
        self.next_position = 0
        # Model
        self.last_valid = 0
        self.last_position = 0
        self.prepared = None
        self.prepared_cycle = None
        self.current = None
        self.current_chip = 0
        self.current_guaranteed = False
        self.current_start_cycle = None
        # Results
        self.chips_checked = 0
        self.ready_latencies = []
        self.ready_seen_for = None
        self.full_rate_cycles = 0

    async def start(self):
        assert len(self.dut.control_scramble_next) == structs.width(structs.SCRAMBLE_CFG_FIELDS), (
            "scramble_cfg_t mirror does not match the port width")
        assert len(self.dut.resampler_keystream_next) == structs.width(
            structs.KEYSTREAM_NEXT_FIELDS), "keystream_next_t mirror does not match the port width"
        self.dut.control_scramble_next.value = 0
        self.dut.control_keystream_key.value = 0
        self.dut.control_scramble_load.value = 0
        self.dut.resampler_keystream_next.value = 0
        self.dut.livecorr_keystream_start.value = 0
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
        self.dut.livecorr_keystream_start.value = 0
        self.dut.livecorr_keystream_take.value = 0
        self.dut.control_scramble_load.value = 0
        await ClockCycles(self.dut.clk, 1)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.last_valid = 0
        self.last_position = 0
        self.prepared = None
        self.prepared_cycle = None
        self.current = None
        self.ready_seen_for = None

    # Inputs that persist
    def set_scrambler(self, key, counter):
        self.key = key
        self.counter = counter
        self.dut.control_keystream_key.value = key
        self.dut.control_scramble_next.value = structs.pack(
            structs.SCRAMBLE_CFG_FIELDS,
            {"enable": 1, "counter": counter, "burst_chips": self.rng.getrandbits(27),
             "anchor": self.rng.getrandbits(48)})

    def set_position(self, position, valid=1):
        self.next_valid = valid
        self.next_position = position
        self.dut.resampler_keystream_next.value = structs.pack(
            structs.KEYSTREAM_NEXT_FIELDS, {"valid": valid, "position": position})

    async def cycle(self, want=0, start=False, load=False):
        """One clock cycle: check the outputs, take up to want chips, drive start and load."""
        count = signal_value(self.dut.keystream_livecorr_count)
        chips = signal_value(self.dut.keystream_livecorr_chips)
        ready = signal_value(self.dut.keystream_control_ready)
        assert count <= CHIPS_PER_CYCLE, f"cycle {self.cycle_index}: count {count}"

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

        # Ready: the prepared blocks, no sooner than two blocks and within the bound
        if ready:
            assert self.prepared is not None, f"cycle {self.cycle_index}: ready with no position"
            latency = self.cycle_index - self.prepared_cycle
            assert latency >= READY_FLOOR, (
                f"cycle {self.cycle_index}: ready {latency} cycles after the position")
            if self.ready_seen_for != self.prepared_cycle:
                self.ready_seen_for = self.prepared_cycle
                self.ready_latencies.append(latency)
        elif self.prepared is not None:
            latency = self.cycle_index - self.prepared_cycle
            assert latency <= READY_BOUND, (
                f"cycle {self.cycle_index}: not ready {latency} cycles after the position")

        # Drive this cycle's inputs
        self.dut.livecorr_keystream_take.value = take
        self.dut.livecorr_keystream_start.value = int(start)
        self.dut.control_scramble_load.value = int(load)

        # Model of the cycle
        moved = self.next_valid != self.last_valid or (
            self.next_valid and self.next_position != self.last_position)
        if moved or load:
            if self.next_valid:
                self.prepared = Stream(self.key, self.counter, self.next_position)
                self.prepared_cycle = self.cycle_index
            else:
                self.prepared = None
        self.last_valid = self.next_valid
        self.last_position = self.next_position
        if start:
            self.current = self.prepared
            self.current_chip = 0
            self.current_guaranteed = bool(ready) and not moved and not load
            self.current_start_cycle = self.cycle_index
            self.prepared = None

        self.cycle_index += 1
        await FallingEdge(self.dut.clk)
        return take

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
