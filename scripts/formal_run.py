#!/usr/bin/env python3
"""Run every SymbiYosys task under formal/ and report each one's result, depth and times."""
import argparse
import glob
import os
import re
import select
import shlex
import signal
import subprocess
import sys
import time

DONE_RE = re.compile(r"DONE \((?P<status>[A-Z]+), rc=(?P<rc>\d+)\)")
COVER_RE = re.compile(r"reached cover statement [^ ]*\.(?P<name>\w+) at .* step (?P<step>\d+)|"
                      r"Reached cover statement in step (?P<step2>\d+) at \S+ \S*?(?P<name2>\w+)$",
                      re.MULTILINE)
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


class Slots:
    """Task slots: one of our own, plus tokens from the jobserver of make when there is one."""

    def __init__(self, limit):
        self.limit = limit
        self.read_fd = self.write_fd = None
        self.tokens = []
        self.own_free = True
        for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
            if not flag.startswith("--jobserver-auth="):
                continue
            auth = flag.split("=", 1)[1]
            try:
                if auth.startswith("fifo:"):
                    self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
                else:
                    read_fd, write_fd = (int(word) for word in auth.split(","))
                    os.fstat(read_fd)
                    os.fstat(write_fd)
                    self.read_fd, self.write_fd = read_fd, write_fd
            except (OSError, ValueError):
                self.read_fd = self.write_fd = None

    def describe(self):
        if self.read_fd is None:
            return f"at most {self.limit} tasks at once"
        cap = f", at most {self.limit}" if self.limit else ""
        return f"tasks at once as make's jobserver allows{cap}"

    def take(self, running):
        """Return a slot for one more task, or None when none is free."""
        if self.limit and running >= self.limit:
            return None
        if self.own_free:
            self.own_free = False
            return "own"
        if self.read_fd is None:
            return "local"

        # Poll before reading, because the descriptor may be shared with make and must stay blocking
        if not select.select([self.read_fd], [], [], 0)[0]:
            return None
        try:
            token = os.read(self.read_fd, 1)
        except (BlockingIOError, InterruptedError):
            return None
        if not token:
            return None
        self.tokens.append(token)
        return token

    def give(self, slot):
        if slot == "own":
            self.own_free = True
        elif slot != "local":
            self.tokens.remove(slot)
            os.write(self.write_fd, slot)

    def release_all(self):
        while self.tokens:
            os.write(self.write_fd, self.tokens.pop())


def list_tasks(root, all_tasks):
    """Return (job file, folder, task) for every task, alternating between the jobs."""
    jobs = sorted(job for job in glob.glob(os.path.join(root, "**", "*.sby"), recursive=True)
                  if not is_workdir(os.path.dirname(job)))
    per_job = []
    for job in jobs:
        cwd = os.path.dirname(os.path.abspath(job))
        listing = "--dumptasks" if all_tasks else "--dumpdefaults"
        tasks = sby_lines([listing, os.path.basename(job)], cwd) or [""]
        print(f"formal {job}: tasks {', '.join(task or 'default' for task in tasks)}")
        per_job.append([(job, cwd, task) for task in tasks])
    order = []
    while any(per_job):
        for tasks in per_job:
            if tasks:
                order.append(tasks.pop(0))
    return order


def report(entry, root, build):
    """Print one finished task's verdict and return True if it passed."""
    job, cwd, task = entry["task"]
    name = os.path.splitext(os.path.relpath(job, root))[0]
    label = f"{job}:{task}" if task else job
    workdir = os.path.join(build, f"{name}_{task}" if task else name)
    try:
        mode, depth, engine = task_options(os.path.basename(job), task, cwd)
    except RuntimeError as err:
        print(f"FAIL {label}: {err}")
        return False
    try:
        with open(os.path.join(workdir, "logfile.txt"), encoding="utf-8") as handle:
            text = handle.read()
    except OSError:
        text = ""
    done = DONE_RE.search(text)
    if entry["code"] in (124, 137):
        status = "TIMEOUT"
    else:
        status = done.group("status") if done else "ERROR"
    verdict = "PASS" if status == "PASS" and entry["code"] == 0 else "FAIL"
    detail = describe_depth(mode, depth, engine, text)

    # A stopped task's solver is not waited for, so its processor time is lost
    if status == "TIMEOUT":
        used = "processor time not counted"
    else:
        used = f"{entry['processor']:.0f} s processor"
    print(f"{verdict} {label}: {mode} ({engine}) {status}, {detail}, "
          f"{entry['wall']:.0f} s wall, {used}", flush=True)
    return verdict == "PASS"


