"""Reference of the resampler's arithmetic and numbering, written from the specification.

The timing NCO, the Farrow filter and the chip numbering follow the interface
specification's sections Resampler, Acquisition and Chip numbering and captures, in plain
Python integers.
A Scoreboard then checks what the design delivered against those chips, using only the events
the design reported to decide which captures ran and which slip units it dropped.
"""

import os
import re
from dataclasses import dataclass, field
from pathlib import Path

FRACTION = 32
ONE = 1 << FRACTION
FOUR = 4 << FRACTION
CHIP_MAX = 511
CLIP_MAX = 31
# Cycles from a beat at the port to its chips on the tracking copy, with room to spare
TRACKING_TAIL = 24


# Coefficients
def farrow_table_path():
    override = os.environ.get("TBS_FARROW_TABLE")
    if override:
        return Path(override)
    root = Path(os.environ.get("TBS_REPO_ROOT", Path(__file__).resolve().parents[3]))
    return root / "rtl" / "tbs_farrow_table_pkg.sv"


def sv_integer(text):
    """Value of a SystemVerilog integer literal such as -16'sd2335, 16'sh1f or 42."""
    text = text.replace("_", "")
    negative = text.startswith("-")
    text = text.lstrip("+-")
    match = re.fullmatch(r"(\d*)'(s?)([dDhHbBoO])([0-9a-fA-F]+)", text)
    if match:
        size, signed, base, digits = match.groups()
        value = int(digits, {"d": 10, "h": 16, "b": 2, "o": 8}[base.lower()])
        if signed and size and value >> (int(size) - 1):
            value -= 1 << int(size)
    else:
        value = int(text)
    return -value if negative else value


def load_farrow_table(path=None):
    """FARROW_COEFF[branch][tap] from the package source, branch-major as declared."""
    text = Path(path or farrow_table_path()).read_text()
    text = re.sub(r"//[^\n]*", "", text)
    start = text.index("FARROW_COEFF")
    body = text[text.index("=", start) + 1:text.index(";", start)]
    numbers = re.findall(r"[-+]?\s*\d*'s?[dDhHbBoO][0-9a-fA-F_]+|[-+]?\s*\d+", body)
    values = [sv_integer(re.sub(r"\s", "", number)) for number in numbers]
    assert len(values) == 32, f"expected 32 Farrow coefficients, found {len(values)}"
    table = [values[8 * branch:8 * branch + 8] for branch in range(4)]
    assert table[0] == [0, 0, 0, 16384, 0, 0, 0, 0], "branch 0 must be the unit impulse"
    return table


# Arithmetic
def clamp(value):
    return max(-CHIP_MAX, min(CHIP_MAX, value))


class Farrow:
    """The specification's cubic Farrow filter over one rail's sample stream."""

    def __init__(self, table):
        self.table = table

    def value(self, samples, n, mu16):
        """Filter output at sample n + mu16 / 2^16, and whether the clamp changed it."""
        def x(index):
            return samples[index] if 0 <= index < len(samples) else 0
        branch = [sum(self.table[b][k] * x(n - 3 + k) for k in range(8)) for b in range(4)]
        a = branch[3]
        for b in (2, 1, 0):
            a = ((a * mu16) >> 16) + branch[b]
        y = (a + 8192) >> 14
        return clamp(y), clamp(y) != y


def step_from_ppm(ppm):
    """TIMING_STEP for a transmitter clock offset, 2 * (1 + ppm * 1e-6) to 32 fraction bits."""
    return round(2 * (1 + ppm * 1e-6) * ONE)


@dataclass
class Beat:
    cycle: int
    index: int
    run_start: bool
    time_stamp: int
    clip_count: int
    samples: list
    gap_before: bool
    rate: int = 0
    phase: int = 0
    align: tuple = None
    chips: list = field(default_factory=list)


@dataclass
class Chip:
    run: int
    k: int
    beat: int
    lane: int
    instant: int
    bin: int
    ontime: tuple
    midchip: tuple
    clamps: int
    time_stamp: int
    aligned: bool = False
    code_phase: int = 0


@dataclass
class Run:
    index: int
    step: int
    phase: int
    code_length: int
    bin_offset: int
    first_beat: int
    chips: list = field(default_factory=list)
    bin_delta: int = 0
    aligned: bool = False


