#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or run the table.

The table (dv/mutants/mutants.tsv) lists deliberate test bugs. Each row is
applied to a copy of the repository, never to the product, and run against
the test named in the row. A row counts as killed only when a check fails:
a test's own assertion, a bound checker's assertion or the cycle watchdog.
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
import xml.etree.ElementTree as ET

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "tools"))
from check_results import read_known  # noqa: E402
import sim_log  # noqa: E402

TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
CHECKERS = os.path.join("rtl", "checkers")
WALL_CLOCK_LIMIT_S = 900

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

# Exception types of a failed check: a test's or scoreboard's assertion, and the watchdog's
# time-out in simulated time (also raised by a test's own bounded wait)
CHECK_FAILURES = {"AssertionError", "SimTimeoutError"}

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|busy|count|ptr|pending|done|start)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic|end|begin|assert|assume|cover|a_)")
SIM_EXIT = re.compile(r"^simulator exited (\d+)", re.MULTILINE)

# cocotb's log of a failed test, followed by its traceback, whose last line at the traceback's
# own indent names the exception
TEST_FAILED = re.compile(r"cocotb\.regression\s+(?P<name>\S+) failed")
EXCEPTION = re.compile(r"^(?P<type>[A-Za-z_][\w.]*)(?::|$)")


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


def parse_ranges(text):
    """Line ranges such as 10-20,31-40, or None for every line"""
    if not text:
        return None
    ranges = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        ranges.append((int(first), int(last or first)))
    return ranges


def candidates(paths, ranges=None):
    control, data = [], []
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, start=1):
                if ranges and not any(first <= number <= last for first, last in ranges):
                    continue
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
    control, data = candidates(files, parse_ranges(args.lines))
    print(f"{len(control)} control and {len(data)} data lines to draw from", flush=True)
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
    if any(wanted.values()):
        print(f"too few lines to draw from: {wanted['control']} control and {wanted['data']} data rows short")
        return 1
    write_table(rows)
    return 0


def known_failures():
    """Known failures by name, from the known-issues list of the tests."""
    return read_known(os.path.join(ROOT, "dv", "known_failures.txt"))


def place(row, root):
    """Where the row's old text stands in the tree at root: (index, None, None), or None with
    a status and the reason"""
    path = os.path.join(root, row["file"])
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
    except OSError:
        return None, "line gone", "its file is gone"
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index, None, None
    moved = [str(number + 1) for number, text in enumerate(lines) if text.strip() == row["old"]]
    if moved:
        return None, "off its line", f"the old text is at line {', '.join(moved)}, not {row['line']}"
    return None, "line gone", f"no line of {row['file']} holds the old text"


def checker_failures(build_folder, copy):
    """Run-time errors that a bound checker reported, and other run-time and elaboration errors"""
    log = os.path.join(build_folder, "sim.log")
    try:
        runtime, elaboration = sim_log.read(log)
    except OSError:
        return [], [], []
    checkers = os.path.join(os.path.abspath(copy), CHECKERS) + os.sep
    ours, others = [], []
    for error in runtime:
        source = os.path.normpath(os.path.join(os.path.abspath(build_folder), error["path"]))
        (ours if source.startswith(checkers) else others).append(error)
    return ours, others, elaboration


def test_failures(results, known):
    """Failed tests of a results file, split into failed checks and other failures

    Returns (checks, others, count), or None when the file cannot be read. A known
    failure, which fails without the mutant as well, is neither.
    """
    try:
        root = ET.parse(results).getroot()
    except (OSError, ET.ParseError):
        return None
    checks, others, count = [], [], 0
    for case in root.iter("testcase"):
        count += 1
        name = f"{case.get('classname')}.{case.get('name')}"
        for tag in ("failure", "error"):
            element = case.find(tag)
            if element is None or name in known:
                continue
            kind = element.get("type") or f"{tag} without an exception"
            (checks if kind in CHECK_FAILURES else others).append(f"{name} ({kind})")
    return checks, others, count


def checks_in_log(build_folder, known):
    """Tests that the log shows failed by a check, read while the suite still runs"""
    try:
        with open(os.path.join(build_folder, "sim.log"), encoding="utf-8", errors="replace") as handle:
            lines = handle.read().split("\n")
    except OSError:
        return []
    found = []
    for number, text in enumerate(lines):
        failed = TEST_FAILED.search(text)
        if not failed or failed.group("name") in known:
            continue

        # Read the traceback up to the next line of the log that starts unindented
        block = []
        for follow in lines[number + 1:]:
            if not follow.startswith(" "):
                break
            block.append(follow)
        # A time-out is logged as its exception line alone, with no traceback above it
        if not block:
            continue
        indent = len(block[0]) - len(block[0].lstrip())
        kinds = []
        for line in block:
            if len(line) - len(line.lstrip()) != indent:
                continue
            exception = EXCEPTION.match(line.strip())
            if exception and not line.strip().startswith("Traceback"):
                kinds.append(exception.group("type").rsplit(".", 1)[-1])
        if kinds and kinds[-1] in CHECK_FAILURES:
            found.append(f"{failed.group('name')} ({kinds[-1]})")
    return found


def describe(errors):
    first = errors[0]
    where = f"{os.path.basename(first['path'])}:{first['line']}"
    more = f" and {len(errors) - 1} more" if len(errors) > 1 else ""
    return f"{where} {first['text'][:80]}{more}"


