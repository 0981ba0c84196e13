#!/usr/bin/env python3
"""Sign-off check of one layout from the flow's reports.

usage: check_layout.py FLOW_DIR DESIGN

Fails on a router DRC violation (counted or not), an antenna violation, a max slew or max
capacitance violation, an unrouted net, a negative setup or hold slack at any corner, a port
without both a minimum and a maximum delay, a missing report, section or metric, a figure that
is not finite or beyond 1e20 in size, a key given twice in a section of the sign-off report or
twice with different values in a metrics file, and any line of the sign-off report that it
cannot parse. The figures go to FLOW_DIR/layout_summary.txt.
"""

import json
import math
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

# Slack of a design with no constrained path comes out near 1e30, so no figure may pass 1e20
LARGEST_FIGURE = 1e20

# Electrical violation counts as the final report gives them, and their metric names. Fanout
# is counted but never fails, because neither the requirements nor the platform set a limit.
ELECTRICAL = {
    "slew": ("max slew violation count", "finish__timing__drv__max_slew"),
    "cap": ("max cap violation count", "finish__timing__drv__max_cap"),
    "fanout": ("max fanout violation count", "finish__timing__drv__max_fanout"),
}


class CheckError(Exception):
    pass


def figure(text, where):
    """A reported number, refused if it is not finite or absurdly large."""
    value = float(text)
    if not math.isfinite(value) or abs(value) > LARGEST_FIGURE:
        raise CheckError(f"{where}: figure {text} is not finite or beyond {LARGEST_FIGURE:g}")
    return value


def read_metrics(path):
    """A flow metrics file as {key: [values]}, since the flow writes some keys once per corner."""
    if not path.exists():
        raise CheckError(f"no metrics file {path}")

    def gathered(pairs):
        values = {}
        for key, value in pairs:
            values.setdefault(key, []).append(value)
        return values

    try:
        return json.loads(path.read_text(), object_pairs_hook=gathered)
    except json.JSONDecodeError as error:
        raise CheckError(f"{path.name}: not readable as JSON: {error}") from None


def metric_count(metrics, key, path):
    """A violation count from a metrics file; it must be there, once or with one value."""
    if key not in metrics:
        raise CheckError(f"{path.name} has no {key}")
    values = metrics[key]
    if len(set(map(repr, values))) != 1:
        raise CheckError(f"{path.name} gives {key} {len(values)} times, as {values}")
    value = values[0]
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise CheckError(f"{path.name}: {key} is {value!r}, not a count")
    figure(repr(value), f"{path.name} {key}")
    if value < 0 or value != int(value):
        raise CheckError(f"{path.name}: {key} is {value!r}, not a count")
    return int(value)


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
            if value.group(1) in sections[current]:
                raise CheckError(f"{path.name}:{number}: {value.group(1)} given twice "
                                 f"in {current!r}")
            sections[current][value.group(1)] = figure(value.group(2), f"{path.name}:{number}")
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


def router_drc_count(metrics, metrics_path, reports):
    """Violations left by the detailed router, from its metrics and its DRC report."""
    count = metric_count(metrics, "detailedroute__route__drc_errors", metrics_path)

    # Violations the router found but left out of its count
    uncounted = metric_count(metrics, "detailedroute__route__drc_errors_not_counted", metrics_path)
    report_path = reports / "5_route_drc.rpt"
    if not report_path.exists():
        raise CheckError(f"no router DRC report {report_path}")
    listed = sum(1 for line in report_path.read_text().splitlines()
                 if line.strip().startswith("violation type"))
    if count == 0 and report_path.stat().st_size:
        raise CheckError(f"{report_path.name} is not empty although the count is 0")
    return max(count, listed), uncounted


def antenna_count(metrics, metrics_path, reports):
    """Nets and pins over the antenna ratio after detailed routing."""
    nets = metric_count(metrics, "detailedroute__antenna__violating__nets", metrics_path)
    pins = metric_count(metrics, "detailedroute__antenna__violating__pins", metrics_path)
    report_path = reports / "drt_antennas.log"
    if not report_path.exists():
        raise CheckError(f"no antenna report {report_path}")
    if nets == 0 and pins == 0 and report_path.stat().st_size:
        raise CheckError(f"{report_path.name} is not empty although the counts are 0")
    return nets, pins


def electrical_counts(finish_path, metrics_path):
    """Max slew, capacitance and fanout violations; the report and the metrics must agree."""
    if not finish_path.exists():
        raise CheckError(f"no final report {finish_path}")
    text = finish_path.read_text()
    metrics = read_metrics(metrics_path)
    counts = {}
    for name, (label, key) in ELECTRICAL.items():
        found = re.findall(rf"^{label} (\S+)$", text, re.M)
        if len(found) != 1 or not found[0].isdigit():
            raise CheckError(f"{finish_path.name}: expected one line '{label} N', found {found}")
        counts[name] = metric_count(metrics, key, metrics_path)
        if counts[name] != int(found[0]):
            raise CheckError(f"{finish_path.name} gives {label} {found[0]} but "
                             f"{metrics_path.name} gives {counts[name]}")
    return counts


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
        delays[(kind, min_max, port.lstrip("\\"))] = figure(value, f"{sdc_path.name}:{number}")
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
        route_metrics_path = logs / "5_2_route.json"
        route_metrics = read_metrics(route_metrics_path)
        drc, uncounted = router_drc_count(route_metrics, route_metrics_path, reports)
        antenna_nets, antenna_pins = antenna_count(route_metrics, route_metrics_path, reports)
        electrical = electrical_counts(reports / "6_finish.rpt", logs / "6_report.json")
        ports = netlist_ports(results / "6_final.v", design)
        delays = port_delays(results / "6_final.sdc")
    except CheckError as error:
        print(f"layout: FAIL {design}: {error}")
        return 1

    if drc:
        problems.append(f"{drc} router DRC violations")
    if uncounted:
        problems.append(f"{uncounted} router DRC violations left out of the router's count")
    if antenna_nets or antenna_pins:
        problems.append(f"antenna violations on {antenna_nets} nets, {antenna_pins} pins")
    for name, label in (("slew", "max slew"), ("cap", "max capacitance")):
        if electrical[name]:
            problems.append(f"{electrical[name]} {label} violations")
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
        f"hold_wns_wc_ps {wc['hold_wns_ps']:.1f} drc {drc} drc_not_counted {uncounted} "
        f"antenna_nets {antenna_nets} antenna_pins {antenna_pins} "
        f"slew_violations {electrical['slew']} cap_violations {electrical['cap']} "
        f"fanout_violations {electrical['fanout']} unrouted {unrouted} "
        f"ports {len(ports)} power_wc_mw {signoff['power WC']['total_mw']:.2f} "
        f"result {'fail' if problems else 'pass'}")
    (flow / "layout_summary.txt").write_text(summary + "\n")
    print(f"layout: {summary}")
    for problem in problems:
        print(f"layout: FAIL {design}: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
