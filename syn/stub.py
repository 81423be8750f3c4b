#!/usr/bin/env python3
"""Write port-only stubs of black-box modules and print the file list that uses them."""

import argparse
import os
import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\b")
MODULE = re.compile(r"^\s*module\s+(\w+)")


def stub_text(path, module):
    # Keep the module up to its last port declaration, so its ports elaborate as before
    with open(path) as handle:
        lines = handle.readlines()
    start = None
    last_port = None
    in_function = False
    for number, line in enumerate(lines):
        match = MODULE.match(line)
        if match:
            if start is not None:
                break
            if match.group(1) == module:
                start = number
            continue
        if start is not None:
            if re.match(r"^\s*endmodule\b", line):
                break
            # Skip the arguments of functions and tasks
            if re.match(r"^\s*(function|task)\b", line):
                in_function = True
            elif re.match(r"^\s*(endfunction|endtask)\b", line):
                in_function = False
            elif not in_function and PORT.match(line) and line.rstrip().endswith(";"):
                last_port = number
    if start is None or last_port is None:
        sys.exit("stub: no module %s with port declarations in %s" % (module, path))
    return "".join(lines[start : last_port + 1]) + "\nendmodule\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder of the stubs")
    parser.add_argument("--module", action="append", required=True, dest="modules")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    # Find the file of each module
    owner = {}
    for path in args.files:
        with open(path) as handle:
            for line in handle:
                match = MODULE.match(line)
                if match:
                    owner[match.group(1)] = path
    os.makedirs(args.out, exist_ok=True)
    replaced = {}
    for module in args.modules:
        if module not in owner:
            sys.exit("stub: module %s is in none of the files" % module)
        path = owner[module]
        with open(path) as handle:
            if sum(1 for line in handle if MODULE.match(line)) != 1:
                sys.exit("stub: %s holds more than one module" % path)
        stub = os.path.join(os.path.abspath(args.out), os.path.basename(path))
        with open(stub, "w") as handle:
            handle.write(stub_text(path, module))
        replaced[path] = stub
        print("stub: %s reads the ports of %s only" % (module, os.path.basename(path)), file=sys.stderr)
    print(" ".join(replaced.get(path, path) for path in args.files))
    return 0


if __name__ == "__main__":
    sys.exit(main())
