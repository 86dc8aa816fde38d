#!/usr/bin/env python3
"""Summarize one layout run: slack per corner, DRC, routing, cells, area, macros."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def metrics(path):
    if not path.is_file():
        fail(f"missing report {path}")
    try:
        return json.loads(path.read_text(encoding="utf-8"))
    except json.JSONDecodeError as error:
        fail(f"{path}: {error}")


def need(table, key, source):
    if key not in table:
        fail(f"{source}: no {key}")
    return table[key]


# Read the corner timing lines of the post-route timing run
def corner_slack(path, corner):
    if not path.is_file():
        fail(f"missing report {path}")
    found = {}
    for line in path.read_text(encoding="utf-8").splitlines():
        match = re.fullmatch(rf"corner {corner} (setup|hold|setup_tns|hold_tns) (-?\d+(?:\.\d+)?)", line)
        if match:
            found[match.group(1)] = float(match.group(2))
    for key in ("setup", "hold", "setup_tns", "hold_tns"):
        if key not in found:
            fail(f"{path}: no {key} slack for corner {corner}")
    return found


def summarize(name, flow, timing_dir):
    logs = flow / "logs" / "asap7" / name / "base"
    reports = flow / "reports" / "asap7" / name / "base"
    results = flow / "results" / "asap7" / name / "base"
    finish = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    source = "6_report.json"

    problems = []
    if not (results / "6_final.gds").is_file():
        problems.append("no GDS")
    drc_file = reports / "5_route_drc.rpt"
    if not drc_file.is_file():
        fail(f"missing report {drc_file}")
    drc = int(need(route, "detailedroute__route__drc_errors", "5_2_route.json"))
    antenna = int(need(route, "detailedroute__antenna__violating__nets", "5_2_route.json"))
    if drc or drc_file.stat().st_size:
        problems.append(f"{drc} router DRC violations")
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        fail(f"missing log {route_log}")
    unrouted = "Design has unrouted nets" in route_log.read_text(encoding="utf-8", errors="replace")
    if unrouted:
        problems.append("unrouted nets")

    lines = [f"{name}: layout at the WC and BC corners"]
    lines.append(f"  cells {int(need(finish, 'finish__design__instance__count__stdcell', source))} "
                 f"(all instances {int(need(finish, 'finish__design__instance__count', source))}), "
                 f"macros {int(need(finish, 'finish__design__instance__count__macros', source))}")
    lines.append(f"  standard-cell area {need(finish, 'finish__design__instance__area__stdcell', source):.0f} um2, "
                 f"macro area {need(finish, 'finish__design__instance__area__macros', source):.0f} um2, "
                 f"core {need(finish, 'finish__design__core__area', source):.0f} um2, "
                 f"utilization {100 * need(finish, 'finish__design__instance__utilization', source):.1f}%")
    lines.append(f"  routing: {'unrouted nets' if unrouted else 'every net routed'}, "
                 f"{drc} DRC violations, {antenna} nets with antenna violations")
    for key in ("setup_violation_count", "hold_violation_count", "max_slew", "max_cap"):
        count = int(need(finish, f"finish__timing__drv__{key}", source))
        if count:
            problems.append(f"{count} {key.replace('_', ' ')}")
    for corner in CORNERS:
        slack = corner_slack(timing_dir / f"corner_{corner}.txt", corner)
        lines.append(f"  {corner}: setup slack {slack['setup']:.1f} ps (total {slack['setup_tns']:.1f}), "
                     f"hold slack {slack['hold']:.1f} ps (total {slack['hold_tns']:.1f})")
        if slack["setup"] < 0 or slack["hold"] < 0:
            problems.append(f"negative slack at {corner}")
    lines.append("  verdict: " + ("passed" if not problems else "FAILED: " + ", ".join(problems)))
    return "\n".join(lines) + "\n", not problems


def main():
    name, flow = sys.argv[1], Path(sys.argv[2])
    timing_dir = Path(sys.argv[3]) if len(sys.argv) > 3 else flow.parent
    try:
        text, passed = summarize(name, flow, timing_dir)
    except (ReportError, OSError, ValueError) as error:
        print(f"pnr {name}: report FAILED: {error}")
        return 1
    (flow.parent / "summary.txt").write_text(text, encoding="utf-8")
    print(text, end="")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
