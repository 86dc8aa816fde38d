"""Poppy's log, read into the run-time and elaboration errors it reports."""
import re

# Run-time $error, $fatal and failed assertions name their source line, then the time and scope
RUNTIME = re.compile(r"^(?P<severity>ERROR|FATAL): (?P<path>[^:\s]+):(?P<line>\d+): (?P<text>.*)$")
WHERE = re.compile(r"^\s+Time: (?P<time>\S+)\s+Scope: (?P<scope>\S+)")

# Elaboration and compile errors, elaboration-time $error included
ELABORATION = re.compile(r"^(?P<path>[^:\s]+):(?P<line>\d+): error: (?P<text>.*)$")


def read(path):
    """Run-time and elaboration errors of one log, each a dict of path, line and text

    A run-time error also carries its severity, time and scope where the log gives them.
    """
    runtime, elaboration = [], []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            text = text.rstrip("\n")
            # Take the log's other output on the same line as an error that follows it
            start = max(text.find("ERROR: "), text.find("FATAL: "))
            if start > 0:
                text = text[start:]
            found = RUNTIME.match(text)
            if found:
                runtime.append({**found.groupdict(), "time": None, "scope": None})
                continue
            found = WHERE.match(text)
            if found and runtime and runtime[-1]["time"] is None:
                runtime[-1].update(found.groupdict())
                continue
            found = ELABORATION.match(text)
            if found:
                elaboration.append(found.groupdict())
    return runtime, elaboration