def classify(copy, row, log):
    """Outcome of a finished run of the row's test in its copy, as (status, detail)"""
    build_folder = os.path.join(copy, "build", "test", row["test"])
    ours, others, elaboration = checker_failures(build_folder, copy)
    if ours:
        return "killed", f"checker assertion {describe(ours)}"
    results = os.path.join(build_folder, "results.xml")
    failures = test_failures(results, known_failures()) if os.path.exists(results) else None
    if failures is None:
        if elaboration:
            return "no build", describe(elaboration)
        return "not killed by a check", "no readable results file"
    checks, other_tests, count = failures
    if checks:
        return "killed", f"failed check in {', '.join(checks[:3])}"
    reasons = []
    if count == 0:
        reasons.append("no test ran")
    if other_tests:
        reasons.append(f"tests stopped without a failed check: {', '.join(other_tests[:3])}")
    if others:
        reasons.append(f"run-time error outside the checkers: {describe(others)}")
    exit_code = SIM_EXIT.search(log or "")
    if exit_code and not others:
        reasons.append(f"the simulator exited {exit_code.group(1)}")
    if reasons:
        return "not killed by a check", "; ".join(reasons)
    return "survived", ""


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
    index, status, detail = place(row, ROOT)
    if index is None:
        return status, detail
    copy = os.path.join(build, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=skip_in_copy(build))

    # Apply the fault to the copy
    path = os.path.join(copy, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))

    # Run in a process group of its own, so a time-out ends the simulator too. Drop the
    # calling make's flags, whose variables (BUILD among them) would reach the copy.
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    process = subprocess.Popen(["make", "--no-print-directory", "BUILD=build", f"test-{row['test']}"],
                               cwd=copy, env=environment, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)

    # Stop at the first failed check, which already kills the row. The results file is
    # written only when the suite ends, so a failed test is read from the log until then.
    build_folder = os.path.join(copy, "build", "test", row["test"])
    known = known_failures()
    deadline = time.monotonic() + WALL_CLOCK_LIMIT_S
    try:
        while True:
            try:
                log, _ = process.communicate(timeout=5)
                break
            except subprocess.TimeoutExpired:
                ours, _, _ = checker_failures(build_folder, copy)
                if ours:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.communicate()
                    return "killed", f"checker assertion {describe(ours)}"
                checks = checks_in_log(build_folder, known)
                if checks:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.communicate()
                    return "killed", f"failed check in {', '.join(checks[:3])}"
                if time.monotonic() > deadline:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.communicate()
                    return "not killed by a check", f"wall-clock time-out after {WALL_CLOCK_LIMIT_S} s"
    except BaseException:
        # End the copy's simulator with this run, since it runs in a session of its own
        os.killpg(process.pid, signal.SIGKILL)
        raise
    with open(os.path.join(copy, "run.log"), "w", encoding="utf-8") as handle:
        handle.write(log)
    return classify(copy, row, log)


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
    """Run one row and keep its outcome beside its copy, as status and detail on one line"""
    os.makedirs(build, exist_ok=True)
    started = time.monotonic()
    status, detail = run_one(row, build)
    with open(outcome_path(build, row["id"]), "w", encoding="utf-8") as handle:
        handle.write(f"{status}\t{detail}\n")
    return status, detail, time.monotonic() - started


def read_outcome(build, ident):
    try:
        with open(outcome_path(build, ident), encoding="utf-8") as handle:
            text = handle.read().strip()
    except OSError:
        return "not run", ""
    status, _, detail = text.partition("\t")
    return status or "no outcome", detail


def passes(ident, status, waived):
    return status == "killed" or (status == "survived" and ident in waived)


def line_text(row, status, detail, waived):
    note = f" (waived: {waived[row['id']]})" if row["id"] in waived and status == "survived" else ""
    reason = f" ({detail})" if detail else ""
    return f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} -> {status}{reason}{note}"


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
    status, detail, seconds = run_and_record(row, args.build)
    print(f"{line_text(row, status, detail, waived)} in {seconds:.0f} s")
    return 0 if passes(row["id"], status, waived) else 1


def check(args):
    """Check that every selected row's old text stands on its line"""
    rows = selected(args)
    faults = 0
    for row in rows:
        index, status, detail = place(row, ROOT)
        if index is None:
            print(f"FAIL mutant {row['id']}: {status}, {detail}")
            faults += 1
    print(f"{len(rows) - faults} rows on their lines, {faults} not")
    return 1 if faults or not rows else 0


def report(args):
    """Read every selected row's outcome and give the verdict"""
    rows = selected(args)
    if not rows:
        print("no mutants in the table for this selection")
        return 1
    waived = read_waivers()
    outcome = {}
    for row in rows:
        status, detail = read_outcome(args.build, row["id"])
        outcome[row["id"]] = status
        print(line_text(row, status, detail, waived))
    killed = sum(1 for status in outcome.values() if status == "killed")
    known = known_failures()
    bad = [ident for ident, status in outcome.items() if not passes(ident, status, waived)]
    listed = [ident for ident in bad if f"mutant.{ident}" in known]
    for ident in listed:
        print(f"KNOWN mutant {ident}: {known['mutant.' + ident]}")
    failed = len(bad) - len(listed)
    if listed:
        print(f"{len(listed)} known failures, listed in the known-issues list")
    print(f"{killed} killed by a check, {len(outcome) - killed - len(bad)} waived, {failed} failed")
    off_line = check(args)
    return 1 if failed or off_line else 0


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
            status, detail, seconds = future.result()
            reason = f" ({detail})" if detail else ""
            print(f"mutant {row['id']} -> {status}{reason} in {seconds:.0f} s", flush=True)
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
    draw_parser.add_argument("--lines", help="draw only from these line ranges, such as 10-20,31-40")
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
    check_parser = sub.add_parser("check", help="check that every row stands on its line")
    check_parser.add_argument("unit", nargs="*")
    sub.add_parser("ids", help="list the row ids")
    args = parser.parse_args()
    commands = {"draw": draw, "run": run, "one": one, "report": report, "check": check, "ids": ids}
    return commands[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
