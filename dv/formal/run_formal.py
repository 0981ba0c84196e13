#!/usr/bin/env python3
"""Run every dv/formal/*.sby and fail on any proof that fails, errs or is left undecided."""

import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"
TIME_LIMIT_S = 1800


def main():
    jobs = sorted(FORMAL.glob("*.sby"))
    if not jobs:
        print("formal: no proof in dv/formal")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    failed = 0
    for job in jobs:
        folder = BUILD / job.stem
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        prefix = folder / "run"
        log = BUILD / f"{job.stem}.log"
        with open(log, "w") as stream:
            process = subprocess.Popen(["sby", "-f", "--prefix", str(prefix), job.name], cwd=FORMAL,
                                       stdout=stream, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                returncode = process.wait(timeout=TIME_LIMIT_S)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                returncode = None

        # One work folder per task, or one for a file without tasks
        statuses = {}
        for task in sorted(folder.glob("run*")):
            status_file = task / "status"
            if task.is_dir() and status_file.exists():
                statuses[task.name] = status_file.read_text().split()[0]
        if returncode is None:
            status = f"TIMEOUT after {TIME_LIMIT_S} s"
        elif not statuses:
            status = f"ERROR (exit {returncode}, no status)"
        elif any(value != "PASS" for value in statuses.values()):
            status = ", ".join(f"{name} {value}" for name, value in statuses.items() if value != "PASS")
        elif returncode != 0:
            status = f"ERROR (exit {returncode})"
        else:
            status = "PASS"
        tasks = f" ({len(statuses)} tasks)" if len(statuses) > 1 else ""
        print(f"{status:<8}{job.name}{tasks}  ({log.relative_to(ROOT)})")
        failed += status != "PASS"
    print(f"{len(jobs) - failed} proved, {failed} failed or undecided")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
