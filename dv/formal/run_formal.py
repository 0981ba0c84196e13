#!/usr/bin/env python3
"""Run every task of every dv/formal/*.sby and fail on any that fails, errs or is left undecided.

A task that is known to fail carries a header line "# known issue (TASK): reason" in its .sby
file. Its failure is reported apart with that reason and does not fail the run, but it must
still run to a verdict, and a pass is reported so that the line can be removed.

A header line "# time limit: SECONDS s" sets the wall-clock limit of each task of that file, and
"# time limit (TASK): SECONDS s" that of one task. A task that runs past its limit fails.

A passing task counts by its mode: "prove" as proved, "bmc" as bounded to its depth and "cover"
as covered, so the summary never counts a bounded task among the proofs.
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
# Tasks of a file without a time-limit line keep the hour that every proof had
DEFAULT_LIMIT_S = 3600
KNOWN_ISSUE = re.compile(r"^#\s*known issue \((\w+)\):\s*(.+)$")
TIME_LIMIT = re.compile(r"^#\s*time limit(?: \((\w+)\))?:\s*(\d+)\s*s\s*$")
TASK_LINE = re.compile(r"^\s*(\w+)\s*$")
OPTION_LINE = re.compile(r"^(?:([~\w ]+):)?\s*(\w+)\s+(\S+)\s*$")
COUNTED_AS = {"prove": "proved", "bmc": "bounded", "cover": "covered"}


def header(job):
    """Known issues and time limits of one .sby file, by task (None for every task)."""
    issues = {}
    limits = {}
    for line in job.read_text().splitlines():
        match = KNOWN_ISSUE.match(line)
        if match:
            issues[match.group(1)] = match.group(2).strip()
        match = TIME_LIMIT.match(line)
        if match:
            limits[match.group(1)] = int(match.group(2))
    return issues, limits


def tasks_of(job):
    """Task names of the [tasks] section, or [None] for a file without tasks."""
    tasks = []
    section = None
    for line in job.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            section = stripped
            continue
        if section == "[tasks]" and stripped and not stripped.startswith("#"):
            match = TASK_LINE.match(stripped)
            if not match:
                raise ValueError(f"{job.name}: unsupported task line '{stripped}'")
            tasks.append(match.group(1))
    return tasks or [None]


def options_of(job, task):
    """Options of the [options] section that apply to one task (every task for None)."""
    options = {}
    section = None
    for line in job.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            section = stripped
            continue
        if section != "[options]" or not stripped or stripped.startswith("#"):
            continue
        match = OPTION_LINE.match(stripped)
        if not match:
            raise ValueError(f"{job.name}: unsupported option line '{stripped}'")
        names, key, value = match.groups()
        if names is not None:
            names = names.split()
            wanted = [name for name in names if not name.startswith("~")]
            unwanted = [name[1:] for name in names if name.startswith("~")]
            if wanted and task not in wanted:
                continue
            if task in unwanted:
                continue
        options[key] = value
    return options


def kind_of(job, task):
    """How a passing task counts ("proved", "bounded" or "covered") and its depth."""
    options = options_of(job, task)
    mode = options.get("mode")
    if mode not in COUNTED_AS:
        raise ValueError(f"{job.name} {task or ''}: mode '{mode}' is not one the summary counts")
    depth = options.get("depth")
    if mode == "bmc" and depth is None:
        raise ValueError(f"{job.name} {task or ''}: a bmc task must state its depth")
    return COUNTED_AS[mode], depth


def run_task(build, job, task):
    """Run one task of one .sby file; returns its status line, verdict, known-issue flag and
    how it counts."""
    issues, limits = header(job)
    kind = kind_of(job, task)
    limit = limits.get(task, limits.get(None, DEFAULT_LIMIT_S))
    name = f"{job.stem} {task}" if task else job.stem
    folder = build / job.stem
    work = folder / (f"run_{task}" if task else "run")
    log = build / (f"{job.stem}_{task}.log" if task else f"{job.stem}.log")
    # Each task gets its own work folder and status database, since tasks of a file run at once
    command = ["sby", "-f", "-d", str(work), job.name] + ([task] if task else [])

    start = time.monotonic()
    with open(log, "w") as stream:
        process = subprocess.Popen(command, cwd=FORMAL, stdout=stream, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            returncode = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            returncode = None
    seconds = time.monotonic() - start

    status_file = work / "status"
    words = status_file.read_text().split() if status_file.exists() else []
    verdict = words[0] if words else None
    known = task is not None and task in issues
    if returncode is None:
        status = f"TIMEOUT after {limit} s"
    elif verdict is None:
        status = f"ERROR (exit {returncode}, no status)"
    elif verdict == "PASS" and returncode != 0:
        status = f"ERROR (exit {returncode})"
    else:
        status = verdict

    shown = log.relative_to(ROOT) if log.is_relative_to(ROOT) else log
    counted = f"bounded to {kind[1]} cycles" if kind[0] == "bounded" else kind[0]
    if status != "PASS":
        counted = "failed"
    line = f"{status:<8} {name:<36}{seconds:7.0f} s  {counted} (limit {limit} s, {shown})"
    if known and status == "FAIL":
        line = f"KNOWN    {name:<36}{seconds:7.0f} s  FAIL: {issues[task]}"
        return line, True, True, kind
    if known and status == "PASS":
        line += f"\nCLEARED {name} passes now: remove its known-issue line"
    return line, status == "PASS", False, kind


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-j", "--jobs", type=int, default=3, help="tasks run at once")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "formal",
                        help="work folders and logs")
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
    build = args.build_dir.resolve()
    # Clear each file's folder once, before its tasks start
    for job in jobs:
        shutil.rmtree(build / job.stem, ignore_errors=True)
        (build / job.stem).mkdir(parents=True)

    # Every task runs as its own job, so that -j counts solver processes
    work = [(job, task) for job in jobs for task in tasks_of(job)]
    # A mode the summary cannot count stops the run before any solver starts
    try:
        for job, task in work:
            kind_of(job, task)
    except ValueError as error:
        print(f"formal: {error}")
        return 1
    start = time.monotonic()
    failed = 0
    known = 0
    proved = 0
    covered = 0
    bounded = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = pool.map(lambda item: run_task(build, *item), work)
        for line, passed, known_here, (kind, depth) in results:
            print(line, flush=True)
            failed += not passed
            known += known_here
            if passed and not known_here:
                if kind == "proved":
                    proved += 1
                elif kind == "covered":
                    covered += 1
                else:
                    bounded.append(depth)
    minutes = (time.monotonic() - start) / 60
    depths = sorted(set(bounded), key=int)
    if len(depths) > 1:
        bounds = f"{len(bounded)} bounded (to {', '.join(depths)} cycles)"
    else:
        bounds = f"{len(bounded)} bounded" + (f" to {depths[0]} cycles" if depths else "")
    print(f"{proved} proved, {bounds}, {covered} covered, {failed} failed or undecided, "
          f"{known} known-issue tasks failed, {minutes:.1f} min")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
