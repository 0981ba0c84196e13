"""Simulator hook for the gate-level entries (make gate): cocotb on Poppy with a netlist.

The entries come from dv/tests/gate and name the netlist's file list through TBS_GATE_FILELIST.
Registers and the cell tables start unknown (no -initreg), and the cells' specify blocks are
off, so the run checks function and reset, not timing.
"""

import importlib.util
from pathlib import Path

_spec = importlib.util.spec_from_file_location("tbs_rtl_driver", Path(__file__).with_name("driver.py"))
_rtl = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_rtl)

NAME = "poppy gate level"
BUILD_ALLOWANCE_S = 600
CHECKER_FAILURE = _rtl.CHECKER_FAILURE
available = _rtl.available


def steps(job):
    """The RTL hook's command with -initreg taken out and -nospecify added."""
    label, argv, environment = _rtl.steps(job)[0]
    position = argv.index("-initreg")
    argv = argv[:position] + argv[position + 2:]
    argv.insert(2, "-nospecify")
    return [(label, argv, environment)]