class Reference:
    """Chips of every run since a reset, from the cycles the testbench drove.

    Each cycle record holds the beat at the port (or None), the tracking update (or None), the
    acquired alignment as (half_sample, bin_delta) (or None) and the run configuration in force.

    An alignment acts like a phase correction: the first valid beat in or after its cycle takes
    it, unless that beat starts a run, which drops it. From that beat on every instant of the
    run lies half_sample samples later, every bin is increased by bin_delta modulo N and every
    chip is marked aligned.
    """

    def __init__(self, table, cycles):
        self.farrow = Farrow(table)
        self.beats = []
        self.runs = []
        self._collect(cycles)
        self._instants()
        self._values()

    def _collect(self, cycles):
        rate_q = 0
        phase_pending = 0
        gap_pending = False
        align_pending = None
        for number, record in enumerate(cycles):
            beat = record["beat"]
            update = record.get("update")
            align = record.get("align")
            beat_align = align if align is not None else align_pending
            valid = beat is not None
            run_start = valid and beat["run_start"]
            if update is not None:
                rate_next = update["rate"]
                beat_phase = update["phase"]
            else:
                rate_next = 0 if run_start else rate_q
                beat_phase = 0 if run_start else phase_pending
            if valid:
                self.beats.append(Beat(
                    cycle=number, index=len(self.beats), run_start=run_start,
                    time_stamp=beat["time_stamp"], clip_count=beat["clip_count"],
                    samples=list(beat["samples"]), gap_before=gap_pending and not run_start,
                    rate=rate_next, phase=beat_phase,
                    align=None if run_start else beat_align))
                if run_start:
                    # Run-level configuration is taken the cycle after the port cycle
                    config = cycles[number + 1]["config"] if number + 1 < len(cycles) \
                        else record["config"]
                    offset = config["bin_offset"] if config["mode"] == 1 else 0
                    self.runs.append(Run(len(self.runs), config["timing_step"],
                                         config["timing_phase"], config["code_length"],
                                         offset, len(self.beats) - 1))
            if valid:
                align_pending = None
            elif align is not None:
                align_pending = align
            if update is not None or run_start:
                rate_q = rate_next
            if valid:
                phase_pending = 0
            elif update is not None:
                phase_pending = update["phase"]
            gap_pending = not valid

    def _instants(self):
        run = None
        instant = 0
        for beat in self.beats:
            if beat.run_start:
                run = self.runs[[r.first_beat for r in self.runs].index(beat.index)]
                instant = run.phase
            if run is None:
                continue
            step = run.step + beat.rate
            instant += beat.phase
            if beat.align is not None:
                half_sample, bin_delta = beat.align
                instant += half_sample * ONE
                run.bin_delta = (run.bin_delta + bin_delta) % run.code_length
                run.aligned = True
            lane = 0
            while instant < FOUR:
                assert lane < 3, "a fourth chip instant in one beat"
                midchip = instant + (step >> 1)
                chip = Chip(run=run.index, k=len(run.chips), beat=beat.index, lane=lane,
                            instant=instant, bin=0, ontime=(0, 0), midchip=(0, 0), clamps=0,
                            time_stamp=beat.time_stamp + (instant >> (FRACTION - 5)))
                chip.bin = (chip.k + run.bin_offset + run.bin_delta) % run.code_length
                chip.code_phase = (chip.bin - run.bin_offset) % run.code_length
                chip.aligned = run.aligned
                chip.midchip_instant = midchip
                run.chips.append(chip)
                beat.chips.append(chip)
                instant += step
                lane += 1
            instant -= FOUR

    def _values(self):
        rail_i = []
        rail_q = []
        for beat in self.beats:
            for sample in beat.samples:
                rail_i.append(sample[0])
                rail_q.append(sample[1])
        for beat in self.beats:
            base = 4 * beat.index
            for chip in beat.chips:
                values = []
                clamps = 0
                for instant in (chip.instant, chip.midchip_instant):
                    n = base + (instant >> FRACTION)
                    mu16 = (instant >> 16) & 0xFFFF
                    value_i, clip_i = self.farrow.value(rail_i, n, mu16)
                    value_q, clip_q = self.farrow.value(rail_q, n, mu16)
                    values.append((value_i, value_q))
                    clamps += int(clip_i) + int(clip_q)
                chip.ontime, chip.midchip = values
                chip.clamps = clamps

    def complete_chips(self):
        """Chips whose beat has the two valid beats after it, which their values need."""
        last = len(self.beats) - 3
        return [chip for run in self.runs for chip in run.chips if chip.beat <= last]

    def complete_beats(self):
        """Beats with chips whose values are complete, in stream order."""
        return [beat for beat in self.beats[:max(0, len(self.beats) - 2)] if beat.chips]


