#!/usr/bin/env python3
"""Merge the Verilator coverage of every test entry and report line and branch coverage of rtl/.

usage: coverage_report.py BUILD_DIR OUT_DIR
"""

import collections
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LEFT_OUT = ("rtl/checkers/", "rtl/macros/")


def main():
    build, out = Path(sys.argv[1]), Path(sys.argv[2])
    data = sorted(build.glob("*/coverage.dat"))
    if not data:
        print(f"coverage: no coverage.dat under {build}")
        return 1
    out.mkdir(parents=True, exist_ok=True)
    info = out / "coverage.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info), *map(str, data)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    *map(str, data)], check=True, stdout=subprocess.DEVNULL)

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    for raw in info.read_text().splitlines():
        if raw.startswith("SF:"):
            source = os.path.relpath(os.path.realpath(raw[3:]), ROOT)
        elif raw.startswith("DA:"):
            number, hits = raw[3:].split(",")[:2]
            lines[source][number] = max(lines[source].get(number, 0), int(hits))
        elif raw.startswith("BRDA:"):
            number, block, branch, hits = raw[5:].split(",")
            key = (number, block, branch)
            taken = 0 if hits == "-" else int(hits)
            branches[source][key] = max(branches[source].get(key, 0), taken)

    totals = [0, 0, 0, 0]
    print(f"{'file':<44}{'lines':>14}{'branches':>14}")
    for name in sorted(set(lines) | set(branches)):
        if not name.startswith("rtl/") or name.startswith(LEFT_OUT):
            continue
        line_hit = sum(hits > 0 for hits in lines[name].values())
        line_all = len(lines[name])
        branch_hit = sum(hits > 0 for hits in branches[name].values())
        branch_all = len(branches[name])
        totals = [a + b for a, b in zip(totals, [line_hit, line_all, branch_hit, branch_all])]
        print(f"{name:<44}{line_hit:>7}/{line_all:<6}{branch_hit:>7}/{branch_all:<6}")

    def share(hit, found):
        return f"{100.0 * hit / found:.1f}%" if found else "n/a"

    print(f"lines {share(totals[0], totals[1])} ({totals[0]}/{totals[1]}), "
          f"branches {share(totals[2], totals[3])} ({totals[2]}/{totals[3]})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
