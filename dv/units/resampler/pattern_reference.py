"""Scrambled-capture pattern of the resampler, written from the interface specification's
sections Pattern, anchor and slots and Keystream position.

The reference numbers run periods from the reference chips, follows the pattern set in force
and the capture rules along every bin-0 chip, and lists the captures that must start, with
their kind, context, length and keystream position. The testbench drives control and the
pattern only where no bin-0 chip can be in flight, so the outcome does not depend on the
pipeline's latency: a decision is taken only when every cycle in which the numberer may see the
chip drove the same inputs.
"""

from dataclasses import dataclass, field

# Cycles after a beat reaches the port within which its chips are numbered
WINDOW = (2, 20)
# Middle of that window, used to tell the pattern set that a chip's period began under
LATENCY = 11


def guard_periods(window_start, code_length):
    return -(-(window_start + 64) // code_length)


def pattern(periodic_count, burst_periods, window_start, code_length, periods, anchor, enable=1):
    """A committed pattern set, with the fields that the commit derives."""
    guard = guard_periods(window_start, code_length)
    return dict(enable=enable, periodic_count=periodic_count, burst_periods=burst_periods,
                guard_periods=guard,
                pattern_periods=periodic_count * periods + burst_periods + guard,
                burst_chips=burst_periods * code_length, anchor=anchor,
                window_start=window_start)


def slot_index(scramble, period):
    """m of the slot that starts at a run period, or None."""
    if not scramble.get("enable"):
        return None
    offset = period - scramble["anchor"]
    if offset < 0 or offset % scramble["pattern_periods"]:
        return None
    return offset // scramble["pattern_periods"]


def in_span(scramble, period, after_first=False):
    """Whether a run period lies in a slot's span (after its first period, if asked)."""
    if not scramble.get("enable"):
        return False
    offset = period - scramble["anchor"]
    if offset < 0:
        return False
    into = offset % scramble["pattern_periods"]
    span = scramble["burst_periods"] + scramble["guard_periods"]
    return (into > 0 if after_first else True) and into < span


@dataclass
class Planned:
    run: int
    first: int
    kind: str
    context: bool
    length: int
    period: int
    position: int = 0
    periods_done: int = None
    chips: list = field(default_factory=list)


class PatternReference:
    """Captures of every run of a segment under the pattern, from the reference chips."""

    def __init__(self, reference, cycles):
        self.reference = reference
        self.cycles = cycles
        self.captures = []
        self.uncertain = False
        self.periods = {}
        self.spans = {}
        for run in reference.runs:
            if self.uncertain:
                break
            self._run(run)

    def _inputs(self, cycle):
        record = self.cycles[min(cycle, len(self.cycles) - 1)]
        config = record["config"]
        return (record["enable"], record["tag_valid"], config["periods"],
                tuple(sorted(config["scramble"].items())))

    def _decided(self, chip):
        """Control inputs and pattern seen by the numberer at a chip, or None if they moved."""
        cycle = self.reference.beats[chip.beat].cycle
        seen = {self._inputs(cycle + delay) for delay in range(WINDOW[0], WINDOW[1] + 1)}
        if len(seen) != 1:
            return None
        enable, tag_valid, periods, scramble = seen.pop()
        return enable, tag_valid, periods, dict(scramble)

    def _run(self, run):
        chips = [chip for chip in run.chips if chip.beat <= len(self.reference.beats) - 3]
        length = run.code_length
        period = 0
        scramble = dict(self._inputs(self.reference.beats[run.first_beat].cycle + LATENCY)[3])
        # Slots at or before the period in which a new set arrived cannot start any more
        epoch = -1
        open_capture = None
        done = 0
        for chip in chips:
            cycle = self.reference.beats[chip.beat].cycle + LATENCY
            current = dict(self._inputs(cycle)[3])
            if current != scramble:
                scramble = current
                epoch = period
            if chip.k > 0 and chip.bin == 0:
                period += 1
            self.periods[(run.index, chip.k)] = period
            self.spans.setdefault((run.index, period), in_span(scramble, period))

            if chip.bin == 0 and open_capture is None:
                decided = self._decided(chip)
                if decided is None:
                    self._cut(run, chip.k)
                    return
                enable, tag_valid, periods, chosen = decided
                if enable:
                    slot = slot_index(chosen, period) if period > epoch else None
                    if slot is not None:
                        span = chosen["burst_periods"] + chosen["guard_periods"]
                        open_capture = Planned(run.index, chip.k, "scrambled", bool(tag_valid),
                                               span, period, slot * chosen["burst_chips"])
                    elif not in_span(chosen, period, after_first=True):
                        open_capture = Planned(run.index, chip.k, "periodic", bool(tag_valid),
                                               periods, period)
                    if open_capture is not None:
                        self.captures.append(open_capture)
                        done = 0
            if open_capture is not None:
                open_capture.chips.append(chip.k)
            if chip.bin == length - 1 and open_capture is not None:
                decided = self._decided(chip)
                if decided is None:
                    self._cut(run, self.captures.pop().first)
                    return
                scramble_now = decided[3]
                next_slot = (period + 1 > epoch and
                             slot_index(scramble_now, period + 1) is not None)
                done += 1
                if done == open_capture.length or \
                        (open_capture.kind == "periodic" and next_slot):
                    open_capture.periods_done = done
                    open_capture = None
        if open_capture is not None:
            # The run ended or the chips ran out with this capture open
            self._cut(run, self.captures.pop().first)

    def _cut(self, run, first):
        """The plan ends ahead of a chip whose capture cannot be told."""
        self.uncertain = (run.index, first)
        for key in [key for key in self.periods if key[0] == run.index and key[1] >= first]:
            del self.periods[key]

    def run_period(self, run, k):
        return self.periods[(run, k)]

    def scrambled_period(self, run, period):
        return self.spans.get((run, period), False)


def expected_stream(plan, reference, slipped=None):
    """Chips that must leave the elastic buffer, capture by capture, with their destination."""
    slipped = slipped or {}
    chip_at = {(chip.run, chip.k): chip for run in reference.runs for chip in run.chips}
    stream = []
    for index, capture in enumerate(plan.captures):
        if capture.kind == "periodic" and not capture.context:
            continue
        gone = slipped.get(index, set())
        kept = [k for k in capture.chips if k not in gone]
        for position, k in enumerate(kept):
            chip = chip_at[(capture.run, k)]
            length = reference.runs[capture.run].code_length
            previous = kept[position - 1] if position else None
            period_start = previous is None or \
                (k - capture.first) // length != (previous - capture.first) // length
            stream.append(dict(capture=index, chip=chip, start=position == 0,
                               end=position == len(kept) - 1, period_start=period_start))
    return stream


def check_run_periods(reference, tracking):
    """The tracking copy's run period of every chip: 0 from chip 0 of the run, one step at every
    later bin-0 chip. Bins already hold an alignment's shift, so a bin 0 that the shift skips is
    not counted and one that the aligned beat lands on is."""
    errors = []
    period = {}
    for run in reference.runs:
        count = 0
        for chip in run.chips:
            if chip.k > 0 and chip.bin == 0:
                count += 1
            period[(run.index, chip.k)] = count
    checked = 0
    for (cycle, got), beat in zip(tracking, reference.complete_beats()):
        for lane, (chip_got, chip) in enumerate(zip(got, beat.chips)):
            wanted = period[(chip.run, chip.k)] % 256
            if chip_got["run_period_low"] != wanted or chip_got["scrambled"]:
                errors.append(f"cycle {cycle} lane {lane}: run {chip.run} chip {chip.k} run "
                              f"period {chip_got['run_period_low']} scrambled "
                              f"{chip_got['scrambled']}, expected {wanted} and no pattern")
                return errors, checked
            checked += 1
    return errors, checked
