#!/usr/bin/env python3
"""Run top-level entries on two RTL trees and compare tbs_top's ports cycle by cycle."""

import argparse
import concurrent.futures
import dataclasses
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

import yaml

import run_tests

ROOT = run_tests.ROOT
DEFAULT_ENTRIES = ROOT / "dv" / "tests" / "port_compare.yaml"

# Payload outputs and the valid that qualifies each of them. AXI leaves a payload free while its
# valid is low, so we compare it only while valid is high, unless --raw is given.
QUALIFIERS = {
    "s_axil_bresp": "s_axil_bvalid",
    "s_axil_rdata": "s_axil_rvalid",
    "s_axil_rresp": "s_axil_rvalid",
    **{f"m_axi_aw{field}": "m_axi_awvalid"
       for field in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")},
    "m_axi_wdata": "m_axi_wvalid",
    "m_axi_wstrb": "m_axi_wvalid",
    "m_axi_wlast": "m_axi_wvalid",
}
DONT_CARE = "-"


class TraceError(Exception):
    pass


@dataclasses.dataclass
class Trace:
    names: list
    outputs: list  # (cycle, values), one per change of the compared view
    events: list  # (cycle, text) of handshakes and resets, in order
    end: int
    raw_changes: list  # (cycle, values), one per change of any bit


def read_trace(path):
    """Parse a port trace; raises TraceError for anything short of a complete one."""
    if not path.is_file():
        raise TraceError(f"no trace at {path}")
    lines = path.read_text().splitlines()
    if not lines:
        raise TraceError(f"{path} is empty")
    head = lines[0].split()
    if head[:1] != ["ports"] or len(head) < 2:
        raise TraceError(f"{path} does not start with its port names")
    names = head[1:]
    raw_changes, events, end, last_cycle = [], [], None, -1
    for number, line in enumerate(lines[1:], start=2):
        words = line.split()
        try:
            cycle = int(words[0])
            kind = words[1]
        except (IndexError, ValueError):
            raise TraceError(f"{path}:{number}: cannot parse {line!r}") from None
        if end is not None:
            raise TraceError(f"{path}:{number}: line after the end line")
        if cycle < last_cycle:
            raise TraceError(f"{path}:{number}: cycle {cycle} goes back")
        last_cycle = cycle
        if kind == "o" and len(words) == 2 + len(names):
            raw_changes.append((cycle, tuple(words[2:])))
        elif kind in ("h", "r") and len(words) == 3:
            events.append((cycle, f"{'handshake' if kind == 'h' else 'rst_n ='} {words[2]}"))
        elif kind == "end" and len(words) == 2:
            end = cycle
        else:
            raise TraceError(f"{path}:{number}: cannot parse {line!r}")
    if end is None:
        raise TraceError(f"{path} has no end line, so the simulation did not finish")
    if not raw_changes:
        raise TraceError(f"{path} holds no output values")
    return Trace(names, [], events, end, raw_changes)


def qualify(trace, raw):
    """The compared view of each change, with consecutive equal views merged."""
    index = {name: position for position, name in enumerate(trace.names)}
    missing = [name for name in list(QUALIFIERS) + list(QUALIFIERS.values()) if name not in index]
    if missing and not raw:
        raise TraceError(f"the trace lacks {', '.join(sorted(set(missing)))}")
    view = []
    for cycle, values in trace.raw_changes:
        if not raw:
            values = tuple(
                DONT_CARE if name in QUALIFIERS and values[index[QUALIFIERS[name]]] == "0" else value
                for name, value in zip(trace.names, values)
            )
        if not view or view[-1][1] != values:
            view.append((cycle, values))
    trace.outputs = view


def value_at(changes, cycle):
    values = ("none",) * len(changes[0][1])
    for change_cycle, change_values in changes:
        if change_cycle > cycle:
            break
        values = change_values
    return values


def first_output_difference(old, new):
    """(cycle, [(port, old, new)]) of the first cycle where the compared views differ, or None."""
    for (old_cycle, old_values), (new_cycle, new_values) in zip(old.outputs, new.outputs):
        if (old_cycle, old_values) != (new_cycle, new_values):
            cycle = min(old_cycle, new_cycle)
            break
    else:
        if len(old.outputs) == len(new.outputs):
            return None
        longer = old.outputs if len(old.outputs) > len(new.outputs) else new.outputs
        cycle = longer[min(len(old.outputs), len(new.outputs))][0]
    old_values = value_at(old.outputs, cycle)
    new_values = value_at(new.outputs, cycle)
    ports = [(name, a, b) for name, a, b in zip(old.names, old_values, new_values) if a != b]
    return cycle, ports


def first_event_difference(old, new):
    for old_event, new_event in zip(old.events, new.events):
        if old_event != new_event:
            return old_event, new_event
    if len(old.events) != len(new.events):
        shorter = min(len(old.events), len(new.events))
        return (old.events[shorter] if len(old.events) > shorter else None,
                new.events[shorter] if len(new.events) > shorter else None)
    return None


def describe_event(event):
    return "nothing more" if event is None else f"cycle {event[0]} {event[1]}"


def shown_value(value):
    return "(not valid)" if value == DONT_CARE else value


def compare(old, new, raw):
    """Verdict and text for two parsed traces."""
    if old.names != new.names:
        return False, f"the traces name different ports: {old.names} and {new.names}"
    difference = first_output_difference(old, new)
    if difference is not None:
        cycle, ports = difference
        shown = [(name, shown_value(a), shown_value(b)) for name, a, b in ports]
        port, old_value, new_value = shown[0]
        text = f"cycle {cycle}: {port} old {old_value} new {new_value}"
        if len(shown) > 1:
            text += " (also " + ", ".join(f"{name} {a} -> {b}" for name, a, b in shown[1:]) + ")"
        return False, text
    event = first_event_difference(old, new)
    if event is not None:
        return False, f"outputs agree, but old has {describe_event(event[0])} where new has {describe_event(event[1])}"
    if old.end != new.end:
        return False, f"outputs agree, but the old run ends at cycle {old.end} and the new one at {new.end}"
    handshakes = sum(text.startswith("handshake") for _, text in old.events)
    text = f"identical, {old.end} cycles, {len(old.outputs)} changes, {handshakes} handshakes"
    if not raw and old.raw_changes != new.raw_changes:
        for (old_cycle, old_values), (new_cycle, new_values) in zip(old.raw_changes, new.raw_changes):
            if (old_cycle, old_values) != (new_cycle, new_values):
                text += f" (payloads differ while not valid from cycle {min(old_cycle, new_cycle)})"
                break
        else:
            text += " (payloads differ while not valid)"
    return True, text


# RTL trees
def tree_from_ref(ref, folder):
    """Extract rtl/ of a git commit into folder; returns (rtl path, commit hash)."""
    commit = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--verify", f"{ref}^{{commit}}"],
                            check=True, capture_output=True, text=True).stdout.strip()
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    archive = subprocess.Popen(["git", "-C", str(ROOT), "archive", commit, "rtl"], stdout=subprocess.PIPE)
    subprocess.run(["tar", "-x", "-C", str(folder)], stdin=archive.stdout, check=True)
    if archive.wait() != 0:
        raise SystemExit(f"compare_ports: git archive of {ref} failed")
    return folder / "rtl", commit


