#!/usr/bin/env python3
"""Summarize one gatesyn run: cells, macro bits, slack, worst paths, units."""
import json
import re
import sys
from pathlib import Path

CELL_TARGET = 80000
MACRO_KBIT_TARGET = 360
PATHS_SHOWN = 20

MACRO_RE = re.compile(r"^fake(?:ram7?|regfile)_(\d+)x(\d+)$")
FLOP_RE = re.compile(r"^DFF\w*_ASAP7_\w+$")
NUMBER = r"-?\d+(?:\.\d+)?"


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    text = path.read_text(encoding="utf-8")
    if not text.strip():
        fail(f"empty report {path}")
    return text.splitlines()


def is_stamp(line):
    return line.startswith("# generated-by:")


# Read the run record and the log
def check_run(out):
    record = json.loads((out / "run.json").read_text(encoding="utf-8"))
    if record.get("exit_code") != 0:
        fail(f"run record ends {record.get('exit_code')}, see {out / 'synth.log'}")
    estimate = None
    relaxed = False
    for line in read(out / "synth.log"):
        if line.startswith("ERROR"):
            fail(f"synthesis error: {line}")
        if "[SDC-" in line:
            fail(f"constraint not applied: {line}")
        if "[FLOW-042]" in line:
            relaxed = True
        match = re.search(r"\[FLOW-040\] .*?(met with|missed by) (\d+) ps", line)
        if match:
            sign = 1 if match.group(1) == "met with" else -1
            estimate = sign * int(match.group(2))
    if estimate is None:
        fail("no layout estimate of slack (FLOW-040) in the log")
    return estimate, relaxed


# Read totals, slack, CPU time and memory
def parse_results(out):
    keys = {
        "cells": r"cells (\d+)",
        "registers": r"registers (\d+)",
        "area": rf"area ({NUMBER})",
        "wns": rf"worst slack ({NUMBER})",
        "tns": rf"total negative slack ({NUMBER})",
        "cpu": rf"cpu ({NUMBER}) s",
        "memory": r"peak memory (\d+) MB",
    }
    found = {}
    for line in read(out / "results.txt"):
        if is_stamp(line) or line.startswith("slacks are by"):
            continue
        for key, pattern in keys.items():
            match = re.fullmatch(pattern, line.strip())
            if match:
                found[key] = float(match.group(1))
                break
        else:
            fail(f"results.txt: unparsed line: {line}")
    missing = sorted(set(keys) - set(found))
    if missing:
        fail(f"results.txt: missing {', '.join(missing)}")
    return found


# Read cells and macros per module and for the whole design
def parse_cells(out):
    modules = {}
    current = None
    for line in read(out / "cells.txt"):
        text = line.strip()
        if not text or is_stamp(line):
            continue
        header = re.fullmatch(r"=== (.+) ===", text)
        if header:
            current = {"cells": None, "macros": {}, "area": None, "flops": 0}
            modules[header.group(1)] = current
            continue
        if current is None:
            fail(f"cells.txt: line before any module: {line}")
        if re.fullmatch(r"\d+\s+- (ports|port bits|submodules)", text):
            continue
        if re.fullmatch(r"\d+\s+-\s+\S+", text):
            continue
        match = re.fullmatch(rf"(\d+)\s+({NUMBER})\s+cells", text)
        if match:
            current["cells"] = int(match.group(1))
            continue
        match = re.fullmatch(rf"(\d+)\s+({NUMBER})\s+(\S+)", text)
        if match:
            macro = MACRO_RE.match(match.group(3))
            if FLOP_RE.match(match.group(3)):
                current["flops"] += int(match.group(1))
            if macro:
                name = match.group(3)
                current["macros"][name] = current["macros"].get(name, 0) + int(match.group(1))
            continue
        match = re.fullmatch(rf"Chip area for (?:top )?module '\\?(\S+)': ({NUMBER})", text)
        if match:
            current["area"] = float(match.group(2))
            continue
        if re.fullmatch(rf"of which used for sequential elements: {NUMBER} \({NUMBER}%\)", text):
            continue
        fail(f"cells.txt: unparsed line: {line}")
    for name, module in modules.items():
        if module["cells"] is None or module["area"] is None:
            fail(f"cells.txt: module {name} has no cell count or area")
    if "design hierarchy" not in modules:
        fail("cells.txt: no design hierarchy section")
    return modules


def macro_bits(macros):
    bits = 0
    for name, count in macros.items():
        depth, width = MACRO_RE.match(name).groups()
        bits += count * int(depth) * int(width)
    return bits


# Read the worst paths, one per endpoint
def parse_paths(out):
    paths = []
    row = re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+[\^v]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+\S+")
    for line in read(out / "paths.txt"):
        if is_stamp(line) or not line.strip() or row.match(line):
            continue
        match = re.fullmatch(rf"Endpoint (\S+), slack ({NUMBER})", line)
        if match:
            paths.append({"end": match.group(1), "slack": float(match.group(2))})
            continue
        match = re.fullmatch(r"Startpoint (\S+), .*", line)
        if match and paths:
            paths[-1]["start"] = match.group(1)
            continue
        if re.match(r"^\s+delay\s+time\s+fanout", line):
            continue
        if re.match(rf"^\s+{NUMBER}\s+{NUMBER}\s+input delay and latency$", line):
            continue
        match = re.match(rf"^\s+({NUMBER})\s+(arrival at|required|slack)", line)
        if match:
            if match.group(2) == "arrival at" and paths:
                paths[-1]["arrival"] = float(match.group(1))
            continue
        fail(f"paths.txt: unparsed line: {line}")
    if len(paths) < PATHS_SHOWN:
        fail(f"paths.txt: {len(paths)} paths, expected {PATHS_SHOWN}")
    for path in paths:
        if "start" not in path or "arrival" not in path:
            fail(f"paths.txt: path to {path['end']} has no start or arrival")
    return paths