def check_tracking(reference, tracking, cut_short=False):
    """Checks the tracking copy: every chip of every run, one beat's chips a cycle, lane 0 the
    oldest, with its values, its code phase (bin - D) mod N and its aligned flag.

    tracking: (cycle, [chip, ...]) for every cycle with a valid lane. Chips of the beats that
    reached the port in the last TRACKING_TAIL cycles may still be in the pipeline. With
    cut_short (a reset ended the segment) any prefix of the expected stream is enough.
    """
    errors = []
    beats = reference.complete_beats()
    last_cycle = reference.beats[-1].cycle if reference.beats else 0
    required = 0 if cut_short else \
        len([beat for beat in beats if beat.cycle + TRACKING_TAIL <= last_cycle])
    if not required <= len(tracking) <= len(beats):
        errors.append(f"{len(tracking)} cycles carried tracking chips, {required} to "
                      f"{len(beats)} beats expected")
    for (cycle, got), beat in zip(tracking, beats):
        if len(got) != len(beat.chips):
            errors.append(f"cycle {cycle}: {len(got)} tracking chips, beat {beat.index} has "
                          f"{len(beat.chips)}")
            break
        for lane, (chip_got, chip) in enumerate(zip(got, beat.chips)):
            values = ((chip_got["ontime"]["i"], chip_got["ontime"]["q"]),
                      (chip_got["midchip"]["i"], chip_got["midchip"]["q"]),
                      chip_got["code_phase"], bool(chip_got["aligned"]))
            wanted = (chip.ontime, chip.midchip, chip.code_phase, chip.aligned)
            if values != wanted:
                errors.append(f"cycle {cycle} lane {lane}: run {chip.run} chip {chip.k} got "
                              f"{values}, expected {wanted}")
                break
        if errors:
            break
    return errors


def check_tracking_captures(reference, tracking, scoreboard):
    """Every tracking chip inside a capture that ended must carry that capture's tag as valid.

    The captures come from the scoreboard's reading of the start and end events.
    """
    scoreboard.build_captures()
    owner = {}
    for capture in scoreboard.captures:
        if capture.periods_done is None:
            continue
        first, last = scoreboard.capture_range(capture)
        for k in range(first, last):
            owner[(capture.run, k)] = capture.tag
    errors = []
    checked = 0
    for (cycle, got), beat in zip(tracking, reference.complete_beats()):
        for lane, (chip_got, chip) in enumerate(zip(got, beat.chips)):
            tag = owner.get((chip.run, chip.k))
            if tag is None:
                continue
            checked += 1
            if chip_got["capture"] != {"valid": 1, "tag": tag}:
                errors.append(f"cycle {cycle} lane {lane}: run {chip.run} chip {chip.k} carries "
                              f"capture {chip_got['capture']}, expected tag {tag}")
                break
        if errors:
            break
    return errors, checked


def unit_of(bin_index, code_length):
    """First bin and size of the slip unit that holds a bin."""
    if code_length % 2 and bin_index == code_length - 1:
        return bin_index, 1
    return bin_index & ~1, 2


def storage_of(bin_index, code_length):
    if code_length % 2 and bin_index == code_length - 1:
        return 2
    return bin_index & 1


