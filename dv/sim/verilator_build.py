#!/usr/bin/env python3
"""Verilate and compile one model under a lock, so that entries of the same build share it.

usage: verilator_build.py SPEC.json
"""

import fcntl
import json
import shutil
import subprocess
import sys
import time
from pathlib import Path


def run(argv):
    print(f"$ {' '.join(argv)}", flush=True)
    return subprocess.run(argv, stdin=subprocess.DEVNULL).returncode


def main():
    spec = json.loads(Path(sys.argv[1]).read_text())
    object_dir = Path(spec["object_dir"])
    object_dir.mkdir(parents=True, exist_ok=True)

    # The first entry builds while the others wait. Verilator skips an unchanged model and
    # make recompiles nothing, so a waiting entry finds the build done in a second or two.
    with open(object_dir.parent / f"{object_dir.name}.lock", "w") as lock:
        waited = time.monotonic()
        fcntl.flock(lock, fcntl.LOCK_EX)
        waited = time.monotonic() - waited
        if waited > 1:
            print(f"verilator_build: waited {waited:.0f} s for the shared build", flush=True)
        start = time.monotonic()

        # Objects and precompiled headers of other compiler options do not mix, so a model built
        # with other options, or with unknown ones, is built afresh
        stamp = object_dir / "compile_command.json"
        command = json.dumps(spec["compile"])
        if any(object_dir.iterdir()) and (not stamp.is_file() or stamp.read_text() != command):
            print(f"verilator_build: compiler options changed, rebuilding {object_dir.name}", flush=True)
            shutil.rmtree(object_dir)
            object_dir.mkdir(parents=True)
        stamp.write_text(command)

        status = run(spec["verilate"])
        if status == 0:
            status = run(spec["compile"])
        print(f"verilator_build: {object_dir.name} took {time.monotonic() - start:.0f} s", flush=True)
    return status


if __name__ == "__main__":
    sys.exit(main())
