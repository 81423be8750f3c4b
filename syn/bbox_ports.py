#!/usr/bin/env python3
"""Strip the parameters of black-box instances from an RTLIL file and list their ports.

Instances of one module with different parameters become cell types of their
own (module__v1, module__v2, ...), because a timing abstract gives each cell
type one set of port widths. The widths and the instance count of every cell
type are written to a JSON file for the abstracts and the cell count.
"""

import json
import re
import sys


def split_sigspec(text):
    # Split a sigspec into its parts, with the braces of concatenations as parts
    return re.findall(r"\{|\}|[\\$]\S+(?:\s+\[\d+(?::\d+)?\])?|-?\d+'[01xzm-]*|-?\d+", text)


def sigspec_width(text, wires):
    width = 0
    for part in split_sigspec(text):
        if part in "{}":
            continue
        const = re.match(r"^-?(\d+)'", part)
        if const:
            width += int(const.group(1))
            continue
        if re.match(r"^-?\d+$", part):
            width += 32
            continue
        select = re.match(r"^(\S+)\s+\[(\d+)(?::(\d+))?\]$", part)
        if select:
            high, low = int(select.group(2)), select.group(3)
            width += 1 if low is None else high - int(low) + 1
            continue
        if part not in wires:
            raise ValueError("unknown wire %s" % part)
        width += wires[part]
    return width


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: bbox_ports.py RTLIL JSON MODULE...")
    path, json_path = sys.argv[1], sys.argv[2]
    modules = set(sys.argv[3:])
    with open(path) as handle:
        lines = handle.readlines()

    # Collect the cells of the listed types with their parameters and port widths
    wires = {}
    cells = []
    cell = None
    definitions = {}
    current = None
    for number, line in enumerate(lines):
        head = re.match(r"^module\s+\\(\S+)", line)
        if head:
            wires = {}
            current = head.group(1) if head.group(1) in modules else None
            if current:
                definitions[current] = []
            continue
        port = re.match(r"^\s*wire\s+(?:width\s+(\d+)\s+)?(input|output|inout)\s+(\d+)\s+\\(\S+)", line)
        if port and current:
            definitions[current].append((int(port.group(3)), port.group(2), port.group(4), int(port.group(1) or 1)))
        wire = re.match(r"^\s*wire\s+(?:.*?width\s+(\d+)\s+)?.*?([\\$]\S+)\s*$", line)
        if wire and cell is None:
            wires[wire.group(2)] = int(wire.group(1) or 1)
            continue
        start = re.match(r"^\s*cell\s+\\(\S+)\s+(\S+)", line)
        if start and start.group(1) in modules:
            cell = {"type": start.group(1), "line": number, "params": [], "ports": {}}
            continue
        if cell is None:
            continue
        if re.match(r"^\s*end\s*$", line):
            cells.append(cell)
            cell = None
        elif re.match(r"^\s*parameter\s", line):
            cell["params"].append(line.strip())
            lines[number] = None
        else:
            connect = re.match(r"^\s*connect\s+\\(\S+)\s+(.*)$", line)
            if connect:
                cell["ports"][connect.group(1)] = sigspec_width(connect.group(2), wires)
    if not cells:
        sys.exit("bbox_ports: no instance of %s found" % " ".join(sorted(modules)))

    # Name one cell type per module and set of port widths
    variants = {}
    for cell in cells:
        key = (cell["type"], tuple(sorted(cell["ports"].items())))
        variants.setdefault(key, []).append(cell)
    types = {}
    for module in sorted(modules):
        keys = sorted(key for key in variants if key[0] == module)
        for index, key in enumerate(keys):
            name = module if len(keys) == 1 else "%s__v%d" % (module, index + 1)
            types[name] = {
                "module": module,
                "instances": len(variants[key]),
                "ports": dict(key[1]),
            }
            for cell in variants[key]:
                if name != module:
                    lines[cell["line"]] = lines[cell["line"]].replace(
                        "\\" + module + " ", "\\" + name + " ", 1
                    )

    # Declare each new cell type as a black box with the widths of its instances
    for name, entry in sorted(types.items()):
        if name == entry["module"]:
            continue
        if entry["module"] not in definitions:
            sys.exit("bbox_ports: no black-box definition of %s" % entry["module"])
        lines += ["attribute \\blackbox 1\n", "module \\%s\n" % name]
        for index, direction, port, width in sorted(definitions[entry["module"]]):
            width = entry["ports"].get(port, width)
            lines.append("  wire width %d %s %d \\%s\n" % (width, direction, index, port))
        lines.append("end\n")

    with open(path, "w") as handle:
        handle.writelines(line for line in lines if line is not None)
    with open(json_path, "w") as handle:
        json.dump(types, handle, indent=1, sort_keys=True)
    for name, entry in sorted(types.items()):
        print(
            "bbox_ports: %s: %d instances, %d ports"
            % (name, entry["instances"], len(entry["ports"]))
        )


if __name__ == "__main__":
    main()
