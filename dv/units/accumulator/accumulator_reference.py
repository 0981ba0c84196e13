"""Port-level reference of the accumulator and chip streams for its testbench.

The reference is written from the interface specification and the unit's documented timing:
a capture start presented in cycle t is decided in cycle t + 1 against the buffers that are
clean in that cycle, a buffer released in cycle t is clean in that same cycle (so a start
presented in cycle t - 1 gets it), ready rises in cycle 512 after the reset is released in
cycle 0, and a drop is reported in cycle t + 2.
"""

import collections
import dataclasses
import random

CHIP_W = 10
BIN_W = 26
BUFFERS = 2
CONTEXTS = 8
READY_CYCLE = 512
READ_LATENCY = 3
CHIP_BITS = 58
BIN_BITS = 52
CHIP_LIMIT = 511


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclasses.dataclass
class Chip:
    bin: int
    ontime: tuple
    midchip: tuple
    tag: int
    code_length: int
    period_start: bool = False
    capture_start: bool = False
    capture_end: bool = False
    rate: str = "full"

    def lane(self):
        """Storage the chip lands in: 0 even bank, 1 odd bank, 2 wrap register."""
        if self.code_length % 2 and self.bin == self.code_length - 1:
            return 2
        return self.bin % 2

    def is_zero(self):
        return self.ontime == (0, 0) and self.midchip == (0, 0)

    def pack(self):
        assert 0 <= self.tag < CONTEXTS and 0 <= self.bin < self.code_length
        value = self.tag
        value |= int(self.capture_end) << 5
        value |= int(self.capture_start) << 6
        value |= int(self.period_start) << 7
        value |= self.bin << 8
        fields = (self.midchip[0], self.midchip[1], self.ontime[0], self.ontime[1])
        for index, field in enumerate(fields):
            value |= (field & ((1 << CHIP_W) - 1)) << (18 + CHIP_W * index)
        return value


@dataclasses.dataclass
class Gap:
    cycles: int


@dataclasses.dataclass
class CaptureRecord:
    tag: int
    code_length: int
    start_cycle: int = 0
    ontime: list = None
    midchip: list = None

    def __post_init__(self):
        self.ontime = [[0, 0] for _ in range(self.code_length)]
        self.midchip = [[0, 0] for _ in range(self.code_length)]

    def add(self, chip):
        for rail in range(2):
            self.ontime[chip.bin][rail] += chip.ontime[rail]
            self.midchip[chip.bin][rail] += chip.midchip[rail]

    def pair(self, index):
        """Expected (ontime[0], ontime[1], midchip[0], midchip[1]) of a read of pair index."""
        n = self.code_length
        zero = (0, 0)

        def bin_value(array, b):
            return tuple(array[b]) if b < n else zero

        if n % 2 and index == (n - 1) // 2:
            return (tuple(self.ontime[n - 1]), zero, tuple(self.midchip[n - 1]), zero)
        return (bin_value(self.ontime, 2 * index), bin_value(self.ontime, 2 * index + 1),
                bin_value(self.midchip, 2 * index), bin_value(self.midchip, 2 * index + 1))


@dataclasses.dataclass
class Job:
    buffer: int
    tag: int
    clear_only: bool
    record: CaptureRecord


