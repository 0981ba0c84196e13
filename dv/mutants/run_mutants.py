#!/usr/bin/env python3
"""Run the mutants of dv/mutants/mutants.tsv, each on its own copy of rtl/.

A mutant is killed only when its test fails by a testbench assertion, a checker or the
testbench's cycle watchdog. A build error, a crash or a wall-clock time-out is reported as
such and does not count as a kill. The test must first pass on the unchanged RTL.
"""

import argparse
import concurrent.futures
import json
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
MUTANT_DIR = ROOT / "dv" / "mutants"
TABLE = MUTANT_DIR / "mutants.tsv"
CI_UNITS = MUTANT_DIR / "ci_units.txt"
BUILD = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
CAUGHT_KINDS = {"assertion", "checker", "watchdog"}

# Rows whose status starts with one of these are not run
SETTLED = ("waived", "equivalent", "dropped")
KNOWN_ISSUE = "known issue"


def read_table(path):
    if not path.exists():
        return []
    lines = [raw for raw in path.read_text().splitlines() if not raw.startswith("#")]
    if not lines or lines[0].split("\t") != COLUMNS:
        raise SystemExit(f"mutants: {path} must start with the header {COLUMNS}")
    rows = []
    for number, raw in enumerate(lines[1:], start=2):
        if not raw.strip():
            continue
        fields = raw.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"mutants: line {number} of the table has {len(fields)} columns")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def ci_units():
    if not CI_UNITS.exists():
        return []
    return [word for raw in CI_UNITS.read_text().splitlines()
            for word in raw.split("#", 1)[0].split()]


def run_test(test, rtl_dir, folder):
    """Run one test entry through the runner; returns its outcomes."""
    folder.mkdir(parents=True, exist_ok=True)
    outcome_file = folder / "outcomes.json"
    command = [
        sys.executable, str(ROOT / "dv" / "run_tests.py"),
        "--test", test, "--build-dir", str(folder / "tests"),
        "--json", str(outcome_file), "-j", "1",
    ]
    if rtl_dir is not None:
        command += ["--rtl-dir", str(rtl_dir)]
    with open(folder / "runner.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT)
    if not outcome_file.exists():
        return None
    return json.loads(outcome_file.read_text())


def apply(row, folder):
    """Copy rtl/ into the folder and put the fault on its line; returns the copy or an error."""
    copy = folder / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy)
    relative = Path(row["file"])
    if relative.parts[0] != "rtl":
        return None, f"{row['file']} is not under rtl/"
    target = copy.joinpath(*relative.parts[1:])
    if not target.is_file():
        return None, f"{row['file']} is gone"
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None, f"{row['file']} no longer holds the line as drawn"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return copy, None


def locate(lines, row):
    """Index of the row's line: the drawn line number if it still reads as drawn, or else the
    line with the same text nearest to it, since edits elsewhere in a file move lines."""
    drawn = int(row["line"]) - 1
    if drawn < len(lines) and lines[drawn].strip() == row["old"]:
        return drawn
    same = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not same:
        return None
    return min(same, key=lambda index: abs(index - drawn))


def moved_rows(rows):
    """Rows whose line has moved, as (row, new line number), and rows whose line is gone."""
    moved, gone = [], []
    for row in rows:
        path = ROOT / row["file"]
        if not path.is_file():
            gone.append(row)
            continue
        index = locate(path.read_text().splitlines(), row)
        if index is None:
            gone.append(row)
        elif index + 1 != int(row["line"]):
            moved.append((row, index + 1))
    return moved, gone


def judge(outcomes):
    """Verdict of one mutant run: killed, survived or not killed (with the reason)."""
    if outcomes is None:
        return "not killed", "the runner wrote no outcomes"
    failures = [o for o in outcomes if o["status"] == "failed"]
    caught = [o for o in failures if o["kind"] in CAUGHT_KINDS]
    if caught:
        first = caught[0]
        return "killed", f"{first['kind']} in {first['testcase']}: {first['message'][:120]}"
    if failures:
        kinds = sorted({o["kind"] for o in failures})
        return "not killed", f"{', '.join(kinds)}: {failures[0]['message'][:120]}"
    if not any(o["status"] == "passed" for o in outcomes):
        return "not killed", "no test case ran"
    return "survived", "every test case passed"


