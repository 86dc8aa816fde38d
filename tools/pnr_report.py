#!/usr/bin/env python3
"""Layout summary of one build or unit"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACKS = ("setup", "hold", "setup_tns", "hold_tns")


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def read_text(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(encoding="utf-8", errors="replace")


def metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        fail(f"{path}: {error}")


def need(table, key, source):
    if key not in table:
        fail(f"{source}: no {key}")
    return table[key]


# Read the slack lines that corner_slack.tcl prints for one corner
def corner_slack(path, corner):
    found = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(rf"corner {corner} (\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if match:
            found[match.group(1)] = float(match.group(2))
    for key in SLACKS:
        if key not in found:
            fail(f"{path}: no {key} slack for corner {corner}")
    return found


# Read the net count that route_check.tcl prints
def route_count(path):
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"route signal_nets (\d+) unrouted (\d+) routed_check (\d)", line.strip())
        if match:
            return int(match.group(1)), int(match.group(2)), match.group(3) == "1"
    fail(f"{path}: no route count")


# Count instances that the power grid left unconnected
def grid_faults(path):
    text = read_text(path)
    if "[INFO PDN-0001] Inserting grid" not in text:
        fail(f"{path}: no power grid inserted")
    return len(re.findall(r"\[WARNING PSM-0039\]", text))


def summarize(name, flow, out):
    logs = flow / "logs" / "asap7" / name / "base"
    reports = flow / "reports" / "asap7" / name / "base"
    results = flow / "results" / "asap7" / name / "base"
    finish = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    source = "6_report.json"
    problems = []

    # Routing
    if not (results / "6_final.gds").is_file():
        problems.append("no GDS")
    drc_file = reports / "5_route_drc.rpt"
    if not drc_file.is_file():
        fail(f"missing report {drc_file}")
    drc = int(need(route, "detailedroute__route__drc_errors", "5_2_route.json"))
    antenna = int(need(route, "detailedroute__antenna__violating__nets", "5_2_route.json"))
    if drc:
        problems.append(f"{drc} router DRC violations")
    elif drc_file.stat().st_size:
        problems.append(f"router DRC report {drc_file.name} is not empty")
    nets, unrouted, routed = route_count(out / "route.txt")
    if unrouted or not routed:
        problems.append(f"{unrouted} unrouted nets")
    grid = grid_faults(logs / "2_4_floorplan_pdn.log")
    if grid:
        problems.append(f"{grid} instances off the power grid")

    # Size
    lines = [f"{name}: layout at the WC and BC corners"]
    lines.append(f"  cells {int(need(finish, 'finish__design__instance__count__stdcell', source))} "
                 f"(all instances {int(need(finish, 'finish__design__instance__count', source))}), "
                 f"macros {int(need(finish, 'finish__design__instance__count__macros', source))}")
    lines.append(f"  standard-cell area {need(finish, 'finish__design__instance__area__stdcell', source):.0f} um2, "
                 f"macro area {need(finish, 'finish__design__instance__area__macros', source):.0f} um2, "
                 f"core {need(finish, 'finish__design__core__area', source):.0f} um2, "
                 f"utilization {100 * need(finish, 'finish__design__instance__utilization', source):.1f}%")
    lines.append(f"  routing: {unrouted} of {nets} signal nets unrouted, {drc} DRC violations, "
                 f"{antenna} nets with antenna violations")
    lines.append(f"  power grid: {grid} instances unconnected")

    # Timing per corner, from the routed netlist and its parasitics
    for key in ("max_slew", "max_cap"):
        count = int(need(finish, f"finish__timing__drv__{key}", source))
        if count:
            problems.append(f"{count} {key.replace('_', ' ')} violations")
    for corner in CORNERS:
        slack = corner_slack(out / f"corner_{corner}.txt", corner)
        lines.append(f"  {corner}: setup slack {slack['setup']:.1f} ps (total {slack['setup_tns']:.1f}), "
                     f"hold slack {slack['hold']:.1f} ps (total {slack['hold_tns']:.1f})")
        for check in ("setup", "hold"):
            if slack[check] < 0:
                problems.append(f"{check} slack {slack[check]:.1f} ps at {corner}")

    # Run time of the layout flow
    elapsed = read_text(out / "layout_seconds.txt").strip()
    if not elapsed.isdigit():
        fail(f"{out / 'layout_seconds.txt'}: no run time")
    lines.append(f"  layout run time {int(elapsed) // 60} min {int(elapsed) % 60} s")
    lines.append("  verdict: " + ("passed" if not problems else "FAILED: " + ", ".join(problems)))
    return "\n".join(lines) + "\n", not problems


def main():
    if len(sys.argv) != 4:
        print("usage: pnr_report.py NAME FLOW_DIR OUT_DIR")
        return 1
    name, flow, out = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    print(f"pnr {name}: reading {flow}")
    try:
        text, passed = summarize(name, flow, out)
    except (ReportError, OSError, ValueError, TypeError) as error:
        print(f"pnr {name}: report FAILED: {error}")
        return 1
    (out / "summary.txt").write_text(text, encoding="utf-8")
    print(text, end="")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