class AccumulatorReference:
    """Ownership, drops and accumulation, stepped once per presented cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.correlate = [False] * BUFFERS
        self.open = False
        self.accepted = False
        self.tag = 0
        self.buffer = 0
        self.record = None
        self.pending_abort = set()
        self.jobs = collections.deque()
        self.drops = collections.deque()
        self.accepted_count = 0
        self.dropped_count = 0
        self.discarded_count = 0
        self.chip_cycles = {}
        self.close_distances = 0
        self.waiting = None

    def walked(self):
        return self.waiting is None

    def step(self, cycle, chips, abort_tag, release_buffer):
        """Apply one presented cycle. Returns the clean and correlating outputs expected in
        cycle + 1.

        The chips and abort of a cycle are decided one cycle later, together with the release
        presented then, so we keep them until the next step."""
        if release_buffer is not None:
            self.correlate[release_buffer] = False
        if self.waiting is not None:
            self._walk(*self.waiting)
        self.waiting = (cycle, chips, abort_tag) if chips or abort_tag is not None else None
        correlating = any(self.correlate)
        clean = any(cycle + 1 >= READY_CYCLE and not self.correlate[b]
                    and not (self.accepted and self.buffer == b) for b in range(BUFFERS))
        return clean, correlating

    def _walk(self, cycle, chips, abort_tag):
        available = [
            b for b in range(BUFFERS)
            if cycle + 1 >= READY_CYCLE and not self.correlate[b]
            and not (self.accepted and self.buffer == b)
        ]

        if abort_tag is not None:
            if self.open and self.tag == abort_tag:
                if self.accepted:
                    self._hand_over(clear_only=True)
                self.open = False
                self.accepted = False
            else:
                self.pending_abort.add(abort_tag)

        for chip in chips:
            if chip.capture_start:
                if self.open and self.accepted:
                    self._hand_over(clear_only=False)
                self.open = True
                self.accepted = False
                self.tag = chip.tag
                if chip.tag in self.pending_abort:
                    self.pending_abort.discard(chip.tag)
                    self.discarded_count += 1
                elif available:
                    self.buffer = available.pop(0)
                    self.accepted = True
                    self.record = CaptureRecord(chip.tag, chip.code_length, cycle)
                    self.accepted_count += 1
                else:
                    self.drops.append((cycle + 2, chip.tag))
                    self.dropped_count += 1
            if self.open and self.accepted and chip.tag == self.tag:
                self.record.add(chip)
                self._note_access(cycle, chip)
            if chip.capture_end and self.open and chip.tag == self.tag:
                if self.accepted:
                    self._hand_over(clear_only=False)
                self.open = False
                self.accepted = False

    def _hand_over(self, clear_only):
        self.correlate[self.buffer] = True
        self.jobs.append(Job(self.buffer, self.tag, clear_only, self.record))
        self.record = None

    def _note_access(self, cycle, chip):
        """Count accesses that meet an earlier access of the same bin within three cycles."""
        if chip.is_zero():
            return
        key = (id(self.record), chip.bin)
        previous = self.chip_cycles.get(key)
        if previous is not None and cycle - previous <= 3:
            self.close_distances += 1
        self.chip_cycles[key] = cycle


def random_sample(rng, full_scale=False):
    if full_scale:
        return (rng.choice((-CHIP_LIMIT, CHIP_LIMIT)), rng.choice((-CHIP_LIMIT, CHIP_LIMIT)))
    return (rng.randint(-CHIP_LIMIT, CHIP_LIMIT), rng.randint(-CHIP_LIMIT, CHIP_LIMIT))


def slip_units(n):
    """Slip units of a period in order: bin pairs, then bin N-1 alone for odd N."""
    units = [(2 * i, 2 * i + 1) for i in range(n // 2)]
    if n % 2:
        units.append((n - 1,))
    return units


class StreamBuilder:
    """A list of chips and gaps, packed later into cycles of at most two chips."""

    def __init__(self, rng):
        self.rng = rng
        self.items = []
        self.aborts = []
        self.next_tag = 0

    def last_tag(self):
        return (self.next_tag - 1) % CONTEXTS

    def take_tag(self):
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % CONTEXTS
        return tag

    def gap(self, cycles):
        self.items.append(Gap(cycles))

    def outside(self, count, n, tag, first_bin=0, rate="full"):
        """Chips outside any capture, which the accumulator must ignore."""
        for k in range(count):
            self.items.append(Chip((first_bin + k) % n, random_sample(self.rng),
                                   random_sample(self.rng), tag, n, rate=rate))

    def capture(self, n, periods, rate="full", slip=0.0, keep_units=None, periods_done=None,
                marker_end=False, full_scale=0.0, abort_after=None, abort_lead=0,
                chips_after_abort=0, end_with_abort=False, no_end=False, trim_last=0):
        """Append one capture and return its tag.

        slip drops each unit with that probability, keep_units keeps only that many units a
        period (for bins that recur within the pipeline), periods_done ends the capture early as
        lock loss does, and marker_end puts the end mark on an extra all-zero chip that repeats
        the last bin ("repeat") or carries bin 0 ("zero"). abort_after presents an abort with the
        chip of that index (abort_lead cycles earlier), and only chips_after_abort more chips
        follow, with no end mark unless end_with_abort puts one on the last of them. no_end
        leaves the end mark out, and trim_last slips that many units at the end of the last
        period, so the end mark sits on the youngest chip left.
        """
        tag = self.take_tag()
        done = periods if periods_done is None else periods_done
        units = slip_units(n)
        first_unit = self.rng.randrange(len(units))
        chips = []
        for period in range(done):
            if keep_units is not None:
                count = self.rng.randint(1, keep_units)
                kept = sorted(units[(first_unit + k) % len(units)] for k in range(count))
            else:
                kept = [unit for unit in units if self.rng.random() >= slip]
                if period == 0 and not kept:
                    kept = [units[0]]
            if period == done - 1 and trim_last:
                kept = kept[:max(1, len(kept) - trim_last)]
            first_of_period = True
            for unit in kept:
                for b in unit:
                    chip = Chip(b, random_sample(self.rng, self.rng.random() < full_scale),
                                random_sample(self.rng, self.rng.random() < full_scale),
                                tag, n, rate=rate)
                    chip.period_start = first_of_period
                    first_of_period = False
                    chips.append(chip)
        chips[0].capture_start = True
        if abort_after is not None:
            index = min(abort_after, len(chips) - 1)
            chips = chips[:index + 1 + chips_after_abort]
            chips[-1].capture_end = end_with_abort
            self.aborts.append((len(self.items) + index, tag, abort_lead))
        elif marker_end:
            marker_bin = chips[-1].bin if marker_end == "repeat" else 0
            chips.append(Chip(marker_bin, (0, 0), (0, 0), tag, n, capture_end=True, rate=rate))
        elif not no_end:
            chips[-1].capture_end = True
        self.items.extend(chips)
        return tag

    def pack(self, gap_weights=(0.15, 0.35, 0.5)):
        """Cycles as dicts with chips, abort tag and code lengths to load."""
        cycles = []
        chip_cycle = {}
        queue = []
        position = 0

        def flush_one_cycle():
            rate = queue[0][1].rate
            if rate == "full":
                count = 2
            else:
                count = self.rng.choices((0, 1, 2), weights=gap_weights)[0]
            taken = []
            while queue and len(taken) < count:
                index, chip = queue[0]
                # Two chips of a cycle never share a bank, except that a bare all-zero end mark
                # may sit beside any chip
                if (taken and taken[0][1].lane() == chip.lane() and not chip.is_zero()
                        and not taken[0][1].is_zero()):
                    break
                taken.append(queue.pop(0))
            for index, chip in taken:
                chip_cycle[index] = len(cycles)
            cycles.append({"chips": [chip for _, chip in taken], "abort": None, "lengths": {}})

        for item in self.items:
            if isinstance(item, Gap):
                while queue:
                    flush_one_cycle()
                for _ in range(item.cycles):
                    cycles.append({"chips": [], "abort": None, "lengths": {}})
            else:
                queue.append((position, item))
                while len(queue) > 2:
                    flush_one_cycle()
            position += 1
        while queue:
            flush_one_cycle()

        for cycle in cycles:
            for chip in cycle["chips"]:
                if chip.capture_start:
                    cycle["lengths"][chip.tag] = chip.code_length
        for index, tag, lead in self.aborts:
            at = max(0, chip_cycle[index] - lead)
            cycles[at]["abort"] = tag
        return cycles


def pair_count(n):
    return (n + 1) // 2


def read_plan(job, passes, reverse_clear):
    """(pair, clear) requests of a stand-in correlator for one job."""
    if job.clear_only:
        pairs = list(range(pair_count(job.record.code_length)))
        if reverse_clear:
            pairs.reverse()
        return [(pair, True) for pair in pairs]
    count = pair_count(job.record.code_length)
    plan = []
    for number in range(passes):
        start = (64 * number) % count
        order = [(start + k) % count for k in range(count)]
        last = number == passes - 1
        if last and reverse_clear:
            order = list(reversed(range(count)))
        plan.extend((pair, last) for pair in order)
    return plan


def decode_bins(value):
    """Two packed bin_t values, element 0 in the low bits, as ((i, q), (i, q))."""
    out = []
    for element in range(2):
        word = value >> (BIN_BITS * element)
        out.append((to_signed(word, BIN_W), to_signed(word >> BIN_W, BIN_W)))
    return tuple(out)


def make_rng(seed):
    return random.Random(seed)
