#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or run the table.

The table (dv/mutants/mutants.tsv) lists deliberate test bugs. Each row is
applied to a copy of the repository, never to the product, and run against
the test named in the row.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from check_results import read_known  # noqa: E402
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
    (r"\(!(?=[a-z_(])", "("),
    (r" >= ", " > "),
    (r" > ", " >= "),
]

FAILED_TEST = re.compile(r"cocotb\.regression\s+\S+ failed|concurrent assertion failed")
CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|busy|count|ptr|pending|done|start)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic|end|begin|assert|assume|cover|a_)")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, encoding="utf-8") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", encoding="utf-8", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the\n")
        handle.write("# repository and run against the named test. Drawn by scripts/mutants.py.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def candidates(paths):
    control, data = [], []
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, start=1):
                if SKIP.match(text) or "rst_n" in text or not any(re.search(op, text) for op, _ in OPERATORS):
                    continue
                entry = f"{os.path.relpath(path, ROOT)}:{number}"
                (control if CONTROL_WORDS.search(text) else data).append(entry)
    return control, data


def shuffled(entries, seed):
    """Shuffle with shuf, seeded so a draw can be repeated."""
    source = subprocess.run(
        ["openssl", "enc", "-aes-128-ctr", "-pass", f"pass:{seed}", "-nosalt"],
        input=b"\0" * 4096, capture_output=True, check=True).stdout
    source_path = os.path.join(ROOT, "build", "mutants", f"random-{seed}")
    os.makedirs(os.path.dirname(source_path), exist_ok=True)
    with open(source_path, "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", f"--random-source={source_path}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = [os.path.join(ROOT, name) for name in args.files]
    control, data = candidates(files)
    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
    if args.kind:
        wanted = {kind: (args.count if kind == args.kind else 0) for kind in wanted}
    next_id = max([int(row["id"]) for row in rows] + [int(args.first_id) - 1]) + 1
    for kind, pool in (("control", control), ("data", data)):
        for entry in shuffled(pool, f"{args.unit}-{kind}-{args.seed}"):
            if wanted[kind] == 0:
                break
            path, number = entry.rsplit(":", 1)
            if (path, number) in taken:
                continue
            with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
                old = handle.read().splitlines()[int(number) - 1]
            new = mutate(old)
            if new is None:
                continue
            rows.append({"id": str(next_id), "unit": args.unit, "kind": kind, "file": path,
                         "line": number, "old": old.strip(), "new": new.strip(), "test": args.test})
            print(f"drew {next_id}: {path}:{number} ({kind})")
            next_id += 1
            wanted[kind] -= 1
    write_table(rows)


def known_failures():
    """Known failures by name, from the known-issues list of the tests."""
    return read_known(os.path.join(ROOT, "dv", "known_failures.txt"))


def first_failure(sim_log):
    """True once the simulator's log reports a failed test."""
    try:
        with open(sim_log, encoding="utf-8", errors="replace") as handle:
            return any(FAILED_TEST.search(line) for line in handle)
    except OSError:
        return False


def skip_in_copy(build):
    """Leave out of a copy the history, caches and every build folder, this run's included"""
    own = os.path.relpath(os.path.abspath(build), ROOT).split(os.sep)[0]

    def skip(folder, names):
        left_out = {name for name in names if name in (".git", "__pycache__")}
        if os.path.abspath(folder) == ROOT:
            left_out |= {name for name in names if name.startswith("build") or name == own}
        return left_out

    return skip


def run_one(row, build):
    copy = os.path.join(build, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=skip_in_copy(build))
    path = os.path.join(copy, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that only moved: the same text nearest to where it was
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return "line gone"
        index = min(matches, key=lambda number: abs(number - index))
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    # Run in a process group of its own, so a time-out ends the simulator too
    # Drop the calling make's flags, whose variables (BUILD among them) would reach the copy
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    process = subprocess.Popen(["make", "--no-print-directory", "BUILD=build", f"test-{row['test']}"],
                               cwd=copy, env=environment, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    # Stop at the first failed test, which already catches the fault
    sim_log = os.path.join(copy, "build", "test", row["test"], "sim.log")
    deadline = time.monotonic() + 900
    try:
        while True:
            try:
                log, _ = process.communicate(timeout=5)
                break
            except subprocess.TimeoutExpired:
                if first_failure(sim_log):
                    os.killpg(process.pid, signal.SIGKILL)
                    process.communicate()
                    return "killed"
                if time.monotonic() > deadline:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.communicate()
                    return "wall-clock timeout"
    except BaseException:
        # End the copy's simulator with this run, since it runs in a session of its own
        os.killpg(process.pid, signal.SIGKILL)
        raise
    result = process
    results = os.path.join(copy, "build", "test", row["test"], "results.xml")
    if not os.path.exists(results):
        return "no build"
    if result.returncode != 0 and re.search(r"\b[1-9]\d* failed", log):
        return "killed"
    return "survived"


def read_waivers():
    waived = {}
    waiver_file = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
    if os.path.exists(waiver_file):
        with open(waiver_file, encoding="utf-8") as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, reason = line.rstrip("\n").split("\t", 1)
                    waived[ident] = reason
    return waived


def outcome_path(build, ident):
    return os.path.join(build, f"{ident}.result")


def run_and_record(row, build):
    """Run one row and keep its outcome beside its copy"""
    os.makedirs(build, exist_ok=True)
    started = time.monotonic()
    result = run_one(row, build)
    with open(outcome_path(build, row["id"]), "w", encoding="utf-8") as handle:
        handle.write(result + "\n")
    return result, time.monotonic() - started


def selected(args):
    rows = read_table()
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    return rows


def one(args):
    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        print(f"no mutant {args.id} in the table")
        return 1
    row = rows[0]
    waived = read_waivers()
    signal.signal(signal.SIGTERM, lambda *_: sys.exit(143))
    print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} against {row['test']}", flush=True)
    result, seconds = run_and_record(row, args.build)
    note = f" (waived: {waived[row['id']]})" if row["id"] in waived and result == "survived" else ""
    print(f"mutant {row['id']} -> {result}{note} in {seconds:.0f} s")
    return 0 if result == "killed" or note else 1


def report(args):
    """Read every selected row's outcome and give the verdict"""
    rows = selected(args)
    if not rows:
        print("no mutants in the table for this selection")
        return 1
    waived = read_waivers()
    outcome = {}
    for row in rows:
        try:
            with open(outcome_path(args.build, row["id"]), encoding="utf-8") as handle:
                outcome[row["id"]] = handle.read().strip() or "no outcome"
        except OSError:
            outcome[row["id"]] = "not run"
        result = outcome[row["id"]]
        note = f" (waived: {waived[row['id']]})" if row["id"] in waived and result == "survived" else ""
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} -> {result}{note}")
    killed = sum(1 for result in outcome.values() if result == "killed")
    known = known_failures()
    bad = [ident for ident, result in outcome.items()
           if result != "killed" and not (result == "survived" and ident in waived)]
    listed = [ident for ident in bad if f"mutant.{ident}" in known]
    for ident in listed:
        print(f"KNOWN mutant {ident}: {known['mutant.' + ident]}")
    failed = len(bad) - len(listed)
    if listed:
        print(f"{len(listed)} known failures, listed in the known-issues list")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def run(args):
    """Run the selected rows side by side, then report"""
    rows = selected(args)
    for row in rows:
        try:
            os.remove(outcome_path(args.build, row["id"]))
        except OSError:
            pass
    workers = int(os.environ.get("MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 2)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(run_and_record, row, args.build): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result, seconds = future.result()
            print(f"mutant {row['id']} -> {result} in {seconds:.0f} s", flush=True)
    return report(args)


def ids(_args):
    for row in read_table():
        print(row["id"])
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("test")
    draw_parser.add_argument("files", nargs="+", help="RTL files of the unit")
    draw_parser.add_argument("--count", type=int, default=3)
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--kind", choices=["control", "data"], help="draw only this kind")
    draw_parser.add_argument("--first-id", default="1", help="lowest id to give, above every id ever used")
    build = os.path.join(ROOT, "build", "mutants")
    run_parser = sub.add_parser("run", help="run the rows side by side, then report")
    run_parser.add_argument("unit", nargs="*")
    run_parser.add_argument("--build", default=build)
    one_parser = sub.add_parser("one", help="run one row")
    one_parser.add_argument("id")
    one_parser.add_argument("--build", default=build)
    report_parser = sub.add_parser("report", help="read the outcome of every row")
    report_parser.add_argument("unit", nargs="*")
    report_parser.add_argument("--build", default=build)
    sub.add_parser("ids", help="list the row ids")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return {"run": run, "one": one, "report": report, "ids": ids}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
