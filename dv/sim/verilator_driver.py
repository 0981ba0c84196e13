"""Verilator hook for dv/run_tests.py (--sim verilator), with line and branch coverage.

The build runs in two steps (verilate, then compile the model with cocotb's main), and the
model then runs in the entry's folder. With coverage on, the run writes coverage.dat there.
"""

import os
import re
import shutil
import subprocess

NAME = "verilator"

# C++ compilation of a large model takes far longer than the simulation itself
BUILD_ALLOWANCE_S = 900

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
    object_dir = job.workdir / "obj"
    library_dir = _cocotb_config("--lib-dir")
    main = os.path.join(_cocotb_config("--share"), "lib", "verilator", "verilator.cpp")
    verilate = [
        "verilator", "-cc", "--exe",
        "-Mdir", str(object_dir),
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

    compile_model = ["make", "-C", str(object_dir), "-f", "Vtop.mk", "OPT_FAST=-O1", "OPT_SLOW=-O1"]

    run = [
        str(object_dir / "Vtop"),
        f"+verilator+seed+{job.seed}",
        "+verilator+rand+reset+2",
        "+verilator+error+limit+1000",
    ]
    if job.coverage:
        run.append(f"+verilator+coverage+file+{job.workdir / 'coverage.dat'}")
    run += [f"+{plusarg}" for plusarg in job.plusargs]
    return [("verilate", verilate, {}), ("compile", compile_model, {}), ("simulate", run, {})]