class ElasticRule:
    """Cycle model of the elastic buffer, from the specification's section Elastic buffer and slips.

    Lanes are dicts with valid, keep, unit_first, unit_pair, storage, period, id, bin, tag and
    the marks start, period_start and end. step() takes the lanes offered in a cycle and
    returns the entries that leave in that cycle, which reach the accumulator port one cycle
    later. Spare end entries have id 0.
    """

    RESERVE = 6
    SPARE = 1

    def __init__(self, depth):
        self.entries = depth + self.RESERVE + self.SPARE
        self.held = []
        self.partner = None
        self.intake = []
        self.judged = []
        self.open = False
        self.has_chip = False
        self.pend_period = False
        self.pend_capture = False
        self.slips = []

    def step(self, offered):
        free = self.entries - len(self.held) - (self.partner == "admit")
        leaving = self.held[:1]
        if len(self.held) >= 2 and self.held[1]["storage"] != self.held[0]["storage"]:
            leaving = self.held[:2]
        written = self._write(len(self.held) > len(leaving))
        self.held = self.held[len(leaving):] + written
        self.judged = self._judge(self.intake, free)
        self.intake = [lane for lane in offered if lane["valid"]]
        return leaving

    def _judge(self, lanes, free):
        """Verdicts of the units that start in one cycle's lanes, all against one free count."""
        need = self.RESERVE + self.SPARE
        verdicts = []
        for lane in lanes:
            if lane["unit_first"] or not self.open:
                self.open = lane["keep"] and lane["unit_pair"]
                if lane["keep"]:
                    need += 2 if lane["unit_pair"] else 1
                verdicts.append((lane, lane["keep"] and free >= need))
            else:
                self.open = False
                verdicts.append((lane, False))
        return verdicts

    def _entry(self, lane, **marks):
        entry = {"id": lane["id"], "storage": lane["storage"], "bin": lane["bin"],
                 "tag": lane["tag"], "start": lane["start"],
                 "period_start": lane["period_start"], "end": lane["end"]}
        entry.update(marks)
        return entry

    def _write(self, youngest_stays):
        """Admitted chips, slip records and moved marks of the units judged a cycle before."""
        written = []
        for lane, admitted in self.judged:
            end_slipped = False
            if lane["unit_first"] or self.partner is None:
                self.partner = None
                if lane["keep"]:
                    if lane["start"]:
                        self.has_chip = self.pend_period = self.pend_capture = False
                    if admitted:
                        written.append(self._entry(
                            lane, start=lane["start"] or self.pend_capture,
                            period_start=lane["period_start"] or self.pend_period))
                        self.has_chip = True
                        self.pend_period = self.pend_capture = False
                        self.partner = "admit" if lane["unit_pair"] else None
                    else:
                        self.slips.append((lane["tag"], lane["period"], lane["bin"]))
                        self.pend_period = self.pend_period or lane["period_start"]
                        self.pend_capture = self.pend_capture or lane["start"]
                        self.partner = "slip" if lane["unit_pair"] else None
                        end_slipped = lane["end"]
            else:
                if self.partner == "admit" and lane["keep"]:
                    written.append(self._entry(lane))
                elif self.partner != "admit":
                    end_slipped = lane["keep"] and lane["end"]
                self.partner = None

            # A slipped capture end moves to the capture's youngest chip, or to a spare entry
            if end_slipped:
                if self.has_chip and written:
                    written[-1]["end"] = True
                elif self.has_chip and youngest_stays:
                    self.held[-1]["end"] = True
                else:
                    written.append(self._entry(lane, id=0, end=True, start=self.pend_capture,
                                               period_start=self.pend_period))
                self.has_chip = self.pend_period = self.pend_capture = False
        return written


@dataclass
class Capture:
    tag: int
    run: int
    first: int
    periods: int
    start_cycle: int
    periods_done: int = None
    end_cycle: int = None
    aborted: bool = False
    abort_cycle: int = None
    run_closed: bool = False
    slipped: set = field(default_factory=set)
    delivered: list = field(default_factory=list)


