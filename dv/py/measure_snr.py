#!/usr/bin/env python3
"""Output SNR at the five AWGN points, reference and test tap tables"""

import argparse
import math
import sys

import zr_link as zl

POINTS = ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--symbols", type=int, default=0,
                        help="symbols per polarization to run (default: 40,000 beats)")
    parser.add_argument("--settle", type=float, default=0.5,
                        help="fraction of the run left out as convergence")
    parser.add_argument("--channels", nargs="+", default=list(POINTS))
    parser.add_argument("--no-test-table", action="store_true")
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--target", default="measure-snr", help="make target named in the output")
    parser.add_argument("--smoke", action="store_true", help="end with TEST PASS when a number came out")
    args = parser.parse_args()

    settings = zl.parse_settings(args.set)
    beats = zl.lanes_beats(args.lanes, args.symbols) if args.symbols else 40000
    tables = [("reference", "ref")]
    if not args.no_test_table:
        tables.append(("zr_taps_test", "test"))

    # Run every channel with every table
    jobs = []
    for label, table in tables:
        for name in args.channels:
            jobs.append({"lanes": args.lanes, "channel": name, "beats": beats,
                         "settings": settings, "table": table, "label": label})
    zl.log("snr: %d runs of %d beats at %d lanes, %s"
           % (len(jobs), beats, args.lanes, zl.describe(settings)))
    results = zl.run_all(jobs)

    # Average over the settled part
    snr = {}
    for result in results:
        job = result["job"]
        values = []
        for blocks in (zl.snr_blocks, zl.output_snr_blocks):
            signal, error = blocks(result, 1024)
            first = int(len(signal) * args.settle)
            values.append(zl.snr_db(signal[first:], error[first:]))
        symbols = (len(signal) - first) * 1024
        turns = int(zl.output_blocks(result, 1024)[2][first:].sum())
        snr[job["label"], job["channel"]] = values
        zl.log("snr: %-8s %-12s equalizer %6.2f dB, output %6.2f dB over %d symbols per "
               "polarization, %d quadrant changes, mapping %s, counters %s"
               % (job["channel"], job["label"], values[0], values[1], symbols, turns,
                  result["mapping"], result["counters"]))

    # Report the table and the average difference
    zl.log("snr: results of make %s, %d lanes, %s" % (args.target, args.lanes, zl.describe(settings)))
    names = [label for label, _ in tables]
    zl.log("snr: %-8s " % "channel" + " ".join("%14s %14s" % (t[:9] + " eq", t[:9] + " out")
                                               for t in names))
    for name in args.channels:
        zl.log("snr: %-8s " % name + " ".join("%14.2f %14.2f" % tuple(snr[(t, name)]) for t in names))
    means = {t: [sum(snr[(t, n)][i] for n in args.channels) / len(args.channels) for i in (0, 1)]
             for t in names}
    zl.log("snr: %-8s " % "average" + " ".join("%14.2f %14.2f" % tuple(means[t]) for t in names))
    if len(tables) > 1:
        zl.log("snr: zr_taps_test minus reference: equalizer %.2f dB, output %.2f dB"
               % (means[names[1]][0] - means[names[0]][0], means[names[1]][1] - means[names[0]][1]))
    zl.log("snr: target 1 not measured, because the searched hybrid tap table does not exist")

    if args.smoke:
        if all(math.isfinite(v[0]) for v in snr.values()):
            print("TEST PASS measure-smoke")
            return 0
        print("TEST FAIL measure-smoke: no finite SNR")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
