#!/usr/bin/env python3
"""Collect unit synthesis and timing results."""

import os
import re
import sys

PERIOD_PS = 2080.0


def stat_path(unit, folder):
    return os.path.join(folder, "reports", "asap7", unit, "base", "synth_stat.txt")


def read_stat(unit, folder):
    # Take the totals of a netlist that keeps some hierarchy
    with open(stat_path(unit, folder)) as handle:
        text = handle.read()
    return text.split("=== design hierarchy ===")[-1]


def read_modules(unit, folder):
    # List the local cell count of every module of a hierarchical netlist
    with open(stat_path(unit, folder)) as handle:
        text = handle.read()
    if "=== design hierarchy ===" not in text:
        return []
    modules = []
    for part in text.split("=== design hierarchy ===")[0].split("\n=== ")[1:]:
        name = part.split(" ===", 1)[0]
        count = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", part, re.M)
        modules.append((name, int(count.group(1)) if count else 0))
    return modules


def read_cells(unit, folder):
    text = read_stat(unit, folder)
    count = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.M)
    area = re.search(r"Chip area for (?:module|top module) '\\?\S+': ([0-9.]+)", text)
    if not count or not area:
        raise ValueError("cell count or area missing in " + stat_path(unit, folder))
    return int(count.group(1)), float(area.group(1))


def count_cells(unit, folder, pattern):
    total = 0
    for line in read_stat(unit, folder).splitlines():
        match = re.match(r"^\s*(\d+)\s+\S+\s+(\S+_ASAP7_\S+)\s*$", line)
        if match and re.match(pattern, match.group(2)):
            total += int(match.group(1))
    return total


def register_name(pin):
    # Drop the mapped cell suffix and the pin, keep ports as they are
    return re.sub(r"\$_[A-Z0-9_]+_(/\w+)?$", "", pin)


def read_timing(folder):
    fields = {}
    with open(os.path.join(folder, "timing.txt")) as handle:
        for line in handle:
            key, _, value = line.strip().partition(" ")
            fields[key] = value
    for key in ("worst_slack_ps", "tns_ps", "failing_endpoints", "start", "end", "inner_slack_ps"):
        if key not in fields:
            raise ValueError("%s missing in %s/timing.txt" % (key, folder))
    return fields


def read_config(folder):
    # Give the lane count, tap table and commit of a run, where it recorded them
    try:
        with open(os.path.join(folder, "config.txt")) as handle:
            return handle.readline().strip().split(": ", 1)[-1]
    except OSError:
        return "not recorded"


def report_cells(unit, folder):
    cells, area = read_cells(unit, folder)
    flops = count_cells(unit, folder, r"DFF")
    latches = count_cells(unit, folder, r"DHL|DLL")
    print("syn-%s: %d cells, %.1f um2, %d flip-flops" % (unit, cells, area, flops))
    for name, count in read_modules(unit, folder):
        print("syn-%s: module %s: %d cells of its own" % (unit, name, count))
    if latches:
        print("syn-%s: %d latches inferred" % (unit, latches))


def report_timing(unit, folder):
    timing = read_timing(folder)
    slack = float(timing["worst_slack_ps"])
    verdict = "met" if slack >= 0 else "missed"
    print("sta-%s: %s at %.0f ps, worst slack %.1f ps" % (unit, verdict, PERIOD_PS, slack))
    return slack >= 0


def table(build, units):
    rows = []
    good = True
    for unit in units:
        folder = os.path.join(build, unit)
        try:
            cells, area = read_cells(unit, folder)
            timing = read_timing(folder)
        except (OSError, ValueError) as error:
            rows.append((unit, "not measured", "", "", "", "", "", str(error), ""))
            good = False
            continue
        slack = float(timing["worst_slack_ps"])
        good = good and slack >= 0
        rows.append(
            (
                unit,
                str(cells),
                "%.1f" % area,
                "%.1f" % slack,
                timing["inner_slack_ps"],
                timing["failing_endpoints"],
                register_name(timing["start"]),
                register_name(timing["end"]),
                read_config(folder),
            )
        )

    header = ("unit", "cells", "area_um2", "slack_ps", "inner_ps", "failing", "start", "end", "config")
    out = os.path.join(build, "summary.txt")
    with open(out, "w") as handle:
        for row in [header] + rows:
            line = " | ".join(row)
            handle.write(line + "\n")
            print("syn-all: " + line)
    print("syn-all: table in " + out)
    write_rst(build, units)
    return good


def write_rst(build, units):
    # Write one field table per unit for the timing chapter
    out = os.path.join(build, "summary.rst")
    with open(out, "w") as handle:
        for unit in units:
            folder = os.path.join(build, unit)
            try:
                cells, area = read_cells(unit, folder)
                timing = read_timing(folder)
            except (OSError, ValueError):
                continue
            slack = float(timing["worst_slack_ps"])
            inner = timing["inner_slack_ps"]
            inner = "no path" if inner == "none" else inner + " ps"
            rows = [
                ("Configuration", read_config(folder)),
                ("Cells", "{:,}".format(cells)),
                ("Area", "%.1f um2" % area),
                ("Worst setup slack", "%.1f ps (%s)" % (slack, "met" if slack >= 0 else "missed")),
                ("Failing endpoints", timing["failing_endpoints"]),
                ("Start point", "``%s``" % register_name(timing["start"])),
                ("End point", "``%s``" % register_name(timing["end"])),
                ("Worst slack between registers", inner),
            ]
            width = max(len(value) for _, value in rows)
            rule = "=" * 30 + " " + "=" * width
            handle.write(unit + "\n\n" + rule + "\n")
            for field, value in rows:
                handle.write("%-30s %s\n" % (field, value))
            handle.write(rule + "\n\n")
    print("syn-all: tables in " + out)


def main():
    mode = sys.argv[1] if len(sys.argv) > 1 else ""
    try:
        if mode == "cells" and len(sys.argv) == 4:
            report_cells(sys.argv[2], sys.argv[3])
            return 0
        if mode == "timing" and len(sys.argv) == 4:
            return 0 if report_timing(sys.argv[2], sys.argv[3]) else 1
        if mode == "table" and len(sys.argv) > 3:
            return 0 if table(sys.argv[2], sys.argv[3:]) else 1
    except (OSError, ValueError) as error:
        print("summary: %s" % error)
        return 1
    print("usage: summary.py cells|timing UNIT FOLDER, or table BUILD UNIT...")
    return 1


if __name__ == "__main__":
    sys.exit(main())
