#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the top-level cover points, checked against their targets.

usage: coverage_report.py BUILD_DIR OUT_DIR [--exclusions FILE] [--target PERCENT]
"""

import argparse
import collections
import dataclasses
import json
import os
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DEFAULT_EXCLUSIONS = ROOT / "dv" / "sim" / "coverage_exclusions.txt"
TOP_COVERAGE_FILE = "top_coverage.xml"

# Checkers and the macro's simulation model are testbench code, not design
LEFT_OUT = ("rtl/checkers/", "rtl/macros/")
TOP_UNIT = "tbs_top"


@dataclasses.dataclass
class Point:
    file: str
    line: int
    kind: str  # line or branch
    comment: str  # the statement: block, if, else, case, cond_then and so on
    span: tuple  # source lines the point stands for
    hits: int = 0


@dataclasses.dataclass
class Exclusion:
    kind: str  # line, unit, bin or entry
    target: tuple
    reason: str
    number: int
    used: int = 0


# Coverage data
def split_key(key):
    """Fields of one Verilator coverage key, each \\001 name \\002 value."""
    fields = {}
    for part in key.split("\001"):
        name, separator, value = part.partition("\002")
        if separator:
            fields[name] = value
    return fields


def span_lines(text):
    """Source lines of a point's span, written as items like 20 or 20-22 joined by commas."""
    lines = []
    for item in filter(None, text.split(",")):
        low, _, high = item.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return tuple(lines)


def read_points(paths):
    """Points of every coverage.dat, merged by source position over tests and instances."""
    points = {}
    for path in paths:
        with open(path, errors="replace") as data:
            header = data.readline()
            if not header.startswith("# SystemC::Coverage"):
                raise SystemExit(f"coverage: {path} is not a Verilator coverage file")
            for raw in data:
                if not raw.startswith("C '"):
                    continue
                key, _, count = raw[3:].rstrip("\n").rpartition("' ")
                fields = split_key(key)
                if fields.get("t") not in ("line", "branch"):
                    continue
                name = os.path.relpath(os.path.realpath(fields["f"]), ROOT)
                line = int(fields["l"])
                identity = (name, line, fields.get("n", ""), fields["t"], fields.get("o", ""))
                point = points.get(identity)
                if point is None:
                    point = points[identity] = Point(name, line, fields["t"], fields.get("o", ""),
                                                     span_lines(fields.get("S", "")))
                point.hits += int(count)
    return list(points.values())


def unit_of_files():
    """rtl file -> unit, from the unit file lists."""
    units = {}
    for listing in sorted((ROOT / "rtl" / "units").glob("*.f")):
        unit = "wrappers" if listing.stem == "common" else f"tbs_{listing.stem}"
        for raw in listing.read_text().splitlines():
            entry = raw.split("//")[0].strip()
            if entry.endswith(".sv"):
                units[os.path.relpath(os.path.realpath(listing.parent / entry), ROOT)] = unit
    return units


def missing_files(build):
    """Entries that ran but left no coverage file, or no cover points from a top-level test."""
    problems = []
    for spec in sorted(build.glob("*/build.json")):
        entry = spec.parent
        if not (entry / "coverage.dat").is_file():
            problems.append(f"entry {entry.name} wrote no coverage.dat")
        verilate = json.loads(spec.read_text())["verilate"]
        toplevel = verilate[verilate.index("--top-module") + 1]
        if toplevel == TOP_UNIT and not (entry / TOP_COVERAGE_FILE).is_file():
            problems.append(f"entry {entry.name} wrote no {TOP_COVERAGE_FILE}")
    return problems


# Exclusions
def normalize(text):
    return " ".join(text.split())


def read_exclusions(path):
    """Entries of the exclusion file; a malformed entry is an error, not a silent skip."""
    entries, problems = [], []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        kind, _, rest = text.partition(" ")
        fields = [field.strip() for field in rest.split(" | ")]
        expected = {"line": 3, "unit": 2, "bin": 3, "entry": 2}.get(kind)
        if expected is None or len(fields) != expected or not all(fields):
            problems.append(f"{path.name}:{number}: expected 'line FILE | TEXT | REASON', "
                            f"'unit UNIT | REASON', 'bin POINT | BIN | REASON' or 'entry NAME | REASON'")
            continue
        entries.append(Exclusion(kind, tuple(fields[:-1]), fields[-1], number))
    return entries, problems


