#!/usr/bin/env python3
"""Line, branch and cover-point figures from merged Verilator coverage data."""
import argparse
import glob
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
BRANCH_ARMS = {"if", "elsif", "else", "case"}
LOGIC_RE = re.compile(r"^\s*(always\w*|assign)\b", re.MULTILINE)
POINT_RE = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ValueError(f"bad line list {text!r}")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, root):
    """Return (file, line, column, type, arm, name, source lines, count) for every point."""
    points = []
    with open(path, encoding="utf-8") as handle:
        header = handle.readline().strip()
        if header != "# SystemC::Coverage-3":
            fail(f"{path}: unknown header {header!r}")
        for number, raw in enumerate(handle, start=2):
            raw = raw.rstrip("\n")
            match = POINT_RE.match(raw)
            if not match:
                fail(f"{path}:{number}: cannot parse {raw[:80]!r}")
            fields = {}
            for item in match.group("key").split("\x01")[1:]:
                name, sep, value = item.partition("\x02")
                if not sep:
                    fail(f"{path}:{number}: cannot parse field {item!r}")
                fields[name] = value
            missing = {"f", "l", "t", "o"} - fields.keys()
            if missing:
                fail(f"{path}:{number}: missing fields {sorted(missing)}")
            if fields["t"] not in ("line", "branch", "user"):
                fail(f"{path}:{number}: unknown point type {fields['t']!r}")
            try:
                source = parse_lines(fields["S"]) if "S" in fields else set()
            except ValueError as err:
                fail(f"{path}:{number}: {err}")
            name = os.path.relpath(os.path.normpath(os.path.join(root, fields["f"])), root)
            points.append((name, int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                           fields["o"], fields.get("h", ""), frozenset(source),
                           int(match.group("count"))))
    if not points:
        fail(f"{path}: no coverage points")
    return points


def read_waivers(path):
    """Return (path prefix, line set or None, reason, text) for every waiver."""
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            target, _, reason = line.partition(" ")
            if not reason.strip():
                fail(f"{path}:{number}: waiver without a reason")
            file_part, _, line_part = target.partition(":")
            lines = None
            if line_part:
                try:
                    lines = parse_lines(line_part)
                except ValueError:
                    fail(f"{path}:{number}: bad line range {line_part!r}")
            waivers.append((file_part, lines, reason.strip(), target))
    return waivers


def read_known(path):
    known = {}
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def waived(waivers, used, name, lines):
    for index, (prefix, waived_lines, _, _) in enumerate(waivers):
        if prefix.endswith("/"):
            hit = name.startswith(prefix)
        else:
            hit = name == prefix
        if hit and (waived_lines is None or (lines and lines <= waived_lines)):
            used.add(index)
            return True
    return False


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage.dat")
    parser.add_argument("--root", default=".")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--cover-file", default="rtl/checkers/swr_core_cov.sv")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    for path in (args.data, args.waivers, args.known):
        if not os.path.isfile(path):
            fail(f"missing {path}")
    points = read_points(args.data, root)
    waivers = read_waivers(args.waivers)
    known = read_known(args.known)
    used = set()

    # Fold the points of every test into source lines and branch arms
    line_hits = defaultdict(int)
    arm_hits = defaultdict(int)
    covers = defaultdict(int)
    for name, line, column, kind, arm, hier, source, count in points:
        if not name.startswith("rtl/"):
            continue
        if kind == "user":
            if name == args.cover_file:
                covers[arm] += count
            continue
        if waived(waivers, used, name, source or {line}):
            continue
        for number in source or ({line} if kind == "line" else set()):
            line_hits[(name, number)] += count
        if kind == "branch" or arm in BRANCH_ARMS:
            arm_hits[(name, line, column, arm)] += count

    # Tally overall and per unit
    figures = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        for key in ("all", unit_of(name)):
            figures[key][0] += count > 0
            figures[key][1] += 1
    for (name, _, _, _), count in arm_hits.items():
        for key in ("all", unit_of(name)):
            figures[key][2] += count > 0
            figures[key][3] += 1
    if not figures["all"][1]:
        fail("no RTL lines in the coverage data")

    # Find RTL files with logic that no test elaborated
    counted = {name for name, _ in line_hits}
    unseen = []
    for path in sorted(glob.glob(os.path.join(root, "rtl", "**", "*.sv"), recursive=True)):
        name = os.path.relpath(path, root)
        if name in counted or waived(waivers, used, name, None):
            continue
        with open(path, encoding="utf-8") as handle:
            if LOGIC_RE.search(handle.read()):
                unseen.append(name)

    print(f"{'unit':<10} {'lines':>17} {'branches':>17}")
    for key in sorted(figures, key=lambda unit: (unit == "all", unit)):
        lines_hit, lines, arms_hit, arms = figures[key]
        print(f"{key:<10} {lines_hit:>6}/{lines:<6}{percent(lines_hit, lines):5.1f}% "
              f"{arms_hit:>6}/{arms:<6}{percent(arms_hit, arms):5.1f}%")

    # Report waivers that no longer match anything
    stale = [waivers[index][3] for index in range(len(waivers)) if index not in used]
    for target in stale:
        print(f"warning: waiver matches nothing: {target}")

    for name in unseen:
        print(f"FAIL no counters for {name}: no test elaborates its logic")

    # List the functional cover points
    missed = sorted(name for name, count in covers.items() if count == 0)
    print(f"cover points of {args.cover_file}: {len(covers) - len(missed)} of {len(covers)} hit")
    for name in sorted(covers):
        print(f"  {'hit ' if covers[name] else 'MISS'} {name} ({covers[name]})")

    # Judge the figures against the target and the known-issues list
    failures = len(unseen)
    lines_hit, lines, arms_hit, arms = figures["all"]
    for metric, value in (("lines", percent(lines_hit, lines)),
                          ("branches", percent(arms_hit, arms))):
        name = f"coverage.{metric}"
        if value >= TARGET:
            print(f"PASS {name} {value:.1f}% (target {TARGET:.0f}%)")
        elif name in known:
            print(f"KNOWN {name} {value:.1f}% (target {TARGET:.0f}%): {known[name]}")
        else:
            print(f"FAIL {name} {value:.1f}% (target {TARGET:.0f}%)")
            failures += 1
    if not covers:
        print(f"FAIL no cover points from {args.cover_file}")
        failures += 1
    for name in missed:
        entry = f"coverage.cover.{name}"
        if entry in known:
            print(f"KNOWN {entry}: {known[entry]}")
        else:
            print(f"FAIL {entry} not hit")
            failures += 1
    print("coverage passed" if not failures else "coverage failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
