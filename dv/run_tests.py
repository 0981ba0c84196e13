#!/usr/bin/env python3
"""Run the cocotb test suites listed in dv/tests/suites/*.yaml.

Each entry is built and run in its own folder, several at once, under the simulator named by
TBS_SIM_DRIVER (set by tools/tools.mk) or, with --sim verilator, under Verilator.

A suite file holds a list of entries with these keys:
  name        unique over all suites; the build folder is build/tests/<name>
  toplevel    HDL toplevel
  filelists   .f files, passed with -F (paths inside are relative to the list itself)
  sources     more files, compiled ahead of the lists (packages go here)
  module      cocotb test module
  pythonpath  folders added to PYTHONPATH
  timeout_s   wall-clock limit of the run, on top of the simulator's build allowance
  known_issue optional one-line reason: failures are reported apart and do not fail the run
  testcase    optional cocotb test filter (a regular expression)
  parameters  optional toplevel parameters; the test sees them as JSON in TBS_PARAMETERS
  plusargs    optional plusargs, without the leading +
  seed        optional COCOTB_RANDOM_SEED (1 if absent, --seed overrides it)
  long        optional one-line reason why the entry runs only with --long (or by name); without
              --long it is reported as skipped with that reason
Paths are relative to the repository root.

With --port-trace, entries of tbs_top also bind the monitor in dv/top/port_trace.f, which writes
the block's outputs and handshakes to ports.trace in the entry's build folder (see
dv/compare_ports.py).
"""

import argparse
import concurrent.futures
import dataclasses
import functools
import importlib.util
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent
SUITES_DIR = ROOT / "dv" / "tests" / "suites"
DEFAULT_DRIVERS = {
    "default": ("TBS_SIM_DRIVER", ROOT / "tools" / "sim" / "driver.py"),
    "verilator": ("TBS_VERILATOR_DRIVER", ROOT / "dv" / "sim" / "verilator_driver.py"),
}
DEFAULT_BUILD_DIRS = {"default": "tests", "verilator": "verilator"}

REQUIRED_KEYS = {"name", "toplevel", "filelists", "sources", "module", "pythonpath", "timeout_s"}
OPTIONAL_KEYS = {"known_issue", "testcase", "plusargs", "parameters", "seed", "long"}
DEFAULT_SEED = 1
PORT_TRACE_TOP = "tbs_top"
PORT_TRACE_LIST = Path("dv") / "top" / "port_trace.f"
PORT_TRACE_FILE = "ports.trace"

# Failure kinds. Only the first three are a failure that the testbench or a checker caught.
CAUGHT_KINDS = ("assertion", "checker", "watchdog")
COCOTB_STARTED = re.compile(r"Initialized cocotb")
COCOTB_RUNNING = re.compile(r"running (\S+) \(\d+/\d+\)")
COCOTB_FINISHED = re.compile(r"(\S+) (passed|failed|skipped)")
COCOTB_WATCHDOG = ("SimTimeoutError",)

print_lock = threading.Lock()


@dataclasses.dataclass
class Job:
    name: str
    suite: str
    workdir: Path
    toplevel: str
    module: str
    filelists: list
    sources: list
    pythonpath: list
    parameters: dict
    plusargs: list
    testcase: str
    seed: int
    timeout_s: float
    known_issue: str
    coverage: bool
    port_trace: bool


@dataclasses.dataclass
class Outcome:
    entry: str
    suite: str
    testcase: str
    status: str  # passed, failed or skipped
    kind: str = ""  # for a failure: assertion, checker, watchdog, error, crash, timeout or build
    message: str = ""
    known_issue: str = ""
    seconds: float = 0.0


