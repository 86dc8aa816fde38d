#!/usr/bin/env python3
"""Read cocotb results files and fail on anything that did not pass."""
import argparse
import os
import re
import sys
import xml.etree.ElementTree as ET

from shard import COLLECTED, read_collected

SHARD_FOLDER = re.compile(r"^shard(?P<index>\d+)$")


def read_known(path):
    """Known failures by name, with their reasons, from a known-failure list."""
    known = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def check_shards(ran):
    """Count the faults of sharded suites: a shard missing or unreadable, or a test not run exactly once

    A results file in a folder named shardK is share K of the suite in the
    folder above, and every share of a suite must be given.
    """
    suites = {}
    for path, names in ran.items():
        folder = os.path.dirname(os.path.abspath(path))
        match = SHARD_FOLDER.match(os.path.basename(folder))
        if match:
            suites.setdefault(os.path.dirname(folder), {})[int(match.group("index"))] = (folder, names)
    total = 0
    for suite, shards in sorted(suites.items()):
        label = os.path.relpath(suite)
        faults = 0
        deals = {}
        for index, (folder, names) in sorted(shards.items()):
            try:
                _, told, count, share = read_collected(os.path.join(folder, COLLECTED))
            except (OSError, ValueError) as err:
                print(f"FAIL {label} shard {index}: cannot read its deal: {err}")
                faults += 1
                continue
            if told != index:
                print(f"FAIL {label} shard {index}: its deal is for shard {told}")
                faults += 1
            deals[index] = (count, share, names)
        if not deals:
            total += faults
            continue

        # Check that every shard dealt the same suite the same way
        count, share, _ = next(iter(deals.values()))
        for index, (other_count, other_share, _) in sorted(deals.items()):
            if (other_count, other_share) != (count, share):
                print(f"FAIL {label} shard {index}: dealt differently from the other shards")
                faults += 1
        for index in sorted(set(range(count)) - set(shards)):
            print(f"FAIL {label} shard {index} of {count}: no results given")
            faults += 1
        for index in sorted(set(shards) - set(range(count))):
            print(f"FAIL {label} shard {index}: beyond the {count} shards dealt")
            faults += 1

        # Check that every test dealt ran exactly once, in its own shard
        runs = {}
        for index, (_, _, names) in deals.items():
            for name in names:
                runs.setdefault(name, []).append(index)
        for name, index in sorted(share.items()):
            seen = sorted(runs.get(name, []))
            if seen != [index]:
                where = ", ".join(str(number) for number in seen) or "none"
                print(f"FAIL {name}: dealt to shard {index} of {label}, ran in shards {where}")
                faults += 1
        for name in sorted(set(runs) - set(share)):
            print(f"FAIL {name}: ran in {label} but was never dealt")
            faults += 1
        if not faults:
            print(f"{label}: {len(share)} tests in {count} shards, each run exactly once")
        total += faults
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", nargs="+")
    parser.add_argument("--sim-rc", type=int, default=0)
    parser.add_argument("--known", default=None, help="known-failure list")
    parser.add_argument("--complete", action="store_true",
                        help="every shard of a sharded suite is given: check that each test ran once")
    args = parser.parse_args()
    known = read_known(args.known) if args.known else {}
    passed = failed = known_failed = 0
    ran = {}
    for path in args.results:
        try:
            root = ET.parse(path).getroot()
        except (OSError, ET.ParseError) as err:
            print(f"cannot read {path}: {err}")
            failed += 1
            continue
        cases = list(root.iter("testcase"))
        ran[path] = [f"{case.get('classname')}.{case.get('name')}" for case in cases]
        if not cases and not SHARD_FOLDER.match(os.path.basename(os.path.dirname(os.path.abspath(path)))):
            print(f"{path}: no test ran")
            failed += 1
        for case in cases:
            name = f"{case.get('classname')}.{case.get('name')}"
            bad = case.find("failure") is not None or case.find("error") is not None
            skipped = case.find("skipped") is not None
            if (bad or skipped) and name in known:
                known_failed += 1
                print(f"KNOWN {name}: {known[name]}")
            elif bad or skipped:
                failed += 1
                print(f"FAIL {name}")
            else:
                passed += 1
                print(f"PASS {name}")
    if args.complete:
        failed += check_shards(ran)
    if args.sim_rc != 0:
        print(f"simulator exited {args.sim_rc}")
        failed += 1
    if known_failed:
        print(f"{known_failed} known failures, listed in the known-issues list")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
