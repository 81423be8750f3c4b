#!/usr/bin/env python3
"""Print one line per layout run from the reports of the flow."""

import math
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
BUDGET_CELLS = 40000

# Runs that the README lays out whole above the budget
OVER_BUDGET = ("mon-snr",)


def read(path):
    if not os.path.isfile(path):
        raise ValueError("missing %s" % path)
    with open(path) as handle:
        return handle.read()


def check_report(text):
    """Return the slacks, cells, area and unrouted nets of 6_check.rpt."""
    slacks = {}
    supplies = {}
    cells = area = nets = unrouted = None
    seen = set()
    for line in text.splitlines():
        match = (re.fullmatch(r"slack (\w+) (setup|hold) (-?\d+\.\d) ps", line)
                 or re.fullmatch(r"(cells) (\d+) area (\d+\.\d) um2", line)
                 or re.fullmatch(r"(nets) (\d+) unrouted (\d+)", line)
                 or re.fullmatch(r"supply (VDD|VSS) (connected|unconnected)", line))
        if not match:
            raise ValueError("unparsed line in 6_check.rpt: %r" % line)

        # Refuse a second line of the same figure, which would hide the first
        key = line.split()[:3] if line.startswith("slack") else line.split()[:2]
        if tuple(key) in seen:
            raise ValueError("repeated line in 6_check.rpt: %r" % line)
        seen.add(tuple(key))
        if line.startswith("slack"):
            slacks[(match.group(1), match.group(2))] = float(match.group(3))
        elif line.startswith("cells"):
            cells, area = int(match.group(2)), float(match.group(3))
        elif line.startswith("nets"):
            nets, unrouted = int(match.group(2)), int(match.group(3))
        else:
            supplies[match.group(1)] = match.group(2) == "connected"
    for corner in CORNERS:
        for check in CHECKS:
            slack = slacks.get((corner, check))
            if slack is None:
                raise ValueError("no %s slack at %s" % (check, corner))
            # OpenSTA gives a huge slack when no path is constrained
            if abs(slack) > 1e6:
                raise ValueError("no constrained %s path at %s" % (check, corner))
    if cells is None or nets is None:
        raise ValueError("no cell or net count in 6_check.rpt")
    for net in ("VDD", "VSS"):
        if net not in supplies:
            raise ValueError("no %s supply check in 6_check.rpt" % net)
    return slacks, cells, area, nets, unrouted, supplies


def drc_count(text):
    """Return the violation count after the last detailed routing iteration."""
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts or "Complete detail routing" not in text:
        raise ValueError("detailed routing did not finish")
    return int(counts[-1])


def summarize(build, run):
    base = os.path.join(build, run)
    reports = os.path.join(base, "reports", "asap7", run, "base")
    logs = os.path.join(base, "logs", "asap7", run, "base")
    slacks, cells, area, nets, unrouted, supplies = check_report(read(os.path.join(reports, "6_check.rpt")))
    drc = drc_count(read(os.path.join(logs, "5_2_route.log")))

    failures = []
    if unrouted:
        failures.append("%d unrouted nets" % unrouted)
    if drc:
        failures.append("%d DRC violations" % drc)
    for net, connected in sorted(supplies.items()):
        if not connected:
            failures.append("%s grid not connected" % net)
    # Count a slack printed as -0.0 as negative, since it rounds a violation
    for (corner, check), slack in sorted(slacks.items()):
        if math.copysign(1.0, slack) < 0:
            failures.append("%s %s slack negative" % (corner, check))
    figures = "%d cells, %.1f um2, setup WC %.1f BC %.1f ps, hold WC %.1f BC %.1f ps, %d DRC, %d of %d nets unrouted" % (
        cells, area,
        slacks[("WC", "setup")], slacks[("BC", "setup")],
        slacks[("WC", "hold")], slacks[("BC", "hold")],
        drc, unrouted, nets)

    # Fail a run above the budget unless the README lays it out whole
    if cells > BUDGET_CELLS:
        if run in OVER_BUDGET:
            figures += ", above the budget of %d cells" % BUDGET_CELLS
        else:
            failures.append("%d cells above the budget of %d" % (cells, BUDGET_CELLS))
    return failures, figures


def read_status(path):
    """Return the steps of a run in make pnr and the result of each one done."""
    lines = read(path).splitlines()
    if not lines or not lines[0].startswith("steps "):
        raise ValueError("no step list in %s" % path)
    steps = lines[0].split()[1:]
    results = {}
    for line in lines[1:]:
        match = re.fullmatch(r"(\w+) (pass|fail)", line)
        if not match or match.group(1) not in steps:
            raise ValueError("unparsed line in %s: %r" % (path, line))
        results[match.group(1)] = match.group(2)
    return steps, results


def watch_reason(build, run):
    """Return why syn/watch.py stopped the flow of a run, if it did."""
    try:
        text = read(os.path.join(build, run, "watch.log"))
    except (ValueError, OSError):
        return []
    return [line[len("watch: "):] for line in text.splitlines()
            if line.startswith(("watch: stopped", "watch: killed", "watch: ended"))]