# Read every endpoint with negative slack
def parse_failing(out):
    path = out / "failing.txt"
    if not path.is_file():
        fail(f"missing report {path}")
    ends = []
    for line in path.read_text(encoding="utf-8").splitlines():
        text = line.strip()
        if not text or is_stamp(line):
            continue
        match = re.fullmatch(rf"Endpoint (\S+), slack ({NUMBER}), from (\S+)", text)
        if match:
            ends.append((match.group(1), float(match.group(2)), match.group(3)))
            continue
        if re.fullmatch(r"no path is found", text):
            continue
        fail(f"failing.txt: unparsed line: {line}")
    return ends


def unit_of(name, units):
    for unit in units:
        if re.match(rf"^u_core\.(?:g_\w+\.)?u_{unit[len('swr_'):]}[./]", name):
            return unit
    return "top"


def short(name):
    return re.sub(r"\$_\w+_/", "/", name)


def summarize(out, top, units):
    estimate, relaxed = check_run(out)
    results = parse_results(out)
    modules = parse_cells(out)
    paths = parse_paths(out)
    failing = parse_failing(out)
    elapsed = (out / "elapsed.txt").read_text(encoding="utf-8").strip()

    whole = modules["design hierarchy"]
    macro_count = sum(whole["macros"].values())
    std_cells = whole["cells"] - macro_count
    bits = macro_bits(whole["macros"])
    if whole["cells"] != int(results["cells"]):
        fail(f"cell totals disagree: {whole['cells']} and {int(results['cells'])}")

    lines = [f"{top}: synthesis at the slow corner, 2350 ps clock"]
    lines.append(f"  run time {elapsed} s, CPU {results['cpu']:.0f} s, peak memory {results['memory']:.0f} MB")
    verdict = "met" if std_cells < CELL_TARGET else "missed"
    lines.append(f"  standard cells {std_cells} (target under {CELL_TARGET}, {verdict}), "
                 f"registers {int(results['registers'])}, area {results['area']:.0f} um2")
    verdict = "met" if bits < MACRO_KBIT_TARGET * 1024 else "missed"
    lines.append(f"  macro bits {bits} ({bits / 1024:.1f} kbit, target under {MACRO_KBIT_TARGET} kbit, "
                 f"{verdict}) in {macro_count} macros:")
    for name in sorted(whole["macros"]):
        count = whole["macros"][name]
        depth, width = MACRO_RE.match(name).groups()
        lines.append(f"    {count:3d} x {name} ({count * int(depth) * int(width)} bits)")
    lines.append(f"  worst setup slack {results['wns']:.1f} ps, total negative {results['tns']:.1f} ps, "
                 f"{len(failing)} failing endpoints (ideal clock, wires by fan-out)")
    lines.append(f"  layout estimate of the slack {estimate} ps (wires, clock tree, port buffers)")
    if relaxed:
        lines.append("  WARNING: the clock was out of reach and synthesis aimed at a longer one")

    # Cells and failing endpoints per unit
    lines.append("  cells per unit:")
    lines.append(f"    {'unit':16s} {'std cells':>9s} {'reg bits':>8s} {'macros':>6s} {'kbit':>6s} "
                 f"{'failing':>7s} {'worst ps':>8s}")
    names = [unit for unit in units] + [top]
    counted = 0
    for name in names:
        if name not in modules:
            fail(f"cells.txt: no section for unit {name}")
        module = modules[name]
        count = sum(module["macros"].values())
        cells = module["cells"] - count
        counted += module["cells"]
        key = name if name != top else "top"
        ends = [slack for end, slack, _ in failing if unit_of(end, units) == key]
        worst = f"{min(ends):.1f}" if ends else "-"
        lines.append(f"    {name:16s} {cells:9d} {module['flops']:8d} {count:6d} "
                     f"{macro_bits(module['macros']) / 1024:6.1f} "
                     f"{len(ends):7d} {worst:>8s}")
    if counted != whole["cells"]:
        fail(f"unit cells add up to {counted}, the design has {whole['cells']}")

    lines.append("  worst failing path per unit (slack, start -> end):")
    for name in names:
        key = name if name != top else "top"
        ends = [item for item in failing if unit_of(item[0], units) == key]
        if ends:
            end, slack, start = min(ends, key=lambda item: item[1])
            lines.append(f"    {name:16s} {slack:8.1f}  {short(start)} -> {short(end)}")

    lines.append(f"  {PATHS_SHOWN} worst paths (slack, arrival, start -> end):")
    for path in paths[:PATHS_SHOWN]:
        lines.append(f"    {path['slack']:8.1f} {path['arrival']:7.1f}  "
                     f"{short(path['start'])} -> {short(path['end'])}")
    return "\n".join(lines) + "\n"


def main():
    out = Path(sys.argv[1])
    top = sys.argv[2]
    units = sys.argv[3:]
    print(f"report {top}: reading {out}")
    try:
        text = summarize(out, top, units)
    except (ReportError, OSError, ValueError) as error:
        print(f"report {top}: FAILED: {error}")
        return 1
    (out / "summary.txt").write_text(text, encoding="utf-8")
    print(f"report {top}: written {out / 'summary.txt'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