def run_row(row):
    folder = BUILD / row["id"]
    copy, problem = apply(row, folder)
    if problem:
        return row, "not run", problem
    verdict, detail = judge(run_test(row["test"], copy, folder))
    return row, verdict, detail


def follow(rows, path):
    """Bring the table's line numbers up to date with the RTL and name the lines that are gone."""
    moved, gone = moved_rows([row for row in rows if not row["status"].startswith("dropped")])
    numbers = {row["id"]: line for row, line in moved}
    notes = [raw for raw in path.read_text().splitlines() if raw.startswith("#")]
    with open(path, "w") as table:
        table.write("".join(note + "\n" for note in notes))
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            if row["id"] in numbers:
                row["line"] = str(numbers[row["id"]])
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row, line in moved:
        print(f"{row['id']}: {row['file']} line {line}")
    for row in gone:
        print(f"{row['id']}: gone from {row['file']}")
    print(f"{len(moved)} moved, {len(gone)} gone")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ci", action="store_true", help="the units in ci_units.txt only")
    parser.add_argument("--unit", action="append", default=[], help="mutants of this unit")
    parser.add_argument("--id", action="append", default=[], help="this mutant")
    parser.add_argument("-j", "--jobs", type=int, default=1)
    parser.add_argument("--table", default=str(TABLE), help="mutant table to read")
    parser.add_argument("--follow", action="store_true",
                        help="write moved line numbers into the table, list gone lines and stop")
    args = parser.parse_args()

    rows = read_table(Path(args.table))
    if args.follow:
        return follow(rows, Path(args.table))
    units = set(args.unit)
    if args.ci:
        units |= set(ci_units())
        if not units:
            print("mutants: no unit is listed in dv/mutants/ci_units.txt, so none run in CI")
            print("0 killed, 0 survived, 0 not killed")
            return 0
    selected = [row for row in rows
                if (not units or row["unit"] in units) and (not args.id or row["id"] in args.id)]
    settled = [row for row in selected if row["status"].startswith(SETTLED)]
    selected = [row for row in selected if not row["status"].startswith(SETTLED)]
    if not selected:
        print("mutants: no mutant selected")
        return 1

    # The tests must pass on the unchanged RTL first
    def run_baseline(test):
        return test, judge(run_test(test, None, BUILD / "baseline" / test.replace(":", "_")))

    start = time.monotonic()
    baseline = {}
    tests = sorted({row["test"] for row in selected})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, (verdict, detail) in pool.map(run_baseline, tests):
            baseline[test] = verdict == "survived"
            print(f"baseline {test}: {'passes' if baseline[test] else 'FAILS (' + detail + ')'}",
                  flush=True)

    results = []
    runnable = [row for row in selected if baseline[row["test"]]]
    for row in selected:
        if not baseline[row["test"]]:
            results.append((row, "not run", f"{row['test']} fails on the unchanged RTL"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results += list(pool.map(run_row, runnable))

    results.sort(key=lambda item: item[0]["id"])
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "results.tsv", "w") as table:
        table.write("id\tunit\tverdict\tdetail\n")
        for row, verdict, detail in results:
            print(f"{row['id']:<6}{row['unit']:<13}{verdict:<12}{row['test']}  {detail}")
            table.write(f"{row['id']}\t{row['unit']}\t{verdict}\t{detail}\n")
    for row in settled:
        print(f"{row['id']:<6}{row['unit']:<13}{'settled':<12}{row['status']}")

    killed = sum(verdict == "killed" for _, verdict, _ in results)
    survived = sum(verdict == "survived" for _, verdict, _ in results)
    other = len(results) - killed - survived
    # A row marked as a known issue is run and reported, but like a known-issue test it does
    # not fail the run
    known = [row["id"] for row, verdict, _ in results
             if verdict != "killed" and row["status"].startswith(KNOWN_ISSUE)]
    if known:
        print(f"known issues: {', '.join(known)} not killed")
    minutes = (time.monotonic() - start) / 60
    print(f"{killed} killed, {survived} survived, {other} not killed, {minutes:.1f} min")
    return 0 if killed + len(known) == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