def read_known(root):
    """Tasks that fail on the current design, by label, with their reasons."""
    known = {}
    path = os.path.join(root, "known_failures.txt")
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                label, _, reason = line.partition(" ")
                known[label] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default="formal")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=1200, help="seconds for each task")
    parser.add_argument("--all-tasks", action="store_true", help="run tasks outside the defaults too")
    parser.add_argument("--jobs", type=int, default=0, help="tasks at once (0 = as many as cores)")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    try:
        tasks = list_tasks(args.root, args.all_tasks)
    except RuntimeError as err:
        print(f"formal: {err}")
        return 1
    if not tasks:
        print(f"formal: no .sby files under {args.root}")
        return 1

    # Each task is a run of sby of its own, so it takes exactly one slot and its times are its own
    environment = dict(os.environ, TMPDIR="/tmp")
    environment.pop("MAKEFLAGS", None)
    environment.pop("MFLAGS", None)
    limit = args.jobs
    slots = Slots(limit)
    if not limit and slots.read_fd is None:
        limit = slots.limit = len(os.sched_getaffinity(0))
    print(f"formal: {len(tasks)} tasks, {slots.describe()}, {args.timeout} s limit on each", flush=True)

    signal.signal(signal.SIGTERM, lambda *_: sys.exit(143))
    pending = list(tasks)
    running = {}
    finished = []
    start = time.monotonic()
    processor = 0.0
    try:
        while pending or running:
            # Start what the free slots allow
            while pending:
                slot = slots.take(len(running))
                if slot is None:
                    break
                job, cwd, task = pending.pop(0)
                name = os.path.splitext(os.path.relpath(job, args.root))[0]
                prefix = os.path.join(build, name)
                os.makedirs(os.path.dirname(prefix), exist_ok=True)
                workdir = f"{prefix}_{task}" if task else prefix

                # Name the work folder, because tasks of one job started with a shared prefix
                # would race on the job's shared status database
                command = ["timeout", "-k", "20", str(args.timeout), "sby", "-f", "-j", "1",
                           "-d", workdir, os.path.basename(job)] + ([task] if task else [])
                with open(workdir + ".log", "w", encoding="utf-8") as log:
                    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                               env=environment)
                label = f"{job}:{task}" if task else job
                print(f"formal: started {label}", flush=True)
                running[process.pid] = {"task": (job, cwd, task), "slot": slot, "process": process,
                                        "start": time.monotonic()}

            # Collect every task that has ended
            ended = False
            for pid in list(running):
                got, status, usage = os.wait4(pid, os.WNOHANG)
                if got == 0:
                    continue
                entry = running.pop(pid)
                slots.give(entry["slot"])
                entry["code"] = os.waitstatus_to_exitcode(status)
                entry["process"].returncode = entry["code"]
                entry["wall"] = time.monotonic() - entry["start"]
                entry["processor"] = usage.ru_utime + usage.ru_stime
                if entry["code"] not in (124, 137):
                    processor += entry["processor"]
                entry["passed"] = report(entry, args.root, build)
                finished.append(entry)
                ended = True
            if not ended:
                time.sleep(0.5)
    finally:
        for entry in running.values():
            entry["process"].terminate()
        slots.release_all()

    # Report the listed failures without counting them, as the test report does
    known = read_known(args.root)
    failures = 0
    for entry in finished:
        job, _, task = entry["task"]
        label = f"{job}:{task}" if task else job
        # Only a task that ran to a failed verdict counts as listed, never an error or time-out
        if not entry["passed"] and label in known and entry["code"] == 2:
            print(f"KNOWN {label}: {known[label]}")
        elif not entry["passed"]:
            failures += 1
    stopped = sum(entry["code"] in (124, 137) for entry in finished)
    counted = f", not counting {stopped} stopped tasks" if stopped else ""
    print(f"formal: {len(finished)} tasks in {time.monotonic() - start:.0f} s wall, "
          f"{processor:.0f} s of processor time in all{counted}")
    print("formal passed" if not failures else f"formal failed: {failures} tasks not proved")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
