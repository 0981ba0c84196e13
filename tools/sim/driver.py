"""Simulator hook for dv/run_tests.py: cocotb on Poppy.

The runner imports this file through TBS_SIM_DRIVER and asks it for the commands of one test
entry. Poppy compiles and runs in one call, so an entry is a single step.
"""

import os
import re
import shutil
import subprocess

NAME = "poppy"

# Extra wall time for compilation on top of an entry's own time-out
BUILD_ALLOWANCE_S = 60

# Lines with which Poppy reports $error, $fatal and failed assertions
CHECKER_FAILURE = re.compile(r"^(ERROR|FATAL): ")

# Threads per simulation; the runner already runs entries side by side
THREADS = os.environ.get("TBS_SIM_THREADS", "1")


def _cocotb_config(*words):
    return subprocess.run(
        ["cocotb-config", *words], check=True, capture_output=True, text=True
    ).stdout.strip()


def available():
    """Why the simulator cannot run, or None."""
    if shutil.which("poppy") is None:
        return "poppy is not on PATH"
    if shutil.which("cocotb-config") is None:
        return "cocotb-config is not on PATH"
    return None


def steps(job):
    """Commands for one entry, as (label, argv, extra environment) in order."""
    argv = [
        "poppy", "sim",
        "--timescale", "1ns/1ps",
        "-vpi", _cocotb_config("--lib-name-path", "vpi", "icarus"),
        "--top", job.toplevel,
        "--seed", str(job.seed),
        # Registers and memories start from random values drawn from the entry's seed, so
        # nothing can lean on an initial value that reset does not give
        "-initreg", f"random:{job.seed}",
        "--threads", THREADS,
        "--build-threads", THREADS,
    ]
    for name, value in job.parameters.items():
        argv.append(f"-G{name}={value}")
    for source in job.sources:
        argv.append(str(source))
    for filelist in job.filelists:
        argv += ["-F", str(filelist)]
    argv += [f"+{plusarg}" for plusarg in job.plusargs]
    return [("simulate", argv, {})]
