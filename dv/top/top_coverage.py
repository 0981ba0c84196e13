#!/usr/bin/env python3
"""Cover points of the top-level tests, and a merge of every test's coverage file.

usage: top_coverage.py BUILD_DIR   (merges BUILD_DIR/*/top_coverage.xml and prints the bins)
"""

import sys
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

COVERAGE_FILE = "top_coverage.xml"
LENGTH_BINS = ["15", "16..127 even", "17..127 odd", "128..255", "256..1022", "1023", "1024"]
PERIOD_BINS = ["1", "2..15", "16..255", "256..65535", "65536"]
FORMATS = ["raw", "tap float", "block float"]
KINDS = ["m-sequence", "Gold", "memory"]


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


def flag(bit):
    return lambda header, kinds: bool(header.flags >> bit & 1)


# Records
@CoverPoint("top.record.format", xf=lambda header, kinds: FORMATS[header.fmt] if header.fmt < 3 else "undefined",
            bins=FORMATS)
@CoverPoint("top.record.length", xf=lambda header, kinds: length_bin(header.length), bins=LENGTH_BINS)
@CoverPoint("top.record.codes", xf=lambda header, kinds: header.codes, bins=[1, 2, 3, 4])
@CoverPoint("top.record.periods", xf=lambda header, kinds: period_bin(header.periods), bins=PERIOD_BINS)
@CoverPoint("top.record.mode", xf=lambda header, kinds: header.mode, bins=[0])
@CoverPoint("top.record.sample_gap", xf=flag(1), bins=[True, False])
@CoverPoint("top.record.captures_dropped", xf=flag(3), bins=[True, False])
@CoverPoint("top.record.records_discarded", xf=flag(4), bins=[True, False])
@CoverPoint("top.record.bus_error", xf=flag(5), bins=[True, False])
@CoverPoint("top.record.floor_not_applied", xf=flag(7), bins=[True, False])
@CoverCross("top.record.format_by_codes", items=["top.record.format", "top.record.codes"])
@CoverCross("top.record.format_by_length", items=["top.record.format", "top.record.length"])
def sample_record(header, kinds):
    for kind in kinds:
        sample_code_kind(kind)


@CoverPoint("top.record.code_kind", xf=lambda kind: kind, bins=KINDS)
def sample_code_kind(kind):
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
            bins=["FORMAT", "PERIODS", "CODE_COUNT", "FLOOR_REMOVAL", "CODE_LENGTH"])
def sample_config_change(kind):
    pass


@CoverPoint("top.event.run", xf=lambda kind: kind, bins=["single", "counted", "continuous", "stop", "restart"])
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
