#!/usr/bin/env python3
"""Tabulate the full-size synthesis: cells of the block and worst slack of every run."""

import argparse
import json
import os
import re
import sys

import summary

# Runs of each unit, the parent first. A unit with two sets takes the first
# set that is complete in a folder.
UNITS = [
    ("zr_csr", [["csr"]]),
    ("zr_fe", [["fe-top", "fe-dc", "fe-gain", "fe-skew", "fe-gs", "fe-pow", "fe-dual"],
               ["fe"]]),
    ("zr_tr", [["tr-top", "tr-ted", "tr-farrow", "tr-slot"], ["tr"]]),
    ("zr_win", [["win"]]),
    ("zr_mimo", [["mimo-top", "mimo"]]),
    ("zr_err", [["err"]]),
    ("zr_upd", [["upd-top", "upd", "upd-reinit"]]),
    ("zr_foe", [["foe", "foe-est-smp", "foe-est-pair", "cpr-sincos", "cpr-derot"]]),
    ("zr_cpr", [["cpr", "cpr-metric", "cpr-search-group", "cpr-sincos", "cpr-derot"],
                ["cpr", "cpr-metric", "cpr-search-group"]]),
    ("zr_dmap", [["dmap"]]),
    ("zr_mon", [["mon", "mon-sing", "mon-snr"], ["mon"]]),
]

# Tile run of every module that a parent leaves as a black box
TILES = {
    "zr_fe_dc": "fe-dc", "zr_fe_gain": "fe-gain", "zr_fe_skew": "fe-skew", "zr_fe_gs": "fe-gs",
    "zr_fe_pow": "fe-pow", "zr_fe_dual": "fe-dual", "zr_fe_dual_smp": "fe-slot-smp",
    "zr_fe_dual_tap": "fe-slot-tap", "zr_fe_dual_gs": "fe-slot-gs",
    "zr_tr_ted": "tr-ted", "zr_tr_farrow": "tr-farrow",
    "zr_tr_dual_slot": "tr-slot", "zr_mimo_dot": "mimo", "zr_upd_coef": "upd",
    "zr_upd_reinit": "upd-reinit", "zr_cpr_metric": "cpr-metric",
    "zr_cpr_search_group": "cpr-search-group", "zr_sincos": "cpr-sincos",
    "zr_derot": "cpr-derot", "zr_mon_sing": "mon-sing", "zr_mon_snr": "mon-snr",
    "zr_foe_est_smp": "foe-est-smp", "zr_foe_est_pair": "foe-est-pair",
}

LANES = 52


class NoFigure(Exception):
    """A run of a unit that gave no figure, with the reason."""


