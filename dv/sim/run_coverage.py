#!/usr/bin/env python3
"""make coverage: the test entries under Verilator with coverage, then the report.

usage: run_coverage.py [-j JOBS] BUILD_DIR OUT_DIR
"""

import argparse
import subprocess
import sys
import time
from pathlib import Path

import coverage_report

ROOT = Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("build", type=Path)
    parser.add_argument("out", type=Path)
    parser.add_argument("-j", "--jobs", type=int, default=3)
    args = parser.parse_args()
    start = time.monotonic()

    # The entries of make test, less those left out with a reason
    exclusions, problems = coverage_report.read_exclusions(coverage_report.DEFAULT_EXCLUSIONS)
    if problems:
        print("\n".join(f"coverage: {problem}" for problem in problems))
        return 1
    left_out = {exclusion.target[0]: exclusion.reason for exclusion in exclusions if exclusion.kind == "entry"}
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests
    names = []
    for suite, entries in run_tests.load_suites().items():
        if isinstance(entries, str):
            print(f"coverage: suite {suite}: {entries}")
            return 1
        names += [entry["name"] for entry in entries if not entry.get("long") and entry["name"] not in left_out]
    known = {entry["name"] for entries in run_tests.load_suites().values() for entry in entries}
    for name in sorted(set(left_out) - known):
        print(f"coverage: the exclusion file leaves out {name}, which no suite holds")
        return 1

    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--sim", "verilator", "--coverage",
               "-j", str(args.jobs), "--build-dir", str(args.build)]
    for name in names:
        command += ["--test", name]
    tests = subprocess.run(command).returncode
    report = subprocess.run([sys.executable, str(Path(__file__).parent / "coverage_report.py"),
                             str(args.build), str(args.out)]).returncode

    for name, reason in sorted(left_out.items()):
        print(f"coverage: {name} left out: {reason}")
    print(f"coverage: {len(names)} entries in {time.monotonic() - start:.0f} s on {args.jobs} jobs")
    if tests:
        print("coverage: a test failed under Verilator")
    return 1 if tests or report else 0


if __name__ == "__main__":
    sys.exit(main())
