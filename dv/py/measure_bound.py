#!/usr/bin/env python3
"""Equalizer SNR against the MMSE bound on the AWGN points"""

import argparse
import sys

import measure_float as mf
import zr_float as zf
import zr_link as zl

PHASES = (0.0, 0.5)

# Rows of the table: label, model and the job fields that make them
ROWS = (
    ("MMSE bound", "float", {"equalizer": "wiener"}),
    ("RDE, sent ring", "float", {"ring": "genie"}),
    ("RDE", "float", {"quadrant": "genie"}),
    ("RDE, outer ring at half weight", "float",
     {"quadrant": "genie", "float_settings": {"outer_weight": 0.5}}),
    ("Bit-accurate", "fixed", {}),
)


def run_job(job):
    """Run one job and score it in the worker, so that only figures travel back."""
    result = zf.run_float(job) if job["model"] == "float" else zl.run_channel(job)
    scored = [(job["label"], result)]
    if "sent_quadrant" in result:
        scored.append((job["label"] + ", sent quadrant", result["sent_quadrant"]))
    rows = []
    for label, part in scored:
        row = mf.figures(part, 0.5, 1024)
        row.update(label=label, phase=job["phase"], channel=job["channel"])
        zl.log("bound: %s %s phase %.2f, equalizer SNR %.2f dB, output SNR %.2f dB, gap %.2f dB, "
               "mapping %s" % (job["channel"], label, job["phase"], row["eq"], row["out"],
                               row["gap"], part["mapping"]))
        rows.append(row)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--beats", type=int, default=24000)
    parser.add_argument("--bound-beats", type=int, default=10000,
                        help="beats of each bound run, of which the first half trains the taps")
    parser.add_argument("--channels", nargs="+", default=list(mf.POINTS))
    parser.add_argument("--rows", nargs="+", default=[row[0] for row in ROWS])
    parser.add_argument("--float-set", nargs="*", default=[],
                        help="NAME=value settings of the double-precision model")
    parser.add_argument("--table", default="prod",
                        help="tap table of the bit-accurate row: prod, ref, test or a file")
    parser.add_argument("--target", default="measure-bound", help="make target named in the output")
    args = parser.parse_args()

    float_settings = {}
    for item in args.float_set:
        name, value = item.split("=")
        float_settings[name] = float(value) if "." in value else int(value, 0)

    # Build the jobs, the bound once per sampling phase
    jobs = []
    for name in args.channels:
        for label, model, fields in ROWS:
            if label not in args.rows:
                continue
            phases = PHASES if fields.get("equalizer") == "wiener" else (0.0,)
            for phase in phases:
                beats = args.bound_beats if fields.get("equalizer") == "wiener" else args.beats
                job = dict(fields, lanes=args.lanes, channel=name, beats=beats, model=model,
                           label=label, phase=phase)
                job["float_settings"] = dict(fields.get("float_settings", {}), **float_settings)
                if model == "fixed":
                    job["settings"] = dict(mf.FIXED_SETTINGS)
                    job["table"] = args.table
                jobs.append(job)
    zl.log("bound: %d runs of %d beats at %d lanes" % (len(jobs), args.beats, args.lanes))
    results = zl.run_all_with(run_job, jobs)

    # Keep the best sampling phase of the bound
    rows = {}
    labels = []
    for part in results:
        for row in part:
            key = row["channel"], row["label"]
            if row["label"] not in labels:
                labels.append(row["label"])
            if key not in rows or row["eq"] > rows[key]["eq"]:
                rows[key] = row

    zl.log("bound: results of make %s, %d lanes, %d beats, second half scored, %s table in the "
           "bit-accurate row" % (args.target, args.lanes, args.beats, args.table))
    zl.log("bound: %-8s %-28s %6s %8s %8s %10s %7s %6s %7s"
           % ("channel", "equalizer", "phase", "eq SNR", "out SNR", "BER", "gap dB", "turns", "errors"))
    for name in args.channels:
        for label in labels:
            row = rows.get((name, label))
            if row is None:
                continue
            zl.log("bound: %-8s %-28s %6.2f %8.2f %8.2f %10.3e %7.2f %6d %7d"
                   % (name, label, row["phase"], row["eq"], row["out"], row["ber"], row["gap"],
                      row["turns"], row["errors"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
