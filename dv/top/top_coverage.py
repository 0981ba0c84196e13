#!/usr/bin/env python3
"""Cover points of the top-level tests, and a merge of every test's coverage file.

usage: top_coverage.py BUILD_DIR   (merges BUILD_DIR/*/top_coverage.xml and prints the bins)
"""

import math
import sys
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

import records

COVERAGE_FILE = "top_coverage.xml"
LENGTH_BINS = ["15", "16..127 even", "17..127 odd", "128..255", "256..1022", "1023", "1024"]
PERIOD_BINS = ["1", "2..15", "16..255", "256..65535", "65536"]
LOAD_BINS = ["under the gap-free limit", "at the gap-free limit", "over the gap-free limit"]
FORMATS = ["raw", "tap float", "block float"]
SPACINGS = ["chip", "half chip"]
FLOOR_BINS = ["floor removal off", "floor removal on"]
MODES = ["shared reference", "acquisition", "tracking"]
CODE_SOURCES = ["m-sequence", "Gold", "memory binary", "memory ternary"]
SLOT_KIND_NAMES = {0: "m-sequence", 1: "Gold"}
SLOT_MEMORY = 2

# Every point and cross that the coverage target checks, bin by bin
COVER_POINTS = [
    "top.mode",
    "top.record.mode", "top.record.format", "top.record.codes", "top.record.format_by_codes",
    "top.record.length", "top.record.format_by_length", "top.record.periods", "top.record.load",
    "top.record.code_source",
    "top.record.spacing", "top.record.spacing_format", "top.record.spacing_floor",
    "top.record.spacing_by_format_by_floor",
    "top.record.lock_lost", "top.record.sample_gap", "top.record.slips", "top.record.captures_dropped",
    "top.record.records_discarded", "top.record.bus_error", "top.record.floor_not_applied",
    "top.record.kind", "top.scrambled.match", "top.scrambled.format", "top.scrambled.spacing",
    "top.scrambled.format_by_spacing",
    "top.event.abort", "top.event.reset", "top.event.bus_error", "top.event.config_change", "top.event.run",
    "top.event.ring", "top.event.drop", "top.event.code_memory_write", "top.event.backpressure",
    "top.event.slip", "top.event.slip_position",
    "top.acquisition.search", "top.acquisition.end",
    "top.tracking.drift",
]


def length_bin(length):
    if length == 15:
        return "15"
    if length < 128:
        return "16..127 even" if length % 2 == 0 else "17..127 odd"
    if length < 256:
        return "128..255"
    if length < 1023:
        return "256..1022"
    return str(length)


def period_bin(periods):
    if periods == 1:
        return "1"
    if periods < 16:
        return "2..15"
    if periods < 256:
        return "16..255"
    if periods < 65536:
        return "256..65535"
    return "65536"


def gap_free_limit(length, codes, fmt=records.RAW, spacing=records.CHIP):
    if fmt not in (records.RAW, records.TAP_FLOAT, records.BLOCK_FLOAT):
        return 2 * codes * math.ceil(length / 128)
    return records.gap_free_periods(fmt, length, codes, spacing)


def load_bin(header):
    limit = gap_free_limit(header.length, max(header.codes, 1), header.fmt, header.spacing)
    if header.periods < limit:
        return LOAD_BINS[0]
    return LOAD_BINS[1] if header.periods == limit else LOAD_BINS[2]


def flag(bit):
    return lambda header: bool(header.flags >> bit & 1)


def code_source(slot, length, code_memory):
    """Cover name of one slot of a capture: memory codes are ternary when any chip is 0."""
    if slot.kind != SLOT_MEMORY:
        return SLOT_KIND_NAMES.get(slot.kind, "unused")
    chips = slot.chips(length, code_memory)
    return "memory ternary" if any(chip == 0 for chip in chips) else "memory binary"


