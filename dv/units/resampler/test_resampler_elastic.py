"""Tests of the elastic buffer alone, with numbered chips made in the test.

The stream follows the numberer's rules (consecutive bins, captures from bin 0 to bin N-1,
aborts that cut a capture anywhere) at up to three chips a cycle, so the buffer fills and
slips at every position, and at a small depth whole captures slip. One test also holds every
cycle's departures and every slip against a cycle model of the specification's slip rule.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import resampler_fields as fields
from resampler_bench import CLOCK_PERIOD_NS, parameters
from resampler_reference import ElasticRule, storage_of, unit_of

LANE_BITS = fields.width(fields.NUMBERED_CHIP)
CHIP_BITS = fields.width(fields.CHIP)


class Stream:
    """Numbered chips of one run, with captures, periods, ends and aborts."""

    def __init__(self, rng, code_length, periods_max, abort_rate, start_rate=0.8):
        self.rng = rng
        self.code_length = code_length
        self.periods_max = periods_max
        self.abort_rate = abort_rate
        self.start_rate = start_rate
        self.bin = rng.randrange(code_length)
        self.next_id = 1
        self.tag = 0
        self.capture = None
        self.captures = []
        self.chips = []

    def chip(self, cycle=-1, start=None, end=None, abort=None):
        """Next chip; start, end and abort override the random choices when given."""
        bin_index = self.bin
        self.bin = (self.bin + 1) % self.code_length
        identity = self.next_id
        self.next_id += 1
        if identity % (1 << 20) == 0:
            identity = self.next_id
            self.next_id += 1
        capture = self.capture
        if abort is None:
            abort = self.rng.random() < self.abort_rate
        if start is None:
            start = self.rng.random() < self.start_rate
        if capture is not None and abort:
            capture["aborted"] = True
            self.capture = capture = None
        if capture is None and bin_index == 0 and start:
            self.tag = (self.tag + 1) % 8
            capture = {"tag": self.tag, "periods": 1 if end else self.rng.randint(1, self.periods_max),
                       "period": 0, "aborted": False, "ended": False, "chips": []}
            self.captures.append(capture)
            self.capture = capture
            start = True
        else:
            start = False
        record = {"id": identity, "cycle": cycle, "bin": bin_index, "keep": capture is not None,
                  "capture": capture, "period": capture["period"] if capture else 0,
                  "start": start, "period_start": capture is not None and bin_index == 0,
                  "end": False}
        if capture is not None:
            capture["chips"].append(record)
            if bin_index == self.code_length - 1:
                if end is not None:
                    capture["periods"] = capture["period"] + 1 if end else capture["periods"] + 1
                if capture["period"] + 1 == capture["periods"]:
                    record["end"] = True
                    capture["ended"] = True
                    self.capture = None
                else:
                    capture["period"] += 1
        first, size = unit_of(bin_index, self.code_length)
        record["unit_first"] = first == bin_index
        record["unit_pair"] = size == 2
        record["storage"] = storage_of(bin_index, self.code_length)
        self.chips.append(record)
        return record


def lane_value(record):
    identity = record["id"]
    chip = {
        "ontime": {"i": identity & 0x3FF, "q": (identity >> 10) & 0x3FF},
        "midchip": {"i": (identity * 7) & 0x3FF, "q": (identity * 13) & 0x3FF},
        "bin": record["bin"], "period_start": int(record["period_start"]),
        "capture_start": int(record["start"]), "capture_end": int(record["end"]),
        "tag": record["capture"]["tag"] if record["capture"] else 0,
    }
    return fields.pack(fields.NUMBERED_CHIP, {
        "valid": 1, "keep": int(record["keep"]), "unit_first": int(record["unit_first"]),
        "unit_pair": int(record["unit_pair"]), "storage": record["storage"],
        "period": record["period"], "chip": chip})


def chip_identity(chip):
    raw = lambda value: value & 0x3FF
    return raw(chip["ontime"]["i"]) | (raw(chip["ontime"]["q"]) << 10)


async def run_stream(dut, stream, cycles, rng, rate):
    """Drive the stream and collect deliveries and slip events."""
    delivered = []
    slips = []
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        valid = int(dut.resampler_accumulator_valid.value)
        if valid:
            bits = str(dut.resampler_accumulator_chip.value)
            chips = [fields.unpack(fields.CHIP, int(bits[CHIP_BITS:], 2))]
            if valid & 2:
                chips.append(fields.unpack(fields.CHIP, int(bits[:CHIP_BITS], 2)))
            delivered.append((cycle, chips))
        slip = fields.unpack(fields.SLIP, int(dut.resampler_control_slip.value))
        if slip["valid"]:
            slips.append((cycle, slip))
        count = 0
        if cycle < cycles - 60:
            count = min(3, sum(rng.random() < rate for _ in range(3)))
        value = 0
        for lane in range(count):
            value |= lane_value(stream.chip(cycle)) << (LANE_BITS * lane)
        dut.numberer_elastic_chip.value = value
    return delivered, slips


def check(stream, delivered, slips, allow_cut=False):
    """Conservation, marks and banks, from the logged slips alone."""
    length = stream.code_length
    slipped = set()
    for cycle, slip in slips:
        # The unit arrived a few cycles before its log record, and tags repeat
        owners = [c for c in stream.captures if c["tag"] == slip["tag"]
                  and any(r["period"] == slip["period"] and r["bin"] == slip["bin"]
                          and r["unit_first"] and r["cycle"] < cycle for r in c["chips"])]
        assert owners, f"slip {slip} matches no unit"
        capture = owners[-1]
        first = [r for r in capture["chips"] if r["period"] == slip["period"]
                 and r["bin"] == slip["bin"]][0]
        unit = [r for r in capture["chips"] if r["period"] == slip["period"]
                and unit_of(r["bin"], length)[0] == slip["bin"]]
        assert first["unit_first"]
        for record in unit:
            assert record["id"] not in slipped, "unit logged twice"
            slipped.add(record["id"])

    expected = [r for r in stream.chips if r["keep"] and r["id"] not in slipped]
    flat = [(cycle, chip) for cycle, chips in delivered for chip in chips]
    real = [(cycle, chip) for cycle, chip in flat if chip_identity(chip) != 0]
    marks_only = [(cycle, chip) for cycle, chip in flat if chip_identity(chip) == 0]
    if allow_cut:
        expected = expected[:len(real)]
    assert [chip_identity(chip) for _, chip in real] == [r["id"] for r in expected], \
        "delivered chips differ from the admitted chips"
    by_id = {r["id"]: r for r in stream.chips}
    for cycle, chips in delivered:
        if len(chips) == 2:
            banks = [storage_of(chip["bin"], length) for chip in chips]
            assert banks[0] != banks[1], f"cycle {cycle}: two chips on one bank"

    # Entries of each capture in delivery order, with the spare end entries. A spare entry
    # belongs to the first capture from the last one delivered on whose end unit slipped
    # and whose end has not been seen.
    entries = {}
    position = {id(c): index for index, c in enumerate(stream.captures)}
    cursor = 0
    ended_seen = set()
    for _, chip in flat:
        identity = chip_identity(chip)
        if identity:
            capture = by_id[identity]["capture"]
        else:
            assert chip["capture_end"] and chip["midchip"] == {"i": 0, "q": 0}
            candidates = [c for c in stream.captures[cursor:] if c["tag"] == chip["tag"]
                          and c["ended"] and c["chips"][-1]["id"] in slipped
                          and id(c) not in ended_seen]
            assert candidates, f"spare end entry for tag {chip['tag']} matches no capture"
            capture = candidates[0]
        cursor = position[id(capture)]
        if chip["capture_end"]:
            ended_seen.add(id(capture))
        entries.setdefault(id(capture), (capture, []))[1].append((identity, chip))
    for capture in stream.captures:
        _, got = entries.get(id(capture), (capture, []))
        if not got:
            assert capture["aborted"] or not capture["ended"] or allow_cut, \
                f"capture {capture['tag']} ended but left nothing"
            continue
        starts = [index for index, (_, chip) in enumerate(got) if chip["capture_start"]]
        ends = [index for index, (_, chip) in enumerate(got) if chip["capture_end"]]
        whole_start = capture["chips"][0]["start"]
        if whole_start:
            assert starts == [0], f"capture {capture['tag']}: start marks at {starts}"
        if capture["ended"] and not allow_cut:
            assert ends == [len(got) - 1], f"capture {capture['tag']}: end marks at {ends}"
        elif not capture["ended"]:
            assert not ends, f"aborted capture {capture['tag']} carries an end"
        # Each period's start mark sits on the first entry delivered from that period on
        seen_periods = set()
        for identity, chip in got:
            period = by_id[identity]["period"] if identity else None
            new_period = identity and period not in seen_periods
            if identity:
                seen_periods.add(period)
            if identity and new_period:
                assert chip["period_start"], f"capture {capture['tag']} period {period} unmarked"
            elif identity:
                assert not chip["period_start"], f"capture {capture['tag']}: extra period mark"
    return len(slipped), len(marks_only)


async def start(dut):
    Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
    dut.numberer_elastic_chip.value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_elastic_random(dut):
    """Random streams at several rates and code lengths, with captures, ends and aborts."""
    depth = parameters().get("DEPTH", 32)
    rng = random.Random(5 + depth)
    await start(dut)
    total_slipped = 0
    total_marks = 0
    lengths = (3, 4, 5, 6) if depth < 10 else (15, 16, 17)
    for round_index in range(8):
        length = lengths[round_index % len(lengths)]
        stream = Stream(rng, length, periods_max=3, abort_rate=0.004)
        rate = (0.72, 0.8, 0.9, 1.0)[round_index % 4]
        delivered, slips = await run_stream(dut, stream, 900, rng, rate=rate)
        slipped, marks = check(stream, delivered, slips)
        total_slipped += slipped
        total_marks += marks
    assert total_slipped > 100, f"only {total_slipped} chips slipped"
    if depth < 10:
        assert total_marks > 0, "no capture slipped whole, so the spare end entry never ran"


def rule_lane(record):
    """A stream record as the cycle model of the slip rule takes it."""
    return {"valid": True, "keep": record["keep"], "unit_first": record["unit_first"],
            "unit_pair": record["unit_pair"], "storage": record["storage"],
            "period": record["period"], "id": record["id"], "bin": record["bin"],
            "tag": record["capture"]["tag"] if record["capture"] else 0,
            "start": record["start"], "period_start": record["period_start"],
            "end": record["end"]}


def delivered_view(chip):
    return (chip_identity(chip), chip["bin"], chip["tag"], chip["capture_start"],
            chip["period_start"], chip["capture_end"])


def model_view(entry):
    return (entry["id"], entry["bin"], entry["tag"], int(entry["start"]),
            int(entry["period_start"]), int(entry["end"]))


@cocotb.test()
async def test_elastic_slip_rule(dut):
    """Departures and slips cycle by cycle against a model of the specification's slip rule.

    Every cycle's chips leaving for the accumulator, marks and spare end entries included, and
    the order of the slip records must equal the model's, at chip rates from below two a cycle
    to three a cycle, so the buffer sits at its slip threshold for most of the run.
    """
    depth = parameters().get("DEPTH", 32)
    rng = random.Random(71 + depth)
    await start(dut)
    rule = ElasticRule(depth)
    lengths = (3, 4, 5, 6) if depth < 10 else (15, 16, 17, 31)
    slips = []
    cycle = 0
    mismatches = []
    expected_next = []
    for round_index in range(9):
        stream = Stream(rng, lengths[round_index % len(lengths)], periods_max=3,
                        abort_rate=0.004)
        # The last round offers nothing and drains the buffer and the slip log
        rate = (0.7, 0.85, 0.95, 1.0)[round_index % 4] if round_index < 8 else 0.0
        for _ in range(700 if round_index < 8 else 80):
            await FallingEdge(dut.clk)
            got = []
            valid = int(dut.resampler_accumulator_valid.value)
            if valid:
                bits = str(dut.resampler_accumulator_chip.value)
                got = [fields.unpack(fields.CHIP, int(bits[CHIP_BITS:], 2))]
                if valid & 2:
                    got.append(fields.unpack(fields.CHIP, int(bits[:CHIP_BITS], 2)))
            if [delivered_view(chip) for chip in got] != expected_next and len(mismatches) < 5:
                mismatches.append((cycle, [delivered_view(chip) for chip in got], expected_next))
            slip = fields.unpack(fields.SLIP, int(dut.resampler_control_slip.value))
            if slip["valid"]:
                slips.append((slip["tag"], slip["period"], slip["bin"]))
            count = min(3, sum(rng.random() < rate for _ in range(3)))
            if round_index == 8:
                count = 0
            records = [stream.chip(cycle) for _ in range(count)]
            value = 0
            for lane, record in enumerate(records):
                value |= lane_value(record) << (LANE_BITS * lane)
            dut.numberer_elastic_chip.value = value
            expected_next = [model_view(entry) for entry in rule.step(
                [rule_lane(record) for record in records])]
            cycle += 1
    assert not mismatches, f"departures differ from the slip rule's model: {mismatches}"
    assert slips == rule.slips, \
        f"{len(slips)} slips logged, the model has {len(rule.slips)}; first records " \
        f"{slips[:4]} against {rule.slips[:4]}"
    assert len(rule.slips) > 100, f"only {len(rule.slips)} slips, the rule was hardly tested"


@cocotb.skipif(parameters().get("DEPTH", 32) != 4, reason="the replayed trace is for depth 4")
@cocotb.test()
async def test_elastic_whole_capture_slipped(dut):
    """A capture whose every unit slips still delivers its end, on a spare entry.

    The cycles replay a reachability trace of the formal proof at four chips and N = 4: an
    aborted capture leaves an even chip next to the next capture's bin 0, that pair leaves one
    chip at a time, and the following capture finds too few free entries for both its units.
    """
    rng = random.Random(3)
    await start(dut)
    stream = Stream(rng, 4, periods_max=1, abort_rate=0.0)
    stream.bin = 3
    script = [(2, [dict(start=True), dict(start=True)]),
              (3, [dict(start=True), dict(start=True, abort=True), dict(start=True)]),
              (3, [dict(start=True), dict(start=True), dict(start=True)]),
              (2, [dict(start=True, end=True), dict(start=True)])]
    delivered = []
    slips = []
    for cycle in range(30):
        await FallingEdge(dut.clk)
        valid = int(dut.resampler_accumulator_valid.value)
        if valid:
            bits = str(dut.resampler_accumulator_chip.value)
            chips = [fields.unpack(fields.CHIP, int(bits[CHIP_BITS:], 2))]
            if valid & 2:
                chips.append(fields.unpack(fields.CHIP, int(bits[:CHIP_BITS], 2)))
            delivered.append((cycle, chips))
        slip = fields.unpack(fields.SLIP, int(dut.resampler_control_slip.value))
        if slip["valid"]:
            slips.append((cycle, slip))
        value = 0
        if cycle < len(script):
            for lane, choices in enumerate(script[cycle][1][:script[cycle][0]]):
                value |= lane_value(stream.chip(cycle, **choices)) << (LANE_BITS * lane)
        dut.numberer_elastic_chip.value = value
    _, marks = check(stream, delivered, slips)
    assert marks == 1, f"{marks} spare end entries, expected one"


@cocotb.test()
async def test_elastic_reset(dut):
    """Reset while full, then chips in the first cycle after reset."""
    depth = parameters().get("DEPTH", 32)
    rng = random.Random(17)
    await start(dut)
    stream = Stream(rng, 16 if depth >= 10 else 5, periods_max=2, abort_rate=0.0)
    delivered, slips = await run_stream(dut, stream, 200, rng, rate=0.95)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.resampler_accumulator_valid.value) == 0, "chips offered in reset"
    assert not fields.unpack(fields.SLIP, int(dut.resampler_control_slip.value))["valid"]
    dut.rst_n.value = 1
    stream = Stream(rng, 16 if depth >= 10 else 5, periods_max=2, abort_rate=0.0,
                    start_rate=1.0)
    stream.bin = 0
    first = lane_value(stream.chip()) | (lane_value(stream.chip()) << LANE_BITS)
    dut.numberer_elastic_chip.value = first
    delivered, slips = await run_stream(dut, stream, 400, rng, rate=0.7)
    check(stream, delivered, slips)
    assert chip_identity(delivered[0][1][0]) == 1, "chip of the first cycle after reset lost"
