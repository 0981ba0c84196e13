"""Verilator hook for dv/run_tests.py (--sim verilator), with line and branch coverage.

Entries with the same toplevel, sources and parameters share one model, built once under a
lock in builds/ beside the entries' folders. Each entry then runs the model in its own folder,
where a coverage run writes coverage.dat.
"""

import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

NAME = "verilator"

# C++ compilation of a large model takes far longer than the simulation itself, and an entry
# may wait for another entry's build of its model
BUILD_ALLOWANCE_S = 1800

# Compiler processes of one model build
BUILD_JOBS = os.environ.get("TBS_BUILD_JOBS", "2")

BUILD_SCRIPT = Path(__file__).resolve().parent / "verilator_build.py"

# Lines with which Verilator reports $error, $fatal and failed assertions
CHECKER_FAILURE = re.compile(r"^(\[\d+\] )?%(Error|Fatal): ")


def _cocotb_config(*words):
    return subprocess.run(
        ["cocotb-config", *words], check=True, capture_output=True, text=True
    ).stdout.strip()


def available():
    for program in ("verilator", "cocotb-config", "make", "g++"):
        if shutil.which(program) is None:
            return f"{program} is not on PATH"
    return None


def steps(job):
    library_dir = _cocotb_config("--lib-dir")
    main = os.path.join(_cocotb_config("--share"), "lib", "verilator", "verilator.cpp")
    verilate = [
        "verilator", "-cc", "--exe",
        "--top-module", job.toplevel,
        "--prefix", "Vtop", "-o", "Vtop",
        "--vpi", "--public-flat-rw",
        "--timescale", "1ns/1ps",
        "--timing", "--assert",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-LDFLAGS", f"-Wl,-rpath,{library_dir} -L{library_dir} -lcocotbvpi_verilator",
    ]
    if job.coverage:
        verilate += ["--coverage-line", "--coverage-user"]
    for name, value in job.parameters.items():
        verilate.append(f"-G{name}={value}")
    verilate += [str(source) for source in job.sources]
    for filelist in job.filelists:
        verilate += ["-F", str(filelist)]
    verilate.append(main)

    # One folder per distinct model
    key = hashlib.sha1("\0".join(verilate).encode()).hexdigest()[:12]
    object_dir = job.workdir.parent.resolve() / "builds" / f"{job.toplevel}_{key}"
    verilate[3:3] = ["-Mdir", str(object_dir)]
    # The slow files hold run-once code, one function of several megabytes for tbs_top, which
    # takes gcc minutes to optimize and gains nothing from it
    compile_model = ["make", "-C", str(object_dir), "-f", "Vtop.mk", f"-j{BUILD_JOBS}",
                     "OPT_FAST=-O1", "OPT_SLOW=-O0"]
    spec = job.workdir / "build.json"
    spec.write_text(json.dumps({"object_dir": str(object_dir), "verilate": verilate,
                                "compile": compile_model}, indent=1))

    run = [
        str(object_dir / "Vtop"),
        f"+verilator+seed+{job.seed}",
        "+verilator+rand+reset+2",
        "+verilator+error+limit+1000",
    ]
    if job.coverage:
        run.append(f"+verilator+coverage+file+{job.workdir / 'coverage.dat'}")
    run += [f"+{plusarg}" for plusarg in job.plusargs]
    return [("build", [sys.executable, str(BUILD_SCRIPT), str(spec)], {}), ("simulate", run, {})]