# Mode of a run: shared-reference records, a tracking-mode search, tracking-mode records
@CoverPoint("top.mode", xf=lambda mode: mode, bins=MODES)
def sample_mode(mode):
    pass


# Records
@CoverPoint("top.record.mode", xf=lambda header: MODES[2] if header.mode else MODES[0], bins=[MODES[0], MODES[2]])
@CoverPoint("top.record.format", xf=lambda header: FORMATS[header.fmt] if header.fmt < 3 else "undefined",
            bins=FORMATS)
@CoverPoint("top.record.length", xf=lambda header: length_bin(header.length), bins=LENGTH_BINS)
@CoverPoint("top.record.codes", xf=lambda header: header.codes, bins=[1, 2, 3, 4])
@CoverPoint("top.record.periods", xf=lambda header: period_bin(header.periods), bins=PERIOD_BINS)
@CoverPoint("top.record.load", xf=load_bin, bins=LOAD_BINS)
@CoverPoint("top.record.lock_lost", xf=flag(0), bins=[True, False])
@CoverPoint("top.record.sample_gap", xf=flag(1), bins=[True, False])
@CoverPoint("top.record.slips", xf=flag(2), bins=[True, False])
@CoverPoint("top.record.captures_dropped", xf=flag(3), bins=[True, False])
@CoverPoint("top.record.records_discarded", xf=flag(4), bins=[True, False])
@CoverPoint("top.record.bus_error", xf=flag(5), bins=[True, False])
@CoverPoint("top.record.floor_not_applied", xf=flag(7), bins=[True, False])
@CoverPoint("top.record.kind", xf=lambda header: "scrambled" if header.kind else "periodic",
            bins=["periodic", "scrambled"])
@CoverCross("top.record.format_by_codes", items=["top.record.format", "top.record.codes"])
@CoverCross("top.record.format_by_length", items=["top.record.format", "top.record.length"])
def _sample_header(header):
    pass


# Scrambled records by format, spacing and match flag
@CoverPoint("top.scrambled.match", xf=lambda header: bool(header.match), bins=[True, False])
@CoverPoint("top.scrambled.format", xf=lambda header: FORMATS[header.fmt] if header.fmt < 3 else "undefined",
            bins=FORMATS)
@CoverPoint("top.scrambled.spacing", xf=lambda header: SPACINGS[header.spacing & 1], bins=SPACINGS)
@CoverCross("top.scrambled.format_by_spacing", items=["top.scrambled.format", "top.scrambled.spacing"])
def _sample_scrambled(header):
    pass


def sample_record(header, sources=()):
    """One published record, with the code source of each code when the test knows it."""
    _sample_header(header)
    if header.kind:
        _sample_scrambled(header)
    sample_mode(MODES[2] if header.mode else MODES[0])
    for source in sources:
        sample_code_source(source)


@CoverPoint("top.record.code_source", xf=lambda source: source, bins=CODE_SOURCES)
def sample_code_source(source):
    pass


# Tap spacing of a record with a payload, by format and by floor removal on any of its codes
@CoverPoint("top.record.spacing", xf=lambda spacing, fmt, floor: SPACINGS[spacing & 1], bins=SPACINGS)
@CoverPoint("top.record.spacing_format", xf=lambda spacing, fmt, floor: FORMATS[fmt] if fmt < 3 else "undefined",
            bins=FORMATS)
@CoverPoint("top.record.spacing_floor", xf=lambda spacing, fmt, floor: FLOOR_BINS[bool(floor)], bins=FLOOR_BINS)
@CoverCross("top.record.spacing_by_format_by_floor",
            items=["top.record.spacing", "top.record.spacing_format", "top.record.spacing_floor"])
def sample_spacing(spacing, fmt, floor):
    pass


# Events
@CoverPoint("top.event.abort", xf=lambda phase: phase, bins=["accumulation", "correlation"])
def sample_abort(phase):
    pass


@CoverPoint("top.event.reset", xf=lambda phase: phase, bins=["accumulation", "correlation", "bursts"])
def sample_reset(phase):
    pass


