#!/usr/bin/env python3
"""Run every SymbiYosys job under formal/ and report each task's result and depth."""
import argparse
import glob
import os
import re
import resource
import subprocess
import sys
import time

DONE_RE = re.compile(r"DONE \((?P<status>[A-Z]+), rc=(?P<rc>\d+)\)")
COVER_RE = re.compile(r"reached cover statement [^ ]*\.(?P<name>\w+) at .* step (?P<step>\d+)|"
                      r"Reached cover statement in step (?P<step2>\d+) at \S+ \S*?(?P<name2>\w+)$",
                      re.MULTILINE)
ELAPSED_RE = re.compile(r"Elapsed (?P<kind>clock|process) time \[H:MM:SS \(secs\)\]: \S+ \((?P<secs>\d+)\)")
BMC_STEP_RE = re.compile(r"Checking assertions in step (?P<step>\d+)|engine_\d+: (?P<frame>\d+) \+ :")


def is_workdir(path):
    """Tell a folder that sby made for a run, whose config.sby is a copy, from a job folder."""
    while path and os.path.basename(path) != "formal":
        if os.path.exists(os.path.join(path, "status.path")):
            return True
        path = os.path.dirname(path)
    return False


def sby_lines(args, cwd):
    result = subprocess.run(["sby"] + args, cwd=cwd, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"sby {' '.join(args)} failed: {result.stderr.strip()[-300:]}")
    return result.stdout.splitlines()


def task_options(job, task, cwd):
    """Return the mode, depth and engine of one task from sby's resolved configuration."""
    mode, depth, engine, section = None, None, "", None
    for line in sby_lines(["--dumpcfg", job, task] if task else ["--dumpcfg", job], cwd):
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        words = line.split()
        if section == "[options]" and len(words) == 2 and words[0] == "mode":
            mode = words[1]
        elif section == "[options]" and len(words) == 2 and words[0] == "depth":
            depth = int(words[1])
        elif section == "[engines]" and words and not engine:
            engine = " ".join(words)
    return mode, depth if depth is not None else 20, engine


def describe_depth(mode, depth, engine, log):
    if mode == "prove":
        if engine.startswith("abc"):
            return "unbounded"
        return f"unbounded, induction depth {depth}"
    if mode == "cover":
        reached = {match.group("name") or match.group("name2"):
                   int(match.group("step") or match.group("step2")) for match in COVER_RE.finditer(log)}
        listed = ", ".join(f"{name} at step {step}" for name, step in sorted(reached.items(),
                                                                           key=lambda item: item[1]))
        return f"bounded to {depth} steps" + (f", reached {listed}" if listed else "")
    steps = [int(match.group("step") or match.group("frame")) for match in BMC_STEP_RE.finditer(log)]
    checked = f", checked through step {max(steps)}" if steps else ""
    return f"bounded to {depth} steps{checked}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default="formal")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=300, help="seconds for each job")
    parser.add_argument("--all-tasks", action="store_true", help="run tasks outside the defaults too")
    parser.add_argument("--jobs", type=int, default=0, help="tasks at once in each job (0 = no limit)")
    args = parser.parse_args()
    jobs = sorted(job for job in glob.glob(os.path.join(args.root, "**", "*.sby"), recursive=True)
                  if not is_workdir(os.path.dirname(job)))
    if not jobs:
        print(f"formal: no .sby files under {args.root}")
        return 1
    os.environ["TMPDIR"] = "/tmp"

    # Start every job, each in its own folder so relative file names resolve
    running = []
    for job in jobs:
        cwd = os.path.dirname(os.path.abspath(job))
        name = os.path.splitext(os.path.relpath(job, args.root))[0]
        prefix = os.path.abspath(os.path.join(args.build, name))
        os.makedirs(os.path.dirname(prefix), exist_ok=True)
        try:
            listing = "--dumptasks" if args.all_tasks else "--dumpdefaults"
            tasks = sby_lines([listing, os.path.basename(job)], cwd) or [""]
        except RuntimeError as err:
            print(f"FAIL {job}: {err}")
            return 1
        print(f"formal {job}: tasks {', '.join(task or 'default' for task in tasks)}")
        command = ["timeout", "-k", "20", str(args.timeout), "sby", "-f", "--prefix", prefix]
        if args.jobs > 0:
            command += ["-j", str(args.jobs)]
        command += [os.path.basename(job)] + [task for task in tasks if task]
        log = open(prefix + ".log", "w", encoding="utf-8")
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT)
        running.append((job, cwd, prefix, tasks, process, log, time.monotonic()))

    # Collect each task's verdict and depth
    # A task's own log gives times since its job started, so processor time is taken per job
    failures = 0
    processor = 0.0
    for job, cwd, prefix, tasks, process, log, start in running:
        code = process.wait()
        log.close()
        seconds = time.monotonic() - start
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        job_processor = usage.ru_utime + usage.ru_stime - processor
        processor += job_processor
        killed = code in (124, 137)
        clocks = []
        for task in tasks:
            workdir = f"{prefix}_{task}" if task else prefix
            label = f"{job}:{task}" if task else job
            try:
                mode, depth, engine = task_options(os.path.basename(job), task, cwd)
            except RuntimeError as err:
                print(f"FAIL {label}: {err}")
                failures += 1
                continue
            try:
                with open(os.path.join(workdir, "logfile.txt"), encoding="utf-8") as handle:
                    text = handle.read()
            except OSError:
                text = ""
            done = DONE_RE.search(text)
            status = done.group("status") if done else ("TIMEOUT" if killed else "ERROR")
            verdict = "PASS" if status == "PASS" else "FAIL"
            failures += verdict != "PASS"
            detail = describe_depth(mode, depth, engine, text)
            times = {match.group("kind"): int(match.group("secs")) for match in ELAPSED_RE.finditer(text)}
            if "clock" in times:
                clocks.append(times["clock"])
                detail += f", done {times['clock']} s after its job started"
            print(f"{verdict} {label}: {mode} ({engine}) {status}, {detail}")
        # A job waited for after another may have ended long before, so take its wall time from its log
        wall = max(clocks) if clocks and not killed else seconds
        print(f"formal {job}: {wall:.0f} s wall, {job_processor:.0f} s processor, logs in {prefix}_*")
    print(f"formal: {processor:.0f} s of processor time in all")
    print("formal passed" if not failures else f"formal failed: {failures} tasks not proved")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
