#!/usr/bin/env python3
"""Expand a file list with nested -F and -f entries into plain paths."""
import os
import sys


def expand(path, relative, seen):
    base = os.path.dirname(os.path.abspath(path)) if relative else os.getcwd()
    out = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("//", 1)[0].strip()
            if not line:
                continue
            if line.startswith(("-F ", "-f ")):
                option, name = line.split(None, 1)
                nested = os.path.normpath(os.path.join(base, name))
                out += expand(nested, option == "-F", seen)
                continue
            name = os.path.normpath(os.path.join(base, line))
            if name not in seen:
                seen.add(name)
                out.append(name)
    return out


def main():
    seen = set()
    files = []
    for path in sys.argv[1:]:
        files += expand(path, True, seen)
    for name in files:
        if not os.path.exists(name):
            sys.exit(f"missing file in list: {name}")
        print(name)


if __name__ == "__main__":
    main()