@CoverPoint("top.event.bus_error", xf=lambda response, place: (response, place),
            bins=[("SLVERR", "payload"), ("DECERR", "payload"), ("SLVERR", "header"), ("DECERR", "header")])
def sample_bus_error(response, place):
    pass


@CoverPoint("top.event.config_change", xf=lambda kind: kind,
            bins=["FORMAT", "PERIODS", "CODE_COUNT", "FLOOR_REMOVAL", "CODE_LENGTH", "MODE", "TAP_SPACING"])
def sample_config_change(kind):
    pass


@CoverPoint("top.event.run", xf=lambda kind: kind,
            bins=["single", "counted", "continuous", "stop", "restart", "trigger"])
def sample_run(kind):
    pass


@CoverPoint("top.event.ring", xf=lambda event: event,
            bins=["full", "wrap", "halt", "init_refused"])
def sample_ring(event):
    pass


@CoverPoint("top.event.drop", xf=lambda count: min(count, 3), bins=[1, 2, 3], bins_labels=["1", "2", "3 or more"])
def sample_drops(count):
    pass


@CoverPoint("top.event.code_memory_write", xf=lambda outcome: outcome, bins=["refused", "accepted"])
def sample_code_memory_write(outcome):
    pass


# AW or W ready low while the block offers, and B answered late or out of order
@CoverPoint("top.event.backpressure", xf=lambda channel: channel,
            bins=["AW stalled", "W stalled", "B late", "B out of order"])
def sample_backpressure(channel):
    pass


def sample_memory(memory):
    """Backpressure the memory applied during a test, once per kind."""
    for channel, count in memory.backpressure.items():
        if count:
            sample_backpressure(channel)


# Slips of tracking-mode runs, by the direction of the clock offset and by where the unit sits
@CoverPoint("top.event.slip", xf=lambda chips_fast: "chips faster" if chips_fast else "chips slower",
            bins=["chips faster", "chips slower"])
def sample_slip(chips_fast):
    pass


@CoverPoint("top.event.slip_position", xf=lambda bin_, length: slip_position(bin_, length),
            bins=["inside a period", "at a period boundary"])
def sample_slip_position(bin_, length):
    pass


def slip_position(bin_, length):
    last_unit = length - 1 if length % 2 else length - 2
    return "at a period boundary" if bin_ in (0, last_unit) else "inside a period"


# Acquisition
@CoverPoint("top.acquisition.search", xf=lambda locked: "lock" if locked else "no lock", bins=["lock", "no lock"])
def sample_search(locked):
    pass


@CoverPoint("top.acquisition.end", xf=lambda event: event,
            bins=["STOP in ACQUIRE", "ABORT in ACQUIRE", "restart in ACQUIRE", "ABORT in PULL_IN"])
def sample_acquisition_end(event):
    pass


# Tracking: the direction of the drift the loops followed through a capture
@CoverPoint("top.tracking.drift", xf=lambda clock_ppm, carrier_hz: (clock_ppm > 0, carrier_hz > 0),
            bins=[(True, True), (False, False)], bins_labels=["+clock +carrier", "-clock -carrier"])
def sample_drift(clock_ppm, carrier_hz):
    pass


def export(path=COVERAGE_FILE):
    coverage_db.export_to_xml(filename=str(path))


def merge(build_dir):
    from cocotb_coverage.coverage import merge_coverage
    import logging
    files = sorted(str(path) for path in Path(build_dir).glob(f"*/{COVERAGE_FILE}"))
    if not files:
        print(f"no {COVERAGE_FILE} under {build_dir}")
        return 1
    merged = Path(build_dir) / "top_coverage_merged.xml"
    merge_coverage(logging.getLogger("coverage").info, str(merged), *files)
    print(merged.read_text())
    return 0


if __name__ == "__main__":
    sys.exit(merge(sys.argv[1] if len(sys.argv) > 1 else "build/top"))
