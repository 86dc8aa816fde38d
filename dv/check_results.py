#!/usr/bin/env python3
"""Read cocotb results files and fail on anything that did not pass."""
import argparse
import sys
import xml.etree.ElementTree as ET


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results", nargs="+")
    parser.add_argument("--sim-rc", type=int, default=0)
    parser.add_argument("--known", default=None, help="known-failure list")
    args = parser.parse_args()
    known = read_known(args.known) if args.known else {}
    passed = failed = known_failed = 0
    for path in args.results:
        try:
            root = ET.parse(path).getroot()
        except (OSError, ET.ParseError) as err:
            print(f"cannot read {path}: {err}")
            failed += 1
            continue
        cases = list(root.iter("testcase"))
        if not cases:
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
    if args.sim_rc != 0:
        print(f"simulator exited {args.sim_rc}")
        failed += 1
    if known_failed:
        print(f"{known_failed} known failures, listed in the known-issues list")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
