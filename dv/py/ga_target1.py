#!/usr/bin/env python3
"""Average output SNR of a tap table against the reference formats"""

import argparse
import math
import os
import sys

import ga_eval as ge
import zr_link as zl

TARGET_DB = 0.4


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True, help="tap-width include file")
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--beats", type=int, default=40000, help="beats per channel")
    parser.add_argument("--settle", type=float, default=0.5,
                        help="fraction of the run left out as convergence")
    parser.add_argument("--workers", type=int, default=ge.default_workers())
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    args = parser.parse_args()

    settings = zl.parse_settings(args.set)
    bw, d = zl.zr_model.read_tap_table(args.table)
    name = os.path.basename(args.table)
    tables = [("reference", None, None), (name, bw, d)]

    # Run the five points with both tables
    jobs = []
    for table, table_bw, table_d in tables:
        for channel in ge.AWGN_POINTS:
            jobs.append({"lanes": args.lanes, "channel": channel, "beats": args.beats,
                         "settings": settings, "bw": table_bw, "d": table_d, "table": table})
    zl.log("target1: %d runs of %d beats at %d lanes, %d workers, %s"
           % (len(jobs), args.beats, args.lanes, args.workers, zl.describe(settings)))
    results = zl.run_all(jobs, args.workers)

    # Output and equalizer SNR over the settled part
    snr = {}
    for result in results:
        job = result["job"]
        values = []
        for blocks in (zl.output_snr_blocks, zl.snr_blocks):
            signal, error = blocks(result, 1024)
            first = int(len(signal) * args.settle)
            values.append(zl.snr_db(signal[first:], error[first:]))
        snr[job["table"], job["channel"]] = values
        zl.log("target1: %-8s %-16s output %6.2f dB, equalizer %6.2f dB, CNT_TAP_SAT %d"
               % (job["channel"], job["table"], values[0], values[1],
                  result["counters"]["CNT_TAP_SAT"]))

    # Average over the five points and compare with the target
    means = {}
    for table, _, _ in tables:
        means[table] = [sum(snr[table, c][i] for c in ge.AWGN_POINTS) / len(ge.AWGN_POINTS)
                        for i in (0, 1)]
    loss = means["reference"][0] - means[name][0]
    eq_loss = means["reference"][1] - means[name][1]
    zl.log("target1: results of make measure-target1, %s, %d lanes, %d beats per channel"
           % (name, args.lanes, args.beats))
    zl.log("target1: average output SNR, reference %.2f dB, %s %.2f dB"
           % (means["reference"][0], name, means[name][0]))
    zl.log("target1: average equalizer SNR, reference %.2f dB, %s %.2f dB"
           % (means["reference"][1], name, means[name][1]))
    zl.log("target1: output SNR loss %.2f dB against the target of %.1f dB (margin %.2f dB), "
           "equalizer SNR loss %.2f dB" % (loss, TARGET_DB, TARGET_DB - loss, eq_loss))
    if not all(math.isfinite(v) for pair in snr.values() for v in pair):
        zl.log("target1: an SNR is not finite")
        return 1
    zl.log("target1: %s" % ("within the target" if loss <= TARGET_DB else "outside the target"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