def resolve_tree(label, ref, directory, build_root):
    if ref:
        rtl, commit = tree_from_ref(ref, build_root / f"{label}_tree")
        return rtl, f"{ref} ({commit[:12]})"
    if directory:
        rtl = Path(directory).resolve()
        if not (rtl / "tbs_top.sv").is_file():
            raise SystemExit(f"compare_ports: {rtl} holds no tbs_top.sv")
        return rtl, str(rtl)
    return ROOT / "rtl", "this tree's rtl/"


def load_entries(path, names):
    chosen = names
    if not chosen:
        chosen = yaml.safe_load(Path(path).read_text()) or []
        if not isinstance(chosen, list) or not all(isinstance(name, str) for name in chosen):
            raise SystemExit(f"compare_ports: {path} must hold a list of entry names")
    if not chosen:
        raise SystemExit("compare_ports: no entry to compare")
    suites = run_tests.load_suites()
    entries = {}
    for suite, content in suites.items():
        if isinstance(content, str):
            raise SystemExit(f"compare_ports: {content}")
        for entry in content:
            entries[entry["name"]] = (suite, entry)
    unknown = [name for name in chosen if name not in entries]
    if unknown:
        raise SystemExit(f"compare_ports: no entry named {', '.join(unknown)}")
    wrong = [name for name in chosen if entries[name][1]["toplevel"] != run_tests.PORT_TRACE_TOP]
    if wrong:
        raise SystemExit(f"compare_ports: {', '.join(wrong)} do not run {run_tests.PORT_TRACE_TOP}")
    return [(name, *entries[name]) for name in dict.fromkeys(chosen)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--old", help="git commit or branch whose rtl/ is the old tree")
    parser.add_argument("--old-rtl", help="folder of the old rtl/ tree")
    parser.add_argument("--new", action="append", default=[],
                        help="git commit or branch whose rtl/ is a new tree (repeatable)")
    parser.add_argument("--new-rtl", action="append", default=[], help="folder of a new rtl/ tree (repeatable)")
    parser.add_argument("--entries", default=str(DEFAULT_ENTRIES), help="yaml list of entry names")
    parser.add_argument("--test", action="append", default=[], help="compare this entry only (repeatable)")
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--seed", type=int, help="seed of every entry, in place of its own")
    parser.add_argument("--raw", action="store_true", help="also compare payloads while not valid")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "compare_ports"))
    args = parser.parse_args()
    if args.old and args.old_rtl:
        parser.error("give --old or --old-rtl, not both")

    # Each new tree is compared with the old one, whose entries run once
    build_root = Path(args.build_dir).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    trees = {"old": resolve_tree("old", args.old, args.old_rtl, build_root)}
    new_trees = [(ref, None) for ref in args.new] + [(None, folder) for folder in args.new_rtl]
    if not new_trees:
        new_trees = [(None, None)]
    for number, (ref, folder) in enumerate(new_trees, start=1):
        label = "new" if len(new_trees) == 1 else f"new{number}"
        trees[label] = resolve_tree(label, ref, folder, build_root)
    entries = load_entries(args.entries, args.test)
    for label, (_, name) in trees.items():
        print(f"{label}: {name}")

    # Every tree's runs share one pool, longest time-out first. A fixed hash seed keeps any
    # set iteration in the testbench the same in every run.
    os.environ["PYTHONHASHSEED"] = "0"
    driver = run_tests.load_driver("default")
    jobs = []
    for label, (rtl, _) in trees.items():
        options = argparse.Namespace(rtl_dir=str(rtl), testcase="", seed=args.seed, coverage=False,
                                     port_trace=True)
        for name, suite, entry in entries:
            jobs.append((label, run_tests.make_job(suite, entry, options, build_root / label, "")))
    jobs.sort(key=lambda item: -item[1].timeout_s)

    outcomes = {}
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_tests.run_job, job, driver): (label, job) for label, job in jobs}
        for future in concurrent.futures.as_completed(futures):
            label, job = futures[future]
            try:
                result = future.result()
            except Exception as error:  # a fault of the runner still fails the entry
                result = [run_tests.Outcome(job.name, job.suite, "(runner)", "failed", "crash",
                                            f"{type(error).__name__}: {error}")]
            outcomes[(label, job.name)] = result
            failed = [outcome for outcome in result if outcome.status != "passed"]
            state = "failed" if failed else "passed"
            seconds = max((outcome.seconds for outcome in result), default=0.0)
            print(f"  ran {label:<5}{job.name:<46}{state} in {seconds:.0f} s", flush=True)

    # Runs and traces, checked once per tree
    checked = {}
    for label in trees:
        for name, _, _ in entries:
            result = outcomes[(label, name)]
            problems = []
            bad = [outcome for outcome in result if outcome.status != "passed"]
            if bad or not result:
                first = bad[0] if bad else None
                problems.append(f"the {label} run failed"
                                + (f" ({first.testcase} [{first.kind}] {first.message})" if first else ""))
            trace = None
            try:
                trace = read_trace(build_root / label / name / run_tests.PORT_TRACE_FILE)
                qualify(trace, args.raw)
            except TraceError as error:
                problems.append(f"the {label} trace is unusable: {error}")
                trace = None
            checked[(label, name)] = (problems, trace)

    verdicts = []
    for label in trees:
        if label == "old":
            continue
        print(f"{label} against old:")
        for name, _, entry in entries:
            seed = args.seed if args.seed is not None else int(entry.get("seed", run_tests.DEFAULT_SEED))
            old_problems, old_trace = checked[("old", name)]
            new_problems, new_trace = checked[(label, name)]
            problems = old_problems + new_problems
            same, text = False, ""
            if old_trace is not None and new_trace is not None:
                same, text = compare(old_trace, new_trace, args.raw)
            if problems:
                verdict = "FAILED"
                text = "; ".join(problems) + (f"; traces: {text}" if text else "")
            else:
                verdict = "IDENTICAL" if same else "DIFFERENT"
            verdicts.append(verdict)
            print(f"{verdict:<10}{name} (seed {seed}): {text}", flush=True)

    identical = verdicts.count("IDENTICAL")
    print(f"{identical} identical, {verdicts.count('DIFFERENT')} different, {verdicts.count('FAILED')} failed "
          f"of {len(verdicts)} comparisons in {time.monotonic() - start:.0f} s")
    return 0 if identical == len(verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
