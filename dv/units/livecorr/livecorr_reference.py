"""Reference sums of the live correlator and the chip streams that feed it.

The sums follow the specification's definition directly: chip k of a scrambled capture, counted
from bin 0 of its first period, adds o[k] * s[k - D0 - i] into R[i] and m[k] * s[k - D0 - i] into
M[i], with s the capture's keystream for 0 <= j < P_S * N and 0 elsewhere. Slipped units are
simply missing from the sum. A capture cut off by an abort or a run start keeps only its first
chips and has no end, so it gives no sums at all.
"""

import math
import random

LANES = 64
PAIRS = LANES // 2
CHIP_MAX = 511
STEP_MAX = 4


def make_rng(seed):
    return random.Random(seed)


def random_sample(rng):
    return (rng.randint(-CHIP_MAX, CHIP_MAX), rng.randint(-CHIP_MAX, CHIP_MAX))


def slip_units(code_length):
    """Units of one period as lists of bins: pairs {2i, 2i+1} and, for odd N, the lone N - 1."""
    units = [[b, b + 1] for b in range(0, code_length - 1, 2)]
    if code_length % 2:
        units.append([code_length - 1])
    return units


class Capture:
    """One scrambled capture: its keystream, its chips after slips, and its expected sums.

    keep cuts the capture off after that many chips with no end mark, as an abort or a run start
    does, and lost removes every chip, as when the first unit slipped and the capture was cut off
    before its next unit."""

    def __init__(self, rng, tag, code_length, burst_periods, window_start, no_context=False,
                 slips=0, slip_first=False, keep=None, lost=False):
        self.tag = tag
        self.code_length = code_length
        self.burst_periods = burst_periods
        self.window_start = window_start
        self.no_context = no_context
        self.burst_chips = burst_periods * code_length
        self.guard_periods = math.ceil((window_start + LANES) / code_length)
        self.periods = burst_periods + self.guard_periods
        self.keystream = [rng.choice((1, -1)) for _ in range(self.burst_chips)]
        self.position = rng.randrange(1 << 64)
        self.epoch = rng.randrange(2)
        self.dropped = False

        # Units over the whole capture, in chip order; the last one holds the end and stays
        units = []
        for period in range(self.periods):
            for unit in slip_units(code_length):
                units.append([period * code_length + b for b in unit])
        slipped = set()
        if slip_first:
            slipped.add(0)
        candidates = list(range(1, len(units) - 1))
        rng.shuffle(candidates)
        for index in candidates:
            if len([u for u in slipped]) >= slips + int(slip_first):
                break
            if all(abs(index - other) >= 3 for other in slipped):
                slipped.add(index)
        self.slipped_units = sorted(slipped)

        kept = [k for index, unit in enumerate(units) if index not in slipped for k in unit]
        self.chips = []
        last_period = -1
        for position, k in enumerate(kept):
            period, bin_index = divmod(k, code_length)
            ontime = random_sample(rng)
            midchip = random_sample(rng)
            self.chips.append({
                "k": k,
                "bin": bin_index,
                "period_start": int(period != last_period),
                "capture_start": int(position == 0),
                "capture_end": int(position == len(kept) - 1),
                "ontime": ontime,
                "midchip": midchip,
            })
            last_period = period
        self.lost = lost
        self.abandoned = lost or keep is not None
        if lost:
            self.chips = []
        elif keep is not None:
            assert 1 <= keep < len(self.chips)
            self.chips = self.chips[:keep]

    def code(self, j):
        return self.keystream[j] if 0 <= j < self.burst_chips else 0

    def expected(self):
        """R[i] and M[i] for i = 0..63, each as (i, q)."""
        ontime = [[0, 0] for _ in range(LANES)]
        midchip = [[0, 0] for _ in range(LANES)]
        for chip in self.chips:
            k = chip["k"]
            for lane in range(LANES):
                s = self.code(k - self.window_start - lane)
                if s:
                    ontime[lane][0] += s * chip["ontime"][0]
                    ontime[lane][1] += s * chip["ontime"][1]
                    midchip[lane][0] += s * chip["midchip"][0]
                    midchip[lane][1] += s * chip["midchip"][1]
        return [tuple(t) for t in ontime], [tuple(t) for t in midchip]

    def keystream_needs(self):
        """Keystream chips that each chip brings into the window: those of code positions
        j = k - D0 in 0..P_S*N - 1 from just past the chip before up to its own."""
        needs = []
        previous = -1
        for chip in self.chips:
            first = previous + 1 - self.window_start
            last = chip["k"] - self.window_start
            needs.append(max(0, min(last, self.burst_chips - 1) - max(first, 0) + 1))
            previous = chip["k"]
        return needs

    def start_fields(self):
        return {
            "valid": 1, "tag": self.tag, "no_context": int(self.no_context), "epoch": self.epoch,
            "code_length": self.code_length, "window_start": self.window_start,
            "burst_chips": self.burst_chips, "position": self.position,
        }


