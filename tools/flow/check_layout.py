#!/usr/bin/env python3
"""Sign-off checks of one layout from the flow's metrics: every net routed, no router DRC
violation, and no negative setup or hold slack at any corner.

usage: check_layout.py LOG_DIR   (logs/asap7/<design>/base of the flow)
"""

import json
import sys
from pathlib import Path


def load(folder, name):
    path = folder / name
    return json.loads(path.read_text()) if path.exists() else None


def main():
    folder = Path(sys.argv[1])
    problems = []
    route = load(folder, "5_2_route.json")
    final = load(folder, "6_report.json")
    if route is None or final is None:
        print(f"layout: metrics missing in {folder}, the flow did not finish")
        return 1

    drc = route.get("detailedroute__route__drc_errors")
    if drc is None:
        problems.append("no router DRC count")
    elif drc != 0:
        problems.append(f"{drc} router DRC violations")
    for key, value in route.items():
        if "unrouted" in key and value:
            problems.append(f"{key} = {value}")
    if final.get("finish__flow__errors__count", 0):
        problems.append(f"{final['finish__flow__errors__count']} flow errors in the final report")

    slacks = {key: value for key, value in final.items()
              if key.startswith("finish__timing__") and "__ws" in key}
    if not any("setup" in key for key in slacks) or not any("hold" in key for key in slacks):
        problems.append("no setup or hold slack in the final report")
    for key, value in sorted(slacks.items()):
        print(f"layout: {key} = {value}")
        if value is None or value < 0:
            problems.append(f"{key} = {value}")

    for problem in problems:
        print(f"layout: FAIL {problem}")
    if not problems:
        print(f"layout: {folder.parent.name} routed clean with no negative slack")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
