#!/usr/bin/env python3
"""Run every dv/formal/*.sby and fail on any proof that fails, errs or is left undecided.

A task that is known to fail carries a header line "# known issue (TASK): reason" in its .sby
file. Its failure is reported apart with that reason and does not fail the run, but it must
still run to a verdict, and a pass is reported so that the line can be removed.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"
# The elastic buffer's PDR run took 29 minutes on a loaded machine, so the limit is an hour
TIME_LIMIT_S = 3600
KNOWN_ISSUE = re.compile(r"^#\s*known issue \((\w+)\):\s*(.+)$")


def known_issues(job):
    """Tasks of one .sby file that are known to fail, with their reasons."""
    issues = {}
    for line in job.read_text().splitlines():
        match = KNOWN_ISSUE.match(line)
        if match:
            issues[match.group(1)] = match.group(2).strip()
    return issues


def run_proof(job):
    """Run one .sby file; returns its status line and whether it passed."""
    start = time.monotonic()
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
            words = status_file.read_text().split()
            statuses[task.name] = words[0] if words else "EMPTY"
    # A known failing task must still reach FAIL; an error or time-out fails the run
    issues = known_issues(job)
    task_of = {name: name[len("run_"):] if name.startswith("run_") else name for name in statuses}
    known = {name: value for name, value in statuses.items()
             if task_of[name] in issues and value == "FAIL"}
    cleared = [name for name, value in statuses.items() if task_of[name] in issues and value == "PASS"]
    others = {name: value for name, value in statuses.items() if name not in known}
    if returncode is None:
        status = f"TIMEOUT after {TIME_LIMIT_S} s"
    elif not statuses:
        status = f"ERROR (exit {returncode}, no status)"
    elif any(value != "PASS" for value in others.values()):
        status = ", ".join(f"{name} {value}" for name, value in others.items() if value != "PASS")
    elif returncode != 0 and not known:
        status = f"ERROR (exit {returncode})"
    else:
        status = "PASS"
    tasks = f" ({len(statuses)} tasks)" if len(statuses) > 1 else ""
    minutes = (time.monotonic() - start) / 60
    line = f"{status:<8}{job.name}{tasks}  {minutes:.1f} min  ({log.relative_to(ROOT)})"
    for name in known:
        line += f"\nKNOWN   {job.stem} {task_of[name]} FAIL: {issues[task_of[name]]}"
    for name in cleared:
        line += f"\nCLEARED {job.stem} {task_of[name]} passes now: remove its known-issue line"
    return line, status == "PASS", len(known)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-j", "--jobs", type=int, default=3, help="proofs run at once")
    parser.add_argument("proofs", nargs="*", help="these .sby files only (by name, such as tbs_fifo)")
    args = parser.parse_args()

    missing = [tool for tool in ("sby", "yosys") if shutil.which(tool) is None]
    if missing:
        print(f"formal: {' and '.join(missing)} not found, so no proof can run")
        return 1
    jobs = sorted(FORMAL.glob("*.sby"))
    if args.proofs:
        unknown = sorted(set(args.proofs) - {job.stem for job in jobs})
        if unknown:
            print(f"formal: no proof named {', '.join(unknown)}")
            return 1
        jobs = [job for job in jobs if job.stem in args.proofs]
    if not jobs:
        print("formal: no proof in dv/formal")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    failed = 0
    known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for line, passed, known_here in pool.map(run_proof, jobs):
            print(line, flush=True)
            failed += not passed
            known += known_here
    minutes = (time.monotonic() - start) / 60
    print(f"{len(jobs) - failed} proved, {failed} failed or undecided, "
          f"{known} known-issue tasks failed, {minutes:.1f} min")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