def tile_widths(folder):
    # Port widths of a tile, from its abstract
    widths = {}
    with open(os.path.join(folder, "abstract.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] in ("input", "output"):
                widths[fields[1]] = int(fields[2])
    return widths


def lanes_of(folder):
    # Lane count that a run recorded in its configuration
    text = summary.read_config(folder)
    first = text.split(" lanes", 1)[0]
    return int(first) if first.isdigit() else None


def last_line(path, pattern):
    # Last line of a log that matches a pattern, or None
    found = None
    try:
        with open(path, errors="replace") as handle:
            for line in handle:
                if re.search(pattern, line):
                    found = line.strip()
    except OSError:
        return None
    return found


def stop_reason(folder):
    # Say how a synthesis without a netlist ended, from the log of its watcher
    watch = os.path.join(folder, "watch.log")
    passed = last_line(watch, r"^watch: \d+ s, peak")
    stopped = last_line(watch, r"^watch: stopped, ")
    status = last_line(watch, r"^watch: (ended|killed) ")
    detail = ""
    if passed:
        match = re.match(r"watch: (\d+) s, peak (\d+) MB, last pass (\S+)", passed)
        if match:
            seconds = int(match.group(1))
            spent = "%d s" % seconds if seconds < 120 else "%d min" % round(seconds / 60)
            detail = " after %s at %s MB in %s" % (spent, number(int(match.group(2))), match.group(3))
    if stopped:
        limit = int(re.search(r"limit of (\d+)", stopped).group(1))
        if " MB over " in stopped:
            return "stopped at the memory limit of %d MB%s" % (limit, detail)
        return "stopped at the time limit of %d min%s" % (round(limit / 60), detail)
    # A tool stopped by SIGKILL from outside, most often the out-of-memory killer
    if last_line(os.path.join(folder, "synth.log"), r"Error 137|^Killed"):
        return "killed from outside the run%s, most likely for lack of memory" % detail
    error = last_line(os.path.join(folder, "synth.log"), r"^(ERROR|Error):")
    if error:
        return "synthesis failed%s, %s" % (detail, error.split(": ", 1)[1][:100])
    if status:
        return status.split(": ", 1)[1] + detail
    if passed:
        return "synthesis failed" + detail
    return "synthesis did not finish"


def run_state(build, run):
    # Say why a run gives no figure, or None when it has one
    folder = os.path.join(build, run)
    if not os.path.isdir(folder):
        return "not run"
    if lanes_of(folder) != LANES:
        return "not run at %d lanes" % LANES
    if not os.path.exists(summary.stat_path(run, folder)):
        return stop_reason(folder)
    if not os.path.exists(os.path.join(folder, "timing.txt")):
        error = last_line(os.path.join(folder, "sta.log"), r"^(sta|Error|abstract)")
        return "not timed" + (": " + error[:100] if error else "")
    if "complete" not in summary.read_timing(folder):
        error = last_line(os.path.join(folder, "sta.log"), r"^(sta|Error)")
        return "timing stopped" + (": " + error[:100] if error else "")
    return None


def run_figures(build, run):
    # Cells and worst slack of a run that has both
    state = run_state(build, run)
    if state:
        raise NoFigure("%s %s" % (run, state))
    folder = os.path.join(build, run)
    cells, _ = summary.read_cells(run, folder)
    slack = float(summary.read_timing(folder)["worst_slack_ps"])
    return cells, slack


def box_types(build, run):
    # Black-box cell types of a parent run: module, instances and port widths
    path = os.path.join(build, run, "results", "asap7", run, "base", "blackboxes.json")
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        return json.load(handle)


def unit_rows(build, runs):
    # Rows of one unit: the parent once, each tile times its instances
    parent = runs[0]
    states = [(run, run_state(build, run)) for run in runs]
    missing = ["%s %s" % (run, state) for run, state in states if state]
    if missing:
        raise NoFigure(", ".join(missing))
    cells, slack = run_figures(build, parent)
    rows = [(parent, 1, cells, cells, slack, "")]
    used = {parent}
    for name, entry in sorted(box_types(build, parent).items()):
        tile = TILES.get(entry["module"])
        if tile is None or tile not in runs:
            raise NoFigure("no tile run for %s in %s" % (entry["module"], parent))
        tile_cells, tile_slack = run_figures(build, tile)

        # Scale a tile that was timed at fewer symbols than its instances take
        widths = tile_widths(os.path.join(build, tile))
        scale = max(
            width / widths[port] for port, width in entry["ports"].items() if port in widths
        )
        each = round(scale * tile_cells)
        notes = [] if name == entry["module"] else [name]
        if each != tile_cells:
            notes.append("scaled %.4g times by its widest port" % scale)
        note = ", ".join(notes)
        rows.append((tile, entry["instances"], each, entry["instances"] * each, tile_slack, note))
        used.add(tile)
    unused = [run for run in runs if run not in used]
    if unused:
        raise NoFigure("%s takes no instance of %s" % (parent, ", ".join(unused)))
    return rows


def find_unit(folders, choices):
    # First complete set of runs of a unit, searched folder by folder
    for build in folders:
        for runs in choices:
            try:
                return unit_rows(build, runs), build
            except (OSError, ValueError, KeyError, NoFigure):
                continue
    return None, None


def partial_rows(build, choices):
    # Figure or reason of every run of the set that was started, for a unit without a total
    started = [runs for runs in choices if os.path.isdir(os.path.join(build, runs[0]))]
    runs = started[0] if started else choices[0]
    rows = []
    for run in runs:
        try:
            cells, slack = run_figures(build, run)
            rows.append((run, "", number(cells), "", "%.1f" % slack, "sta-" + run, ""))
        except (OSError, ValueError, KeyError) as error:
            rows.append((run, "", "", "", "missing", "sta-" + run, str(error)))
        except NoFigure as error:
            rows.append((run, "", "", "", "missing", "sta-" + run, str(error).split(" ", 1)[1]))
    return rows


def number(value):
    return "{:,}".format(value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="folder of the full-size runs")
    parser.add_argument("--from", dest="others", action="append", default=[],
                        help="further folder for units not run in BUILD")
    args = parser.parse_args()
    folders = [args.build] + args.others

    # Collect the rows of every unit
    total = 0
    good = True
    missing = []
    lines = []
    for unit, choices in UNITS:
        rows, build = find_unit(folders, choices)
        if rows is None:
            missing.append(unit)
            for index, row in enumerate(partial_rows(args.build, choices)):
                lines.append((unit if index == 0 else "",) + row)
            continue
        source = "" if build == args.build else "from " + build
        unit_cells = 0
        for index, (run, count, each, cells, slack, note) in enumerate(rows):
            unit_cells += cells
            good = good and slack >= 0
            extra = ", ".join(text for text in (note, source) if text)
            lines.append((unit if index == 0 else "", run, number(count), number(each),
                          number(cells), "%.1f" % slack, "sta-" + run, extra))
        total += unit_cells
        if len(rows) > 1:
            worst = min(row[4] for row in rows)
            lines.append(("", "total", "", "", number(unit_cells), "%.1f" % worst, "", ""))

    # Print the table
    print("synth: runs at %d lanes in %s, each timed by its make target with SYN_LANES=%d"
          % (LANES, args.build, LANES))
    form = "synth: %-8s %-17s %5s %10s %11s %9s  %-21s %s"
    print(form % ("unit", "run", "count", "cells", "cells_all", "slack_ps", "target", "note"))
    for line in lines:
        print((form % line).rstrip())
    if missing:
        print("synth: %-8s %-17s %5s %10s %11s" % ("block", "", "", "", "missing"))
        print("synth: the units with figures sum to %s cells, without %s"
              % (number(total), ", ".join(missing)))
        print("synth: FAIL, a unit has no figure, so the block has no cell count")
        return 1
    print("synth: %-8s %-17s %5s %10s %11s" % ("block", "", "", "", number(total)))
    print("synth: %s" % ("PASS" if good else "FAIL, a run misses %.0f ps" % summary.PERIOD_PS))
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
