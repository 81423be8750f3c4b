#!/usr/bin/env python3
"""Tabulate the full-size synthesis: cells of the block and worst slack of every unit."""

import json
import os
import sys

import summary

# Runs of each unit, the parent first
UNITS = [
    ("zr_csr", ["csr"]),
    ("zr_fe", ["fe-top", "fe-dc", "fe-gain", "fe-skew", "fe-gs",
               "fe-slot-smp", "fe-slot-tap", "fe-slot-gs"]),
    ("zr_tr", ["tr-top", "tr-ted", "tr-farrow", "tr-slot"]),
    ("zr_win", ["win"]),
    ("zr_mimo", ["mimo-top", "mimo"]),
    ("zr_err", ["err"]),
    ("zr_upd", ["upd-top", "upd", "upd-reinit"]),
    ("zr_foe", ["foe"]),
    ("zr_cpr", ["cpr", "cpr-metric", "cpr-search"]),
    ("zr_dmap", ["dmap"]),
    ("zr_mon", ["mon"]),
]


def tile_widths(folder):
    # Port widths of a tile, from its abstract
    widths = {}
    with open(os.path.join(folder, "abstract.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] in ("input", "output"):
                widths[fields[1]] = int(fields[2])
    return widths


def run_cells(build, run, tiles):
    # Cells of a run, each black box replaced by its tile, scaled by its widest port
    folder = os.path.join(build, run)
    cells, _ = summary.read_cells(run, folder)
    boxes = os.path.join(folder, "results", "asap7", run, "base", "blackboxes.json")
    if not os.path.exists(boxes):
        return cells
    with open(boxes) as handle:
        types = json.load(handle)
    for entry in types.values():
        tile = tiles.get(entry["module"])
        if tile is None:
            raise ValueError("no tile run for %s in %s" % (entry["module"], run))
        tile_folder = os.path.join(build, tile)
        tile_cells, _ = summary.read_cells(tile, tile_folder)
        widths = tile_widths(tile_folder)
        scale = max(
            width / widths[port] for port, width in entry["ports"].items() if port in widths
        )
        cells += entry["instances"] * (round(scale * tile_cells) - 1)
    return cells


def main():
    if len(sys.argv) != 2:
        print("usage: synth_table.py BUILD")
        return 1
    build = sys.argv[1]
    tops = {
        "zr_fe_dc": "fe-dc", "zr_fe_gain": "fe-gain", "zr_fe_skew": "fe-skew", "zr_fe_gs": "fe-gs",
        "zr_fe_dual_smp": "fe-slot-smp", "zr_fe_dual_tap": "fe-slot-tap",
        "zr_fe_dual_gs": "fe-slot-gs", "zr_tr_ted": "tr-ted", "zr_tr_farrow": "tr-farrow",
        "zr_tr_dual_slot": "tr-slot", "zr_mimo_dot": "mimo", "zr_upd_coef": "upd",
        "zr_upd_reinit": "upd-reinit", "zr_cpr_metric": "cpr-metric", "zr_cpr_search": "cpr-search",
    }
    good = True
    total = 0
    rows = []
    for unit, runs in UNITS:
        try:
            cells = run_cells(build, runs[0], tops)
            slacks = []
            for run in runs:
                timing = summary.read_timing(os.path.join(build, run))
                slacks.append((float(timing["worst_slack_ps"]), run))
            slack, worst_run = min(slacks)
        except (OSError, ValueError, KeyError) as error:
            rows.append((unit, "missing", "missing", str(error)))
            good = False
            continue
        total += cells
        good = good and slack >= 0
        rows.append((unit, "{:,}".format(cells), "%.1f" % slack, worst_run))
    complete = all(row[1] != "missing" for row in rows)
    rows.append(("block", "{:,}".format(total) if complete else "missing", "", ""))

    # Print the table
    print("synth: %-8s %12s %10s  %s" % ("unit", "cells", "slack_ps", "worst run"))
    for unit, cells, slack, note in rows:
        print("synth: %-8s %12s %10s  %s" % (unit, cells, slack, note))
    if not complete:
        print("synth: FAIL, a unit has no figure, so the block has no complete cell count")
        return 1
    print("synth: %s" % ("PASS" if good else "FAIL, a unit misses 2,080 ps"))
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