class Periodic:
    """The chips of a periodic capture, which reach only the accumulator: the first one carries
    the capture start."""

    def __init__(self, rng, chips):
        self.chips = [dict(filler_chip(rng), capture_start=int(index == 0))
                      for index in range(chips)]


def filler_chip(rng):
    """A chip of a periodic capture, never valid for the live correlator."""
    return {
        "k": None, "bin": rng.randrange(1024), "period_start": rng.randrange(2),
        "capture_start": 0, "capture_end": 0, "ontime": random_sample(rng),
        "midchip": random_sample(rng), "scrambled": 0,
    }


class Schedule:
    """Cycles of chip pairs, capture starts and keystream needs for a list of captures.

    Each cycle holds two chip slots with the live correlator's and the accumulator's valid bits.
    The chips of one capture come at up to two a cycle. Between captures there is either a gap of
    chips that neither unit takes or none, in which case the next capture may start in chip slot 1
    beside the last chip of the one before, or beside such a chip in slot 0. A Periodic in the
    list puts its chips on the accumulator's valid. A lost capture has only its start, followed
    by lost_gap cycles without a chip for the live correlator.
    """

    def __init__(self, rng, captures, single_rate=0.05, empty_rate=0.03, gap=(0, 6),
                 tight=0.5, start_lead=(1, 6), idle_first=8, beside=0.3, lost_gap=45):
        self.cycles = []
        self.periodic = []
        self.starts = {}
        self.needs = []
        slot = []
        previous_start = -1

        def close_cycle():
            valid = [int(entry[1]) for entry in slot] + [0] * (2 - len(slot))
            periodic = [int(entry[3]) if len(entry) > 3 else 0 for entry in slot]
            periodic += [0] * (2 - len(slot))
            chips = [entry[0] for entry in slot] + [filler_chip(rng)] * (2 - len(slot))
            need = sum(entry[2] for entry in slot)
            self.cycles.append((valid, chips))
            self.periodic.append(periodic)
            self.needs.append(need)
            slot.clear()

        for _ in range(idle_first):
            close_cycle()
        for index, capture in enumerate(captures):
            if index > 0:
                if rng.random() >= tight:
                    if slot:
                        close_cycle()
                    for _ in range(rng.randint(*gap)):
                        slot.append((filler_chip(rng), False, 0))
                        if rng.random() < 0.5:
                            slot.append((filler_chip(rng), False, 0))
                        close_cycle()
                    if rng.random() < beside:
                        slot.append((filler_chip(rng), False, 0))
            if isinstance(capture, Periodic):
                for chip in capture.chips:
                    slot.append((chip, False, 0, True))
                    if len(slot) == 2:
                        close_cycle()
                continue
            if capture.lost:
                if slot:
                    close_cycle()
                start_cycle = max(previous_start + 1, len(self.cycles))
                while len(self.cycles) <= start_cycle:
                    close_cycle()
                self.starts[start_cycle] = capture
                previous_start = start_cycle
                for _ in range(lost_gap):
                    close_cycle()
                continue
            needs = capture.keystream_needs()
            first_cycle = None
            for chip, need in zip(capture.chips, needs):
                entry = dict(chip, scrambled=1, no_context=int(capture.no_context), tag=capture.tag,
                             owner=capture, need=need)
                if first_cycle is None:
                    first_cycle = len(self.cycles)
                    lead = rng.randint(*start_lead)
                    start_cycle = max(previous_start + 1, first_cycle - lead)
                    if start_cycle >= first_cycle:
                        raise ValueError("captures too close for their starts")
                    self.starts[start_cycle] = capture
                    previous_start = start_cycle
                if slot and slot[0][1] and rng.random() < single_rate:
                    close_cycle()
                while not slot and rng.random() < empty_rate:
                    close_cycle()
                slot.append((entry, True, need))
                if len(slot) == 2:
                    close_cycle()
        if slot:
            close_cycle()

    def first_chips(self):
        """Cycle of each scrambled capture's first chip at the port, by capture."""
        firsts = {}
        for cycle, (valid, pair) in enumerate(self.cycles):
            for slot in range(2):
                if valid[slot] and pair[slot]["capture_start"]:
                    firsts[pair[slot]["owner"]] = cycle
        return firsts

    def expected_takes(self, capture):
        """Keystream chips that a capture takes: every chip's need, except that the last chip of
        an abandoned capture takes none when a capture of either kind starts beside it."""
        total = 0
        for (valid, pair), periodic in zip(self.cycles, self.periodic):
            starts = [bool((valid[slot] or periodic[slot]) and pair[slot]["capture_start"])
                      for slot in range(2)]
            for slot in range(2):
                if valid[slot] and pair[slot].get("owner") is capture:
                    if capture.abandoned and slot == 0 and starts[1]:
                        continue
                    total += pair[slot]["need"]
        return total
