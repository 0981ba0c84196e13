#!/usr/bin/env python3
"""Equivalence of a unit part by part: each kept part, the top over its proven parts, the layout.

usage: prove_parts.py --top T --netlist SYNTH.v --parts "M.." --filelist F --libs "L.." --work DIR
                      [--routed ROUTED.v] [--budget SECONDS] [--run-budget SECONDS] [--threads N]
                      [--only NAME..]
"""

import argparse
import gzip
import json
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Physical-only cells of the layout carry no logic
PHYSICAL_CELLS = [
    "TAPCELL_ASAP7_75t_R", "FILLERxp5_ASAP7_75t_R", "FILLER_ASAP7_75t_R", "DECAPx1_ASAP7_75t_R",
    "DECAPx2_ASAP7_75t_R", "DECAPx4_ASAP7_75t_R", "DECAPx6_ASAP7_75t_R", "DECAPx10_ASAP7_75t_R",
]

EXIT_MEANING = {
    0: "equivalent", 1: "not equivalent", 2: "no answer", 3: "candidate refused",
    4: "job, library or golden refused", 5: "checker could not run",
}


def quoted(names):
    return "[" + ", ".join(f"'{name}'" for name in names) + "]"


def module_spans(text):
    """Start and end offsets of each module of a structural netlist, by name."""
    spans = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\(", text, re.M):
        end = text.index("endmodule", match.end()) + len("endmodule")
        spans[match.group(1)] = (match.start(), end)
    return spans


def without_modules(text, names):
    """The netlist with the modules of the given names taken out, so they read as boxes."""
    spans = module_spans(text)
    for start, end in sorted((spans[name] for name in names), reverse=True):
        text = text[:start] + text[end:]
    return text


def variants(spans, part):
    """Modules of the netlist built from one part, one for each set of its parameters."""
    return [name for name in spans if name == part or name.startswith(part + "__")]


def instances(text, names):
    """Instance name to module name, for instances of the given modules in a module's text."""
    found = {}
    pattern = r"^\s*(" + "|".join(map(re.escape, names)) + r")\s+(\\\S+|\w+)\s*\("
    for match in re.finditer(pattern, text, re.M):
        found[match.group(2).lstrip("\\")] = match.group(1)
    return found


class Job:
    """One run of the checker in a folder of its own, inputs one folder below."""

    def __init__(self, args, name):
        self.args = args
        self.name = name
        self.folder = args.work / name
        self.inputs = self.folder / "in"
        shutil.rmtree(self.folder, ignore_errors=True)
        self.inputs.mkdir(parents=True)
        self.libraries = []
        for library in args.libs:
            target = self.inputs / Path(library).name.removesuffix(".gz")
            source = args.work / "libs" / target.name
            os.link(source, target)
            self.libraries.append(f"in/{target.name}")

    def reference(self, top, parameters=(), boxes=()):
        command = ["gatesyn", "ref", "--top", top, "-o", str(self.inputs / "ref.v"),
                   "--findings", str(self.folder / "findings.txt"), "--boxes-by-parameters",
                   "-F", self.args.filelist]
        for library in self.args.libs:
            command += ["--lib", library]
        for assignment in parameters:
            command += ["-G", assignment]
        for box in boxes:
            command += ["--blackbox", box]
        with open(self.folder / "ref.log", "w") as log:
            if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode:
                raise SystemExit(f"equivalence: the reference of {top} could not be written, "
                                 f"see {self.folder / 'ref.log'}")

        # A box with parameters is named by them, as box__hash, and a comment gives them
        self.box_parameters = {}
        for line in (self.inputs / "ref.v.boxes").read_text().splitlines():
            match = re.match(r"//\s*(\S+):\s*\S+\s*#\((.*)\)\s*$", line)
            if match:
                self.box_parameters[match.group(1)] = [
                    f"{name}={value}" for name, value in re.findall(r"\.(\w+)\(([^()]*)\)", match.group(2))]

    def run(self, lines):
        job = "\n".join(lines + [
            f"liberty_files: {quoted(self.libraries)}",
            f"budget_wall_s: {self.args.budget}",
            f"threads: {self.args.threads}",
            "report_json: 'report.json'",
            "log_file: 'eqcheck.log'",
        ]) + "\n"
        (self.folder / "job.yaml").write_text(job)
        start = time.monotonic()
        with open(self.folder / "run.log", "w") as log:
            status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=self.folder,
                                    stdout=log, stderr=subprocess.STDOUT).returncode
        seconds = time.monotonic() - start
        verdict = ""
        for line in (self.folder / "run.log").read_text(errors="replace").splitlines():
            if "Verdict:" in line:
                verdict = line.split("Verdict:", 1)[1].strip()
        return {"part": self.name, "exit": status, "seconds": round(seconds, 1),
                "result": EXIT_MEANING.get(status, "unknown exit"), "verdict": verdict}


def against_rtl(job, top, module):
    """A netlist against its RTL reference, run from the reset with registers free.

    Registers keep their names in synthesis, so the checker pairs them itself. The claim is
    not made with registers paired, because unread register bits that synthesis drops have no
    partner there. Where the RTL leaves a value open (a read past the end of a flop RAM whose
    depth is not a power of two), any value of the netlist passes there, as in simulation.
    """
    header = (job.inputs / "ref.v").read_text(errors="replace").split(");", 1)[0]
    findings = {line.split(" ", 1)[0] for line in (job.folder / "findings.txt").read_text().splitlines()}
    open_values = bool(findings & {"x", "undriven", "full_case", "parallel_case"})
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{module}'",
        "mode: replace",
        f"golden_x: {'dont_care' if open_values else 'free'}",
        "coarse_cells: true",
        "clock: ['clk']",
    ]
    if re.search(r"\brst_n\b", header):
        lines += ["reset: {rst_n: 0}", "reset_cycles: 2"]
    result = job.run(lines)
    result["claim"] = "from reset" + (", x open" if open_values else "")
    return result