def excluded_lines(exclusions, problems):
    """(file, line number) pairs named by the line exclusions, matched on the line's text."""
    chosen = {}
    for exclusion in exclusions:
        if exclusion.kind != "line":
            continue
        name, text = exclusion.target
        source = ROOT / name
        if not source.is_file():
            problems.append(f"exclusion on line {exclusion.number}: {name} does not exist")
            continue
        for number, line in enumerate(source.read_text().splitlines(), 1):
            if normalize(line) == normalize(text):
                chosen[(name, number)] = exclusion
    return chosen


# Line and branch figures
def figures(points, units, chosen):
    """Per file: hit and total lines, hit and total branches; points left out by an exclusion.

    Verilator counts case items as line points. We count each one as a branch as well.
    """
    files = collections.defaultdict(lambda: {"lines": {}, "branches": []})
    for point in points:
        if not point.file.startswith("rtl/") or point.file.startswith(LEFT_OUT):
            continue
        exclusion = chosen.get((point.file, point.line))
        if exclusion is not None:
            exclusion.used += 1
            continue
        entry = files[point.file]
        if point.kind == "branch" or point.comment == "case":
            entry["branches"].append(point.hits)
        for line in point.span:
            if (point.file, line) in chosen:
                continue
            entry["lines"][line] = max(entry["lines"].get(line, 0), point.hits)
    table = {}
    for name, entry in files.items():
        unit = units.get(name, TOP_UNIT)
        lines = entry["lines"].values()
        table[name] = (unit, sum(hits > 0 for hits in lines), len(lines),
                       sum(hits > 0 for hits in entry["branches"]), len(entry["branches"]))
    return table


def share(hit, total):
    return 100.0 * hit / total if total else 100.0


def unhit_listing(points, chosen):
    """Annotated list of every unhit point outside the exclusions, for the report file."""
    rows = []
    for point in sorted(points, key=lambda p: (p.file, p.line, p.kind)):
        if point.hits or not point.file.startswith("rtl/") or point.file.startswith(LEFT_OUT):
            continue
        if (point.file, point.line) in chosen:
            continue
        text = ""
        source = ROOT / point.file
        if source.is_file():
            lines = source.read_text().splitlines()
            if point.line <= len(lines):
                text = lines[point.line - 1].strip()
        rows.append(f"{point.file}:{point.line}  {point.kind} {point.comment}  {text}")
    return rows


# Cover points
def expected_cover_points():
    """Cover point name -> list of bins, as declared by the top-level testbench."""
    sys.path[:0] = [str(ROOT / "dv" / "top"), str(ROOT / "dv" / "model")]
    import top_coverage
    from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db
    declared = {}
    for name in top_coverage.COVER_POINTS:
        item = coverage_db[name]
        if not isinstance(item, (CoverPoint, CoverCross)):
            raise SystemExit(f"coverage: {name} is not a cover point")
        declared[name] = [str(bin_) for bin_ in item.detailed_coverage]
    return declared


def collected_cover_points(paths):
    """Cover point name -> {bin: hits}, summed over every test's file."""
    hits = collections.defaultdict(lambda: collections.Counter())
    for path in paths:
        root = ElementTree.parse(path).getroot()
        for element in root.iter():
            name = element.get("abs_name")
            if name is None or element.get("bin") is None:
                continue
            point = name.rsplit(".", 1)[0]
            hits[point][element.get("bin")] += int(element.get("hits", "0"))
    return hits