def watch_figures(build, run):
    """Return the time and peak memory of the flow of a run, if recorded."""
    try:
        text = read(os.path.join(build, run, "watch.log"))
    except (ValueError, OSError):
        return []
    match = re.search(r"^watch: (\d+) s, peak (\d+) MB", text, re.M)
    return ["flow %s s, peak %s MB" % match.groups()] if match else []


def abstract_faults(build, run):
    """Return what is wrong with the LEF and Liberty abstracts of a tile."""
    config = read(os.path.join(build, run, "config.txt")).splitlines()
    match = re.match(r"pnr-%s: (\w+) at " % re.escape(run), config[0]) if config else None
    if not match:
        raise ValueError("no top module in %s" % os.path.join(build, run, "config.txt"))
    base = os.path.join(build, run, "results", "asap7", run, "base")
    routed = os.path.getmtime(os.path.join(base, "6_final.odb"))
    faults = []
    for suffix in (".lef", "_WC.lib", "_BC.lib"):
        path = os.path.join(base, match.group(1) + suffix)
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            faults.append("no abstract %s" % os.path.basename(path))
        elif os.path.getmtime(path) < routed:
            faults.append("abstract %s older than the routed design" % os.path.basename(path))
    return faults


def graph_line(build, status_dir, run, tiles, verdicts):
    """Return the verdict and the text of one run of make pnr."""
    status = os.path.join(status_dir, run + ".txt")
    log = os.path.join(status_dir, run + ".log")
    if not os.path.isfile(status):
        failed = [tile for tile in tiles if verdicts.get(tile) != "PASS"]
        if failed:
            return "MISSING", ", not run, since tile %s did not pass" % " ".join(failed)
        return "MISSING", ", not run"
    try:
        steps, results = read_status(status)
    except (ValueError, OSError) as error:
        return "FAIL", ", %s" % error

    # Layout, from its step and from its reports
    notes = []
    layout = results.get("layout")
    try:
        failures, figures = summarize(build, run)
        notes.append(figures)
    except (ValueError, OSError) as error:
        failures = [str(error)]
    notes += watch_figures(build, run)
    if layout is None:
        failures.insert(0, "layout did not finish")
    elif layout == "fail":
        failures.insert(0, "layout failed")
        failures[1:1] = watch_reason(build, run)

    # Abstract and reset check, each run only after the steps before it pass
    stopped = layout != "pass"
    for step in steps[1:]:
        result = results.get(step)
        if result == "pass" and step == "abstract":
            try:
                faults = abstract_faults(build, run)
            except (ValueError, OSError) as error:
                faults = [str(error)]
            if faults:
                result = "fail"
                failures += faults
        if result == "pass":
            notes.append("%s PASS" % step)
        elif result == "fail":
            notes.append("%s FAIL" % step)
            failures.append("%s failed" % step)
        else:
            notes.append("%s %s" % (step, "not run" if stopped else "missing"))
            failures.append("%s %s" % (step, "not run" if stopped else "missing"))
        stopped = stopped or result != "pass"
    if failures:
        return "FAIL", " (%s), %s" % (", ".join(failures), ", ".join(notes + ["log " + log]))
    return "PASS", ", " + ", ".join(notes)


def graph(build, status_dir, items):
    """Print every run of make pnr, tiles before parents, and one verdict."""
    tiles = {}
    for item in items:
        run, _, names = item.partition("=")
        tiles[run] = [name for name in names.split(",") if name]
    order = []

    def visit(run):
        if run in order or run not in tiles:
            return
        for tile in tiles[run]:
            visit(tile)
        order.append(run)

    for run in tiles:
        visit(run)
    verdicts = {}
    for run in order:
        verdict, text = graph_line(build, status_dir, run, tiles[run], verdicts)
        verdicts[run] = verdict
        print("pnr-%s: %s%s" % (run, verdict, text))

    failed = [run for run in order if verdicts[run] == "FAIL"]
    missing = [run for run in order if verdicts[run] == "MISSING"]
    if failed or missing:
        print("pnr: FAIL, %d of %d runs pass, failed: %s, missing: %s" % (
            len(order) - len(failed) - len(missing), len(order),
            " ".join(failed) or "none", " ".join(missing) or "none"))
        return 1
    print("pnr: PASS, all %d runs pass their layout, abstract and reset checks" % len(order))
    return 0


def main():
    args = sys.argv[1:]
    status_dir = None
    if args[:1] == ["--status"]:
        if len(args) < 2:
            sys.exit("usage: summary.py [--status DIR] BUILD RUN[=TILE,...]...")
        status_dir = args[1]
        args = args[2:]
    if len(args) < 2:
        sys.exit("usage: summary.py [--status DIR] BUILD RUN[=TILE,...]...")
    build = args[0]
    if status_dir:
        sys.exit(graph(build, status_dir, args[1:]))
    status = 0
    for run in args[1:]:
        try:
            failures, figures = summarize(build, run)
        except (ValueError, OSError) as error:
            print("pnr-%s: FAIL, %s" % (run, error))
            status = 1
            continue
        if failures:
            print("pnr-%s: FAIL (%s), %s" % (run, ", ".join(failures), figures))
            status = 1
        else:
            print("pnr-%s: PASS, %s" % (run, figures))
    sys.exit(status)


if __name__ == "__main__":
    main()
