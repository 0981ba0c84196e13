#!/usr/bin/env python3
"""Sign-off check of one layout from the flow's reports.

usage: check_layout.py FLOW_DIR DESIGN

Fails on a router DRC violation, an unrouted net, a negative setup or hold slack at any corner,
a port without both a minimum and a maximum delay, a missing report or section, and any line
of the sign-off report that it cannot parse. The figures go to FLOW_DIR/layout_summary.txt.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"
SECTIONS = {
    **{f"corner {corner}": ("setup_wns_ps", "setup_tns_ps", "hold_wns_ps", "hold_tns_ps")
       for corner in CORNERS},
    "design": ("cells", "macros", "cell_area_um2", "core_area_um2", "utilization_percent"),
    "routing": ("nets", "unrouted_nets"),
    "power WC": ("internal_mw", "switching_mw", "leakage_mw", "total_mw"),
}
CLOCK_PORTS = {"clk"}


class CheckError(Exception):
    pass


def read_signoff(path):
    """Sections of the sign-off report as {section: {key: value}}; every line must parse."""
    if not path.exists():
        raise CheckError(f"no sign-off report {path}")
    sections = {}
    current = None
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        header = re.fullmatch(r"== (.+)", line)
        value = re.fullmatch(rf"(\w+) {NUMBER}", line)
        if ended:
            raise CheckError(f"{path.name}:{number}: text after the end marker: {line!r}")
        if header and header.group(1) == "end":
            ended = True
        elif header:
            current = header.group(1)
            if current not in SECTIONS or current in sections:
                raise CheckError(f"{path.name}:{number}: unexpected section {current!r}")
            sections[current] = {}
        elif value and current is not None and value.group(1) in SECTIONS[current]:
            sections[current][value.group(1)] = float(value.group(2))
        else:
            raise CheckError(f"{path.name}:{number}: unparsed line {line!r}")
    if not ended:
        raise CheckError(f"{path.name}: no end marker, the report was cut short")
    for section, keys in SECTIONS.items():
        if section not in sections:
            raise CheckError(f"{path.name}: section {section!r} is missing")
        missing = [key for key in keys if key not in sections[section]]
        if missing:
            raise CheckError(f"{path.name}: {section!r} lacks {', '.join(missing)}")
    return sections


def router_drc_count(logs, reports):
    """Violations left by the detailed router, from its metrics and its DRC report."""
    metrics_path = logs / "5_2_route.json"
    if not metrics_path.exists():
        raise CheckError(f"no router metrics {metrics_path}")
    metrics = json.loads(metrics_path.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise CheckError(f"{metrics_path.name} has no DRC count")
    count = int(metrics["detailedroute__route__drc_errors"])
    report_path = reports / "5_route_drc.rpt"
    if not report_path.exists():
        raise CheckError(f"no router DRC report {report_path}")
    listed = sum(1 for line in report_path.read_text().splitlines()
                 if line.strip().startswith("violation type"))
    if count == 0 and report_path.stat().st_size:
        raise CheckError(f"{report_path.name} is not empty although the count is 0")
    return max(count, listed)


def netlist_ports(netlist_path, design):
    """Bit-level port names and directions of the design's module in the final netlist."""
    if not netlist_path.exists():
        raise CheckError(f"no final netlist {netlist_path}")
    text = netlist_path.read_text()
    module = re.search(rf"^module {re.escape(design)}\s*\(.*?\);(.*?)^endmodule", text, re.M | re.S)
    if module is None:
        raise CheckError(f"{netlist_path.name} has no module {design}")
    ports = {}
    for match in re.finditer(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", module.group(1), re.M):
        direction, high, low, names = match.groups()
        for name in (part.strip() for part in names.split(",")):
            name = name.lstrip("\\").strip()
            if high is None:
                ports[name] = direction
            else:
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise CheckError(f"{netlist_path.name}: no ports found on {design}")
    return ports


def port_delays(sdc_path):
    """{(kind, min_max, port): delay} from the final SDC's input and output delays."""
    if not sdc_path.exists():
        raise CheckError(f"no final SDC {sdc_path}")
    delays = {}
    pattern = re.compile(
        rf"set_(input|output)_delay {NUMBER} -clock \[get_clocks \{{clk\}}\] -(min|max) "
        r"(?:-add_delay )?\[get_ports \{([^}]+)\}\]")
    for number, line in enumerate(sdc_path.read_text().splitlines(), 1):
        if not re.match(r"set_(input|output)_delay", line):
            continue
        match = pattern.fullmatch(line.strip())
        if match is None:
            raise CheckError(f"{sdc_path.name}:{number}: unparsed port delay {line!r}")
        kind, value, min_max, port = match.groups()
        delays[(kind, min_max, port.lstrip("\\"))] = float(value)
    return delays


def check_port_delays(ports, delays):
    problems = []
    for port, direction in sorted(ports.items()):
        if port in CLOCK_PORTS:
            continue
        kind = "input" if direction == "input" else "output"
        low = delays.get((kind, "min", port))
        high = delays.get((kind, "max", port))
        if low is None or high is None:
            problems.append(f"{kind} {port} lacks a {'minimum' if low is None else 'maximum'} delay")
        elif low >= high:
            problems.append(f"{kind} {port} has minimum delay {low} not below maximum {high}")
    return problems


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    flow, design = Path(sys.argv[1]), sys.argv[2]
    logs = flow / "logs" / "asap7" / design / "base"
    reports = flow / "reports" / "asap7" / design / "base"
    results = flow / "results" / "asap7" / design / "base"
    problems = []
    try:
        signoff = read_signoff(reports / "6_signoff.rpt")
        drc = router_drc_count(logs, reports)
        ports = netlist_ports(results / "6_final.v", design)
        delays = port_delays(results / "6_final.sdc")
    except CheckError as error:
        print(f"layout: FAIL {design}: {error}")
        return 1

    if drc:
        problems.append(f"{drc} router DRC violations")
    unrouted = int(signoff["routing"]["unrouted_nets"])
    if unrouted:
        problems.append(f"{unrouted} of {int(signoff['routing']['nets'])} nets unrouted")
    for corner in CORNERS:
        for key, value in signoff[f"corner {corner}"].items():
            if value < 0:
                problems.append(f"{key} {value} at {corner}")
    problems += check_port_delays(ports, delays)

    wc, bc, design_figures = signoff["corner WC"], signoff["corner BC"], signoff["design"]
    summary = (
        f"{design} cells {int(design_figures['cells'])} macros {int(design_figures['macros'])} "
        f"area_um2 {design_figures['cell_area_um2']:.0f} "
        f"utilization_percent {design_figures['utilization_percent']:.1f} "
        f"setup_wns_wc_ps {wc['setup_wns_ps']:.1f} setup_tns_wc_ps {wc['setup_tns_ps']:.1f} "
        f"hold_wns_bc_ps {bc['hold_wns_ps']:.1f} setup_wns_bc_ps {bc['setup_wns_ps']:.1f} "
        f"hold_wns_wc_ps {wc['hold_wns_ps']:.1f} drc {drc} unrouted {unrouted} "
        f"ports {len(ports)} power_wc_mw {signoff['power WC']['total_mw']:.2f} "
        f"result {'fail' if problems else 'pass'}")
    (flow / "layout_summary.txt").write_text(summary + "\n")
    print(f"layout: {summary}")
    for problem in problems:
        print(f"layout: FAIL {design}: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
