"""Test shards of a suite"""
import os
import re
import statistics
import sys

TIMES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "test_times.txt")
COLLECTED = "collected.txt"
HEADER = re.compile(r"^# suite (?P<suite>\S+) shard (?P<index>\d+) of (?P<count>\d+)$")


def read_times(path=TIMES):
    times = {}
    try:
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) == 2:
                    times[words[0]] = float(words[1])
    except OSError:
        pass
    return times


def deal(names, count, times):
    """Share of every name, longest first to the lightest share, ties to the lowest

    A test with no time yet counts as the median of the others.
    """
    known = [times[name] for name in names if name in times]
    default = statistics.median(known) if known else 1.0
    weight = {name: times.get(name, default) for name in names}
    loads = [0.0] * count
    share = {}
    for name in sorted(names, key=lambda name: (-weight[name], name)):
        index = min(range(count), key=lambda index: (loads[index], index))
        share[name] = index
        loads[index] += weight[name]
    return share


def read_collected(path):
    """Suite, shard index, shard count and the whole deal from a collected list"""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    match = HEADER.match(lines[0]) if lines else None
    if not match:
        raise ValueError(f"{path}: no shard header")
    share = {}
    for line in lines[1:]:
        name, index = line.split()
        share[name] = int(index)
    return match.group("suite"), int(match.group("index")), int(match.group("count")), share


def parse_shard(text):
    index, _, count = text.partition("/")
    index, count = int(index), int(count)
    if not 0 <= index < count:
        raise ValueError(f"SWR_SHARD={text}: the index must be below the count")
    return index, count


def install(setting):
    """Keep only share K of N of the suite in this simulator process

    Every shard collects the whole suite and deals it the same way, so the
    deal follows the suite without a list. Each shard writes the whole deal
    beside its results, from which dv/check_results.py tells that every test
    ran exactly once.
    """
    from cocotb import regression  # noqa: PLC0415

    index, count = parse_shard(setting)
    manager = regression.RegressionManager
    register, start = manager.register_test, manager.start_regression
    collected = []

    def register_and_note(self, test):
        collected.append(test.fullname)
        register(self, test)

    def start_share(self):
        share = deal(collected, count, read_times())
        suite = collected[0].split(".", 1)[0] if collected else "none"
        with open(COLLECTED, "w", encoding="utf-8") as handle:
            handle.write(f"# suite {suite} shard {index} of {count}\n")
            for name in collected:
                handle.write(f"{name} {share[name]}\n")
        mine = [name for name in collected if share[name] == index]
        print(f"shard {index} of {count}: {len(mine)} of {len(collected)} tests", flush=True)

        # Match nothing rather than everything when the share is empty
        if mine:
            self.add_filters("^(" + "|".join(re.escape(name) for name in mine) + ")$")
        else:
            self.add_filters("(?!)")
        start(self)

    manager.register_test = register_and_note
    manager.start_regression = start_share


def update(paths):
    """Rewrite the test times from results files, keeping tests not in them

    usage: python3 dv/shard.py RESULTS.xml...
    """
    import xml.etree.ElementTree as ET  # noqa: PLC0415

    times = read_times()
    for path in paths:
        for case in ET.parse(path).getroot().iter("testcase"):
            times[f"{case.get('classname')}.{case.get('name')}"] = float(case.get("time", 0))
    with open(TIMES, "w", encoding="utf-8") as handle:
        handle.write("# Seconds each test took on the simulator, used only to balance shards\n")
        for name in sorted(times):
            handle.write(f"{name} {times[name]:.1f}\n")
    print(f"{len(times)} test times in {TIMES}")


# Hook the regression only when the simulator loads this as a test module
if __name__ == "__main__":
    update(sys.argv[1:])
elif os.environ.get("SWR_SHARD") and getattr(sys.modules.get("cocotb"), "is_simulation", False):
    install(os.environ["SWR_SHARD"])