class Scoreboard:
    """Checks delivered chips and events against the reference chips.

    outputs: (cycle, [chip, ...]) for every cycle with a valid chip, chip 0 first.
    events: lists of (cycle, fields) per event kind.
    periods_at: cycle -> P driven in that cycle. aborts: cycles with an abort.
    """

    def __init__(self, reference, outputs, events, periods_at, aborts=(), end_requests=(),
                 cut_short=False):
        self.reference = reference
        self.cut_short = cut_short
        self.outputs = outputs
        self.events = events
        self.periods_at = periods_at
        self.aborts = sorted(aborts)
        self.end_requests = sorted(end_requests)
        self.errors = []
        self.captures = []
        self.chips = reference.complete_chips()
        self.by_time = {(chip.run, chip.time_stamp): chip for chip in self.chips}

    def fail(self, message):
        if len(self.errors) < 20:
            self.errors.append(message)

    def run_of_time(self, time_stamp):
        for run in self.reference.runs:
            if (run.index, time_stamp) in self.by_time:
                return self.by_time[(run.index, time_stamp)]
        return None

    def build_captures(self):
        for cycle, start in self.events["start"]:
            chip = self.run_of_time(start["timestamp"])
            if chip is None:
                self.fail(f"start at cycle {cycle}: timestamp {start['timestamp']} is no chip")
                continue
            if chip.bin != 0:
                self.fail(f"start at cycle {cycle} on chip {chip.k} with bin {chip.bin}")
            self.captures.append(Capture(start["tag"], chip.run, chip.k,
                                         self.periods_at[cycle], cycle))
        for cycle, end in self.events["end"]:
            # Captures never overlap, so an end belongs to the last capture started before it
            started = [c for c in self.captures if c.start_cycle < cycle]
            if not started or started[-1].tag != end["tag"] or \
                    started[-1].periods_done is not None:
                self.fail(f"end at cycle {cycle} for tag {end['tag']} with no open capture")
                continue
            capture = started[-1]
            capture.periods_done = end["periods_done"]
            capture.end_cycle = cycle
            if capture.periods_done > capture.periods:
                self.fail(f"capture {capture.tag} (run {capture.run}, chip {capture.first}, "
                          f"start cycle {capture.start_cycle}, end cycle {cycle}) ended after "
                          f"{capture.periods_done} periods, P = {capture.periods}")
        for cycle, aborted in self.events.get("aborted", []):
            # An abort report names the capture it closed, the last one started before it
            started = [c for c in self.captures if c.start_cycle < cycle]
            if not started or started[-1].tag != aborted["tag"] or \
                    started[-1].periods_done is not None or started[-1].aborted:
                self.fail(f"abort report at cycle {cycle} for tag {aborted['tag']} "
                          "names no open capture")
                continue
            started[-1].aborted = True
            started[-1].abort_cycle = cycle
            # With no abort pulse near, a run start closed it, right after its run's last chip
            started[-1].run_closed = not any(started[-1].start_cycle - 2 <= pulse <= cycle
                                             for pulse in self.aborts)
        for capture in self.captures:
            if capture.periods_done is None:
                later = [c for c in self.captures if c.start_cycle > capture.start_cycle]
                if later and not capture.aborted:
                    self.fail(f"capture {capture.tag} closed with neither an end nor an abort")
            elif capture.periods_done != capture.periods:
                requested = [cycle for cycle in self.end_requests
                             if capture.start_cycle - 3 <= cycle <= capture.end_cycle]
                if not requested:
                    self.fail(f"capture {capture.tag} ended early with no end request")
        for cycle, slip in self.events["slip"]:
            owners = [c for c in self.captures if c.tag == slip["tag"] and c.start_cycle < cycle]
            if not owners:
                self.fail(f"slip at cycle {cycle} for tag {slip['tag']} with no capture")
                continue
            capture = owners[-1]
            length = self.reference.runs[capture.run].code_length
            first, size = unit_of(slip["bin"], length)
            if first != slip["bin"]:
                self.fail(f"slip at cycle {cycle} logs bin {slip['bin']}, not a unit's first")
            k = capture.first + slip["period"] * length + slip["bin"]
            capture.slipped.update(range(k, k + size))

    def capture_range(self, capture):
        length = self.reference.runs[capture.run].code_length
        return capture.first, capture.first + capture.periods_done * length

    def check(self):
        self.build_captures()
        if self.errors:
            return self.errors
        chip_at = {(chip.run, chip.k): chip for chip in self.chips}

        # Delivered chips against the reference
        delivered = []
        for cycle, chips in self.outputs:
            for chip in chips:
                delivered.append((cycle, chip))
        expected = []
        for capture in self.captures:
            if capture.periods_done is not None:
                capture.range = self.capture_range(capture)
            elif capture.aborted and capture.run_closed:
                capture.range = (capture.first, len(self.reference.runs[capture.run].chips))
            else:
                capture.range = (capture.first, None)
        # Captures with no end take the prefix they delivered in order
        position = 0
        for capture in self.captures:
            first, last = capture.range
            keys = []
            k = first
            while True:
                if last is not None and k >= last:
                    break
                if (capture.run, k) not in chip_at:
                    break
                if k in capture.slipped:
                    k += 1
                    continue
                keys.append(k)
                k += 1
            if last is None:
                # Keep only the prefix that was actually delivered in order
                taken = 0
                while (position + taken < len(delivered) and taken < len(keys)
                       and self.matches(chip_at[(capture.run, keys[taken])],
                                        delivered[position + taken][1], capture)):
                    taken += 1
                keys = keys[:taken]
            for key in keys:
                expected.append((capture, chip_at[(capture.run, key)]))
            position += len(keys)

        if len(delivered) != len(expected) and not (self.cut_short and len(delivered) < len(expected)):
            self.fail(f"{len(delivered)} chips delivered, {len(expected)} expected")
        for index, ((cycle, got), (capture, chip)) in enumerate(zip(delivered, expected)):
            if not self.matches(chip, got, capture):
                self.fail(f"delivery {index} at cycle {cycle}: got bin {got['bin']} "
                          f"on {got['ontime']} mid {got['midchip']} tag {got['tag']}, "
                          f"expected chip {chip.k} bin {chip.bin} on {chip.ontime} "
                          f"mid {chip.midchip} tag {capture.tag}")
                break
            capture.delivered.append((chip, got))
        if self.errors:
            return self.errors

        # Two chips of one cycle never share a bank
        cycles = {}
        for (cycle, got), (capture, chip) in zip(delivered, expected):
            length = self.reference.runs[capture.run].code_length
            cycles.setdefault(cycle, []).append(storage_of(chip.bin, length))
        for cycle, banks in cycles.items():
            if len(banks) == 2 and banks[0] == banks[1]:
                self.fail(f"cycle {cycle}: two chips on one bank")

        # Marks
        for capture in self.captures:
            length = self.reference.runs[capture.run].code_length
            if not capture.delivered:
                self.fail(f"capture {capture.tag} delivered no chip")
                continue
            first, last = capture.range
            kept = [k for k in range(first, last if last is not None else first)
                    if k not in capture.slipped]
            last_kept = kept[-1] if kept else None
            for position, (chip, got) in enumerate(capture.delivered):
                want_start = position == 0
                previous = capture.delivered[position - 1][0].k if position else capture.first - 1
                period_boundary = (chip.k - capture.first) // length != \
                    (previous - capture.first) // length
                want_period = want_start or period_boundary
                want_end = (not capture.aborted and capture.periods_done is not None
                            and chip.k == last_kept)
                if (got["capture_start"], got["period_start"], got["capture_end"]) != \
                        (int(want_start), int(want_period), int(want_end)):
                    self.fail(f"capture {capture.tag} chip {chip.k} bin {chip.bin}: marks "
                              f"start/period/end {got['capture_start']}{got['period_start']}"
                              f"{got['capture_end']}, expected {int(want_start)}"
                              f"{int(want_period)}{int(want_end)}")
                    break
        return self.errors

    def matches(self, chip, got, capture):
        return (got["bin"] == chip.bin and got["tag"] == capture.tag
                and (got["ontime"]["i"], got["ontime"]["q"]) == chip.ontime
                and (got["midchip"]["i"], got["midchip"]["q"]) == chip.midchip)

    def capture_of(self, chip):
        for capture in self.captures:
            if capture.run != chip.run:
                continue
            first, last = capture.range
            if last is None:
                last = first + len(capture.delivered) + len(capture.slipped)
            if first <= chip.k < last:
                return capture, chip.k == last - 1
        return None, False

    def beat_owner(self, beat):
        """Capture that owns a beat's events: the one holding its first chip, or for a beat
        with no chip, the capture still open after the chip before it."""
        if beat.chips:
            return self.capture_of(beat.chips[0])[0]
        for earlier in reversed(self.reference.beats[:beat.index]):
            if earlier.run_start and not earlier.chips:
                return None
            if earlier.chips:
                capture, last = self.capture_of(earlier.chips[-1])
                return None if last else capture
            if earlier.run_start:
                return None
        return None

    def open_before(self, beat):
        """Capture still open after the last chip before a beat."""
        for earlier in reversed(self.reference.beats[:beat.index]):
            if earlier.chips:
                capture, last = self.capture_of(earlier.chips[-1])
                return None if last else capture
        return None

    def expected_beat_events(self, near_abort=16):
        """Gap and clip events the reference expects, skipping beats near an abort."""
        gaps = []
        clips = []
        uncertain = set()
        for capture in self.captures:
            if capture.aborted and not capture.run_closed:
                _, last = capture.range
                last = last if last is not None else capture.first + len(capture.delivered)
                uncertain.update(range(last - near_abort, last + near_abort))
        complete = len(self.reference.beats) - 3
        for beat in self.reference.beats[:complete + 1]:
            owner = self.beat_owner(beat)
            if beat.chips and beat.chips[0].k in uncertain:
                return gaps, clips, beat.index
            # A gap flags the capture only when the chips on both sides of it belong to it
            if beat.gap_before and not beat.run_start:
                open_capture = self.open_before(beat)
                if open_capture is not None:
                    gaps.append(open_capture.tag)
            if owner is None:
                continue
            count = beat.clip_count + sum(chip.clamps for chip in beat.chips)
            if count:
                clips.append((owner.tag, min(count, CLIP_MAX)))
        return gaps, clips, None