def check_cover_points(build, exclusions, problems, out):
    paths = sorted(build.glob(f"*/{TOP_COVERAGE_FILE}"))
    if not paths:
        problems.append(f"cover points: no {TOP_COVERAGE_FILE} under {build}")
        return []
    declared = expected_cover_points()
    hits = collected_cover_points(paths)
    waived = {exclusion.target: exclusion for exclusion in exclusions if exclusion.kind == "bin"}
    rows = []
    for name, bins in declared.items():
        for bin_ in bins:
            count = hits.get(name, {}).get(bin_, 0)
            exclusion = waived.get((name, bin_))
            if exclusion is not None:
                exclusion.used += 1
                if count:
                    problems.append(f"cover point {name} bin {bin_} is listed as unhit but was hit {count} times")
            elif not count:
                problems.append(f"cover point {name} bin {bin_} is unhit")
            rows.append((name, bin_, count, exclusion.reason if exclusion else ""))
    for name, bin_ in waived:
        if name not in declared or bin_ not in declared[name]:
            problems.append(f"exclusion on line {waived[(name, bin_)].number}: no bin {bin_} in {name}")
    with open(out / "cover_points.txt", "w") as listing:
        listing.write(f"{len(paths)} files merged\n")
        for name, bin_, count, reason in rows:
            listing.write(f"{name:<40} {bin_:<40} {count:>8}  {reason}\n")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("build", type=Path)
    parser.add_argument("out", type=Path)
    parser.add_argument("--exclusions", type=Path, default=DEFAULT_EXCLUSIONS)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    problems = []

    data = sorted(args.build.glob("*/coverage.dat"))
    if not data:
        print(f"coverage: no coverage.dat under {args.build}")
        return 1
    problems += missing_files(args.build)
    if not args.exclusions.is_file():
        print(f"coverage: exclusion file {args.exclusions} is missing")
        return 1
    exclusions, bad_entries = read_exclusions(args.exclusions)
    problems += bad_entries
    chosen = excluded_lines(exclusions, problems)
    points = read_points(data)
    table = figures(points, unit_of_files(), chosen)
    if not table:
        problems.append("no rtl/ file has coverage points")

    # Per file, per unit and the block
    report = [f"{len(data)} coverage files merged", "",
              f"{'file':<44}{'lines':>16}{'branches':>16}"]
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name in sorted(table):
        unit, line_hit, line_all, branch_hit, branch_all = table[name]
        units[unit] = [a + b for a, b in zip(units[unit], table[name][1:])]
        report.append(f"{name:<44}{line_hit:>8}/{line_all:<7}{branch_hit:>8}/{branch_all:<7}")
    totals = [sum(values[index] for values in units.values()) for index in range(4)]

    waived_units = {exclusion.target[0]: exclusion for exclusion in exclusions if exclusion.kind == "unit"}
    report += ["", f"{'unit':<24}{'lines':>22}{'branches':>22}"]
    for unit in sorted(units):
        line_hit, line_all, branch_hit, branch_all = units[unit]
        lines, branches = share(line_hit, line_all), share(branch_hit, branch_all)
        report.append(f"{unit:<24}{lines:>7.1f}% {line_hit:>6}/{line_all:<6}"
                      f"{branches:>7.1f}% {branch_hit:>6}/{branch_all:<6}")
        if min(lines, branches) < args.target:
            exclusion = waived_units.get(unit)
            if exclusion is None:
                problems.append(f"{unit} is under {args.target:.0f}% (lines {lines:.1f}%, branches {branches:.1f}%)")
            else:
                exclusion.used += 1
    for unit, exclusion in waived_units.items():
        if unit not in units:
            problems.append(f"exclusion on line {exclusion.number}: no unit {unit}")
    block_lines, block_branches = share(totals[0], totals[1]), share(totals[2], totals[3])
    report.append(f"{'block':<24}{block_lines:>7.1f}% {totals[0]:>6}/{totals[1]:<6}"
                  f"{block_branches:>7.1f}% {totals[2]:>6}/{totals[3]:<6}")
    for label, value in (("lines", block_lines), ("branches", block_branches)):
        if value < args.target:
            problems.append(f"block {label} {value:.1f}% is under {args.target:.0f}%")

    # README table
    rst = [".. list-table::", "   :header-rows: 1", "   :widths: 30 35 35", "",
           "   * - unit", "     - lines", "     - branches"]
    for unit in sorted(units) + ["block"]:
        line_hit, line_all, branch_hit, branch_all = totals if unit == "block" else units[unit]
        label = "whole block" if unit == "block" else f"``{unit}``"
        rst += [f"   * - {label}",
                f"     - {share(line_hit, line_all):.1f}% ({line_hit:,} of {line_all:,})",
                f"     - {share(branch_hit, branch_all):.1f}% ({branch_hit:,} of {branch_all:,})"]
    (args.out / "units.rst").write_text("\n".join(rst) + "\n")

    for exclusion in exclusions:
        if exclusion.kind == "line" and not exclusion.used:
            problems.append(f"exclusion on line {exclusion.number} ({exclusion.target[0]}: "
                            f"{exclusion.target[1]}) matches no coverage point")
    excluded = sum(exclusion.used for exclusion in exclusions if exclusion.kind == "line")
    report.append(f"{excluded} coverage points excluded by "
                  f"{sum(e.kind == 'line' for e in exclusions)} line exclusions")

    rows = check_cover_points(args.build, exclusions, problems, args.out)
    if rows:
        hit = sum(1 for row in rows if row[2])
        listed = sum(1 for row in rows if row[3])
        report.append(f"cover points: {hit} of {len(rows)} bins hit, {listed} listed as unhit with a reason")

    (args.out / "unhit.txt").write_text("\n".join(unhit_listing(points, chosen)) + "\n")
    print("\n".join(report))
    (args.out / "report.txt").write_text("\n".join(report + [""] + problems) + "\n")
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: lines {block_lines:.1f}%, branches {block_branches:.1f}%, "
          f"{'FAILED' if problems else 'passed'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