def load_driver(sim):
    variable, default = DEFAULT_DRIVERS[sim]
    path = Path(os.environ.get(variable, default))
    if not path.is_absolute():
        path = ROOT / path
    if not path.is_file():
        raise SystemExit(f"run_tests: simulator hook {path} not found")
    spec = importlib.util.spec_from_file_location(f"tbs_driver_{sim}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def load_suites(folder=SUITES_DIR):
    """Suite name -> list of entries, or an error string for a file that cannot be used."""
    suites = {}
    for path in sorted(folder.glob("*.yaml")):
        try:
            entries = yaml.safe_load(path.read_text()) or []
        except yaml.YAMLError as error:
            suites[path.stem] = f"{path.name} is not valid YAML: {error}"
            continue
        if not isinstance(entries, list):
            suites[path.stem] = f"{path.name} must hold a list of entries"
            continue
        problems = []
        for index, entry in enumerate(entries):
            if not isinstance(entry, dict):
                problems.append(f"entry {index} is not a mapping")
                continue
            missing = REQUIRED_KEYS - entry.keys()
            unknown = entry.keys() - REQUIRED_KEYS - OPTIONAL_KEYS
            if missing:
                problems.append(f"entry {entry.get('name', index)} lacks {sorted(missing)}")
            if unknown:
                problems.append(f"entry {entry.get('name', index)} has unknown keys {sorted(unknown)}")
        suites[path.stem] = f"{path.name}: " + "; ".join(problems) if problems else entries
    return suites


def repo_path(text, rtl_dir):
    """A path from a suite file, relative to the repository root. With --rtl-dir, files
    under rtl/ are taken from that copy instead."""
    relative = Path(os.path.expandvars(text))
    if rtl_dir is not None and relative.parts and relative.parts[0] == "rtl":
        return rtl_dir.joinpath(*relative.parts[1:])
    return ROOT / relative


def make_job(suite, entry, args, build_root, testcase_override):
    rtl_dir = Path(args.rtl_dir).resolve() if args.rtl_dir else None
    testcase = testcase_override or args.testcase or entry.get("testcase", "")
    workdir = build_root / entry["name"]
    filelists = [repo_path(item, rtl_dir) for item in entry["filelists"] or []]
    plusargs = [str(item) for item in entry.get("plusargs") or []]
    # The trace's list comes last because its monitor imports the block's package
    if args.port_trace:
        filelists.append(ROOT / PORT_TRACE_LIST)
        plusargs.append(f"tbs_port_trace={workdir.resolve() / PORT_TRACE_FILE}")
    return Job(
        name=entry["name"],
        suite=suite,
        workdir=workdir,
        toplevel=entry["toplevel"],
        module=entry["module"],
        filelists=filelists,
        sources=[repo_path(item, rtl_dir) for item in entry["sources"] or []],
        pythonpath=[ROOT / item for item in entry["pythonpath"] or []],
        parameters={str(key): value for key, value in (entry.get("parameters") or {}).items()},
        plusargs=plusargs,
        testcase=testcase,
        seed=args.seed if args.seed is not None else int(entry.get("seed", DEFAULT_SEED)),
        timeout_s=float(entry["timeout_s"]),
        known_issue=str(entry.get("known_issue") or ""),
        coverage=args.coverage,
        port_trace=args.port_trace,
    )


def run_step(argv, environment, cwd, log, deadline):
    """Run one command into the log; returns its exit code, or None past the deadline."""
    remaining = deadline - time.monotonic()
    if remaining <= 0:
        return None
    log.write(f"$ {' '.join(argv)}\n")
    log.flush()
    try:
        process = subprocess.Popen(
            argv, cwd=cwd, env=environment, stdout=log, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True,
        )
    except OSError as error:
        log.write(f"run_tests: cannot start {argv[0]}: {error}\n")
        return 127
    try:
        return process.wait(timeout=remaining)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


@functools.lru_cache(maxsize=None)
def cocotb_config(option):
    return subprocess.run(
        ["cocotb-config", option], check=True, capture_output=True, text=True
    ).stdout.strip()


def cocotb_environment(job):
    environment = dict(os.environ)
    libpython = cocotb_config("--libpython")
    entry_point = cocotb_config("--pygpi-entry-point")
    environment.update({
        "COCOTB_TEST_MODULES": job.module,
        "COCOTB_TOPLEVEL": job.toplevel,
        "COCOTB_RESULTS_FILE": str(job.workdir / "results.xml"),
        "COCOTB_RANDOM_SEED": str(job.seed),
        "COCOTB_ANSI_OUTPUT": "0",
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": f"{libpython};{entry_point}",
        "PYTHONPATH": os.pathsep.join(
            [str(path) for path in job.pythonpath] + [environment.get("PYTHONPATH", "")]
        ).rstrip(os.pathsep),
        "TBS_PARAMETERS": json.dumps(job.parameters),
        "TBS_REPO_ROOT": str(ROOT),
    })
    if job.testcase:
        environment["COCOTB_TEST_FILTER"] = job.testcase
    else:
        environment.pop("COCOTB_TEST_FILTER", None)
    return environment


def checker_failures(log_text, pattern):
    """Simulator failure lines per cocotb test, keyed by test name ('' before any test)."""
    failures = {}
    current = ""
    for line in log_text.splitlines():
        running = COCOTB_RUNNING.search(line)
        if running:
            current = running.group(1)
            continue
        if pattern.search(line):
            failures.setdefault(current, []).append(line.strip())
    return failures


def parse_results(path):
    """Test cases of a cocotb results file as (name, status, type, message)."""
    tree = ElementTree.parse(path)
    cases = []
    for case in tree.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            cases.append((name, "failed", failure.get("type", ""), failure.get("message", "")))
        elif case.find("skipped") is not None:
            cases.append((name, "skipped", "", ""))
        else:
            cases.append((name, "passed", "", ""))
    return cases


EXCUSABLE_KINDS = ("assertion", "watchdog", "checker")


def failure_kind(error_type):
    # The top-level testbench raises its own AssertionError subclass on a failed check
    if error_type in ("AssertionError", "TestFailure") or error_type.endswith("AssertionError"):
        return "assertion"
    if error_type in COCOTB_WATCHDOG:
        return "watchdog"
    if error_type == "SimFailure":
        return "crash"
    return "error"


def run_job(job, driver):
    start = time.monotonic()
    outcomes = []

    # A known issue excuses only the failure of a test that ran, never a build, a time-out or a
    # missing result, which would otherwise pass for the reason the entry gives
    def failed(testcase, kind, message):
        excused = job.known_issue if kind in EXCUSABLE_KINDS else ""
        return Outcome(job.name, job.suite, testcase, "failed", kind, message, excused,
                       time.monotonic() - start)

    if job.workdir.exists():
        shutil.rmtree(job.workdir)
    job.workdir.mkdir(parents=True)
    problem = driver.available()
    if problem:
        return [failed("(build)", "build", problem)]
    if job.port_trace and job.toplevel != PORT_TRACE_TOP:
        return [failed("(build)", "build", f"the port trace binds into {PORT_TRACE_TOP}, not {job.toplevel}")]
    for path in job.filelists + job.sources:
        if not path.is_file():
            return [failed("(build)", "build", f"{path.relative_to(ROOT) if path.is_relative_to(ROOT) else path} is missing")]

    environment = cocotb_environment(job)
    deadline = start + job.timeout_s + driver.BUILD_ALLOWANCE_S
    log_path = job.workdir / "run.log"
    exit_code = 0
    with open(log_path, "w") as log:
        for label, argv, extra in driver.steps(job):
            exit_code = run_step(argv, {**environment, **extra}, job.workdir, log, deadline)
            if exit_code is None:
                return [failed(f"({label})", "timeout",
                               f"wall-clock time-out after {time.monotonic() - start:.0f} s")]
            if exit_code != 0 and label != "simulate":
                return [failed(f"({label})", "build", f"{label} exited with {exit_code}, see {log_path}")]
    log_text = log_path.read_text(errors="replace")
    if not COCOTB_STARTED.search(log_text):
        return [failed("(build)", "build", f"cocotb never started, see {log_path}")]

    results = job.workdir / "results.xml"
    try:
        cases = parse_results(results)
    except (OSError, ElementTree.ParseError) as error:
        return [failed("(results)", "crash", f"no usable results file: {error}")]
    if not cases:
        return [failed("(results)", "crash", "the results file holds no test case")]

    checker_lines = checker_failures(log_text, driver.CHECKER_FAILURE)
    for startup_line in checker_lines.pop("", []):
        outcomes.append(failed("(startup)", "checker", startup_line))
    for name, status, error_type, message in cases:
        lines = checker_lines.pop(name, [])
        if lines:
            outcomes.append(failed(name, "checker", f"{lines[0]} ({len(lines)} in all)"))
        elif status == "failed":
            outcomes.append(failed(name, failure_kind(error_type), message.splitlines()[0] if message else error_type))
        else:
            outcomes.append(Outcome(job.name, job.suite, name, status, known_issue=job.known_issue,
                                    seconds=time.monotonic() - start))
    for name, lines in checker_lines.items():
        outcomes.append(failed(name, "checker", lines[0]))
    if exit_code != 0 and not any(outcome.status == "failed" for outcome in outcomes):
        outcomes.append(failed("(simulator)", "crash", f"the simulator exited with {exit_code}"))
    return outcomes


def report(outcome):
    label = {"passed": "PASS", "skipped": "SKIP"}.get(outcome.status, "FAIL")
    if outcome.status == "failed" and outcome.known_issue:
        label = "KNOWN"
    line = f"{label:<6}{outcome.entry}::{outcome.testcase}"
    if outcome.status == "failed":
        line += f"  [{outcome.kind}] {outcome.message}"
        if outcome.known_issue:
            line += f"  (known issue: {outcome.known_issue})"
    elif outcome.status == "skipped" and outcome.message:
        line += f"  ({outcome.message})"
    with print_lock:
        print(line, flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--suite", action="append", default=[], help="run this suite (repeatable)")
    parser.add_argument("--test", action="append", default=[],
                        help="run this entry, or ENTRY::FILTER for some of its cocotb tests (repeatable)")
    parser.add_argument("--testcase", default="", help="cocotb test filter (a regular expression)")
    parser.add_argument("--sim", choices=sorted(DEFAULT_DRIVERS), default="default")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--coverage", action="store_true", help="collect coverage (Verilator)")
    parser.add_argument("--rtl-dir", help="take files under rtl/ from this copy")
    parser.add_argument("--build-dir", help="folder for the entries' build folders")
    parser.add_argument("--suites-dir", help="take the suite files from this folder")
    parser.add_argument("--json", help="also write the outcomes to this file")
    parser.add_argument("--list", action="store_true", help="list the entries and stop")
    parser.add_argument("--long", action="store_true", help="also run the entries marked long")
    parser.add_argument("--seed", type=int, help="seed of every entry, in place of its own")
    parser.add_argument("--port-trace", action="store_true",
                        help=f"write the outputs and handshakes of {PORT_TRACE_TOP} to {PORT_TRACE_FILE}")
    args = parser.parse_args()
    if args.coverage and args.sim != "verilator":
        parser.error("--coverage needs --sim verilator")

    suites = load_suites(Path(args.suites_dir).resolve() if args.suites_dir else SUITES_DIR)
    unknown = [name for name in args.suite if name not in suites]
    if unknown:
        parser.error(f"unknown suite {', '.join(unknown)}; suites: {', '.join(suites)}")

    wanted = {}
    for text in args.test:
        entry_name, _, case_filter = text.partition("::")
        wanted[entry_name] = case_filter

    build_root = Path(args.build_dir).resolve() if args.build_dir else ROOT / "build" / DEFAULT_BUILD_DIRS[args.sim]
    outcomes = []
    jobs = []
    names = set()
    for suite, entries in suites.items():
        if args.suite and suite not in args.suite:
            continue
        if isinstance(entries, str):
            outcomes.append(Outcome("(suite)", suite, suite, "failed", "build", entries))
            continue
        selected = [entry for entry in entries if not wanted or entry["name"] in wanted]
        if not selected and not wanted:
            outcomes.append(Outcome("(suite)", suite, suite, "failed", "crash", "the suite holds no entry"))
        for entry in selected:
            if entry.get("long") and not args.long and entry["name"] not in wanted:
                outcomes.append(Outcome(entry["name"], suite, "(entry)", "skipped", "long",
                                        f"runs with --long only: {entry['long']}"))
                continue
            if entry["name"] in names:
                outcomes.append(Outcome(entry["name"], suite, "(suite)", "failed", "build",
                                        "entry name used twice"))
                continue
            names.add(entry["name"])
            jobs.append(make_job(suite, entry, args, build_root, wanted.get(entry["name"], "")))
    missing_tests = set(wanted) - names
    if missing_tests:
        parser.error(f"no entry named {', '.join(sorted(missing_tests))}")
    if args.list:
        for job in jobs:
            print(f"{job.suite:<14}{job.name:<44} {job.toplevel}")
        return 0
    if not jobs and not outcomes:
        parser.error("nothing selected")

    for outcome in outcomes:
        report(outcome)
    driver = load_driver(args.sim)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_job, job, driver): job for job in jobs}
        for future in concurrent.futures.as_completed(futures):
            job = futures[future]
            try:
                job_outcomes = future.result()
            except Exception as error:  # a fault of the runner itself must still count
                job_outcomes = [Outcome(job.name, job.suite, "(runner)", "failed", "crash",
                                        f"{type(error).__name__}: {error}", job.known_issue)]
            for outcome in job_outcomes:
                report(outcome)
            outcomes.extend(job_outcomes)

    # Suites that ran no test case at all
    for suite in sorted({job.suite for job in jobs}):
        mine = [o for o in outcomes if o.suite == suite]
        ran = [o for o in mine if o.status in ("passed", "failed") and not o.testcase.startswith("(")]
        counted = [o for o in mine if o.status == "failed" and not o.known_issue]
        if not ran and not counted:
            outcome = Outcome("(suite)", suite, suite, "failed", "crash", "no test case ran")
            report(outcome)
            outcomes.append(outcome)

    if args.json:
        Path(args.json).write_text(json.dumps([dataclasses.asdict(o) for o in outcomes], indent=1))

    passed = sum(o.status == "passed" for o in outcomes)
    skipped = sum(o.status == "skipped" for o in outcomes)
    failed = sum(o.status == "failed" and not o.known_issue for o in outcomes)
    known = sum(o.status == "failed" and bool(o.known_issue) for o in outcomes)
    if known:
        print(f"known issues: {known} failed")
    closing = f"{passed} passed, {failed} failed"
    if skipped:
        closing += f", {skipped} skipped"
    print(closing)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