def prove_design(args, netlist_text, module, rtl_top, parameters, found_parameters):
    """One netlist module against the RTL of its part, or of the unit's top, with every other
    kept part as a box on both sides. A box with parameters takes the reference's name there,
    matched by instance, and its parameters are noted for the proof of that variant."""
    spans = module_spans(netlist_text)
    boxes = [part for part in args.parts if part != rtl_top]
    job = Job(args, module)
    job.reference(rtl_top, parameters, boxes)

    start, end = spans[module]
    body = netlist_text[start:end]
    box_modules = [name for part in boxes for name in variants(spans, part)]
    reference_text = (job.inputs / "ref.v").read_text(errors="replace")
    reference_boxes = instances(reference_text, list(job.box_parameters) + boxes)
    for instance, netlist_box in instances(body, box_modules).items() if box_modules else []:
        reference_box = reference_boxes.get(instance)
        if reference_box is None:
            raise SystemExit(f"equivalence: {module} holds {instance}, which its RTL lacks")
        if reference_box != netlist_box:
            found_parameters[netlist_box] = job.box_parameters[reference_box]
            escaped = f"\\{instance} " if not re.fullmatch(r"\w+", instance) else f"{instance} "
            body = body.replace(f"{netlist_box} {escaped}", f"{reference_box} {escaped}")

    # The other modules of the netlist stay, but for the boxes
    others = without_modules(netlist_text, box_modules + [module])
    (job.inputs / "net.v").write_text(others + "\n" + body + "\n")
    return against_rtl(job, rtl_top, module)


def prove_layout(args, netlist_text):
    """The routed netlist against the synthesized one, both in library cells."""
    job = Job(args, "layout")
    (job.inputs / "synth.v").write_text(netlist_text)
    shutil.copy(args.routed, job.inputs / "routed.v")
    result = job.run([
        "input_paths: ['in/synth.v', 'in/routed.v']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        "registers: paired",
        "clock: ['clk']",
        f"ignored_cells: {quoted(PHYSICAL_CELLS)}",
    ])
    result["claim"] = "paired"
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--parts", required=True, type=str.split)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--libs", required=True, type=str.split)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--routed", type=Path)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--run-budget", type=int, default=5400)
    parser.add_argument("--threads", type=int, default=3)
    parser.add_argument("--only", type=str.split, default=[])
    args = parser.parse_args()

    # The checker refuses paths through links, so the folder is taken as it really is
    args.work.mkdir(parents=True, exist_ok=True)
    args.work = args.work.resolve()
    (args.work / "libs").mkdir(exist_ok=True)
    for library in args.libs:
        target = args.work / "libs" / Path(library).name.removesuffix(".gz")
        opener = gzip.open if library.endswith(".gz") else open
        with opener(library, "rb") as source, open(target, "wb") as copy:
            shutil.copyfileobj(source, copy)

    netlist_text = args.netlist.read_text()
    spans = module_spans(netlist_text)
    missing = [part for part in args.parts + [args.top] if not variants(spans, part)]
    if missing:
        print(f"equivalence: no module {', '.join(missing)} in {args.netlist}, which must be "
              "the synthesis of the layout with these parts kept")
        return 1

    # The top first, then each part: a part's variants take the parameters that the reference
    # of the module above gives them, so the list of parts goes from the top down.
    found_parameters = {}
    steps = [(args.top, lambda: prove_design(args, netlist_text, args.top, args.top, [],
                                             found_parameters))]
    for part in args.parts:
        for module in variants(spans, part):
            steps.append((module, lambda module=module, part=part: prove_design(
                args, netlist_text, module, part, found_parameters.get(module, []),
                found_parameters)))
    if args.routed:
        steps.append(("layout", lambda: prove_layout(args, netlist_text)))

    results = []
    start = time.monotonic()
    for name, step in steps:
        if args.only and name not in args.only:
            continue
        left = args.run_budget - (time.monotonic() - start)
        if left < 1:
            results.append({"part": name, "exit": None, "seconds": 0, "claim": "-",
                            "result": "not run, the unit's budget is spent"})
            print(f"equivalence: {args.top} {name}: not run, the unit's budget is spent")
            continue
        args.budget = min(args.budget, int(left))
        result = step()
        results.append(result)
        print(f"equivalence: {args.top} {name}: {result['result']} (exit {result['exit']}, "
              f"{result['seconds']:.0f} s)", flush=True)

    lines = [f"{'part':<36}{'claim':<22}{'exit':>5}{'seconds':>9}  result"]
    lines += [f"{r['part']:<36}{r['claim']:<22}{str(r['exit']):>5}{r['seconds']:>9.0f}  {r['result']}"
              for r in results]
    lines.append(f"total {time.monotonic() - start:.0f} s")
    summary = "\n".join(lines) + "\n"
    (args.work / "summary.txt").write_text(summary)
    (args.work / "summary.json").write_text(json.dumps(results, indent=2) + "\n")
    print(summary, end="")
    if not results or any(r["exit"] != 0 for r in results):
        print(f"equivalence: {args.top} not proven, see {args.work}")
        return 1
    print(f"equivalence: {args.top} proven part by part")
    return 0


if __name__ == "__main__":
    sys.exit(main())
