#!/usr/bin/env python3
"""Drop the parameters of black-box instances from an RTLIL file."""

import re
import sys


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: strip_params.py RTLIL MODULE...")
    path = sys.argv[1]
    modules = set(sys.argv[2:])
    with open(path) as handle:
        lines = handle.readlines()

    # Skip the parameter lines of every cell of a listed type
    out = []
    inside = False
    stripped = {}
    for line in lines:
        cell = re.match(r"^\s*cell\s+\\(\S+)\s+(\S+)", line)
        if cell:
            inside = cell.group(1) in modules
            if inside:
                stripped[cell.group(2)] = 0
                name = cell.group(2)
        elif re.match(r"^\s*end\s*$", line):
            inside = False
        elif inside and re.match(r"^\s*parameter\s", line):
            stripped[name] += 1
            continue
        out.append(line)

    with open(path, "w") as handle:
        handle.writelines(out)
    if not stripped:
        sys.exit("strip_params: no instance of %s found" % " ".join(sorted(modules)))
    for name, count in sorted(stripped.items()):
        print("strip_params: %s: %d parameters dropped" % (name, count))


if __name__ == "__main__":
    main()
