#!/usr/bin/env python3
"""Area and slack of a synthesis run, from its log.  usage: summary.py SYNTH_DIR TOP"""

import re
import sys
from pathlib import Path


def main():
    folder, top = Path(sys.argv[1]), sys.argv[2]
    log = (folder / "synth.log").read_text(errors="replace")
    found = {
        "area (um^2)": re.search(r"^area ([\d.]+)", log, re.M),
        # A netlist with kept modules lists each module, then the whole design last
        "cells": ([None] + list(re.finditer(r"^\s+(\d+)\s+[\d.]+ cells", log, re.M)))[-1],
        "unplaced WNS (ps)": re.search(r"==== setup\s*\nwns (-?[\d.]+)", log),
        "unplaced TNS (ps)": re.search(r"==== setup\s*\nwns -?[\d.]+\s*\ntns (-?[\d.]+)", log),
    }
    # The netlist is timed without placement, so high-fanout nets are still unbuffered there.
    # The tool's own estimate of the layout (FLOW-040) is given beside it.
    found["layout estimate"] = re.search(r"\[FLOW-040\] (.*)$", log, re.M)
    missing = [name for name, match in found.items() if match is None]
    lines = [f"{name:<20}{match.group(1)}" for name, match in found.items() if match]
    kept = re.findall(r"^module (\S+)\(", (folder / f"{top}.v").read_text(), re.M)
    kept = [name for name in kept if name != top]
    if kept:
        lines.append(f"{'kept modules':<20}{' '.join(kept)}")
    summary = f"synthesis of {top} at the slow corner\n" + "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(summary)
    print(summary, end="")
    if missing:
        print(f"synth: no {', '.join(missing)} in {folder / 'synth.log'}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
