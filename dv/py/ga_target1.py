#!/usr/bin/env python3
"""Average output SNR of a tap table against the reference formats"""

import argparse
import math
import multiprocessing
import os
import pickle
import sys

import ga_eval as ge
import zr_link as zl

TARGET_DB = 0.4


def replay_losses(args, name, bw, d):
    """Equalizer SNR loss of a table on the replayed records of a search."""
    with open(args.replay, "rb") as handle:
        key = pickle.load(handle).get("key")
    fast = dict(key)
    pool = multiprocessing.Pool(args.workers) if args.workers > 1 else None
    try:
        ev = ge.FastEvaluator(fast, args.workers, os.path.dirname(args.replay), pool)
        ev.path = args.replay
        zl.log("target1: replay of %s at %d lanes, one group of %d blocks in %d over beats "
               "%d to %d of the AWGN points"
               % (args.replay, fast["lanes"], ev.fast["awgn_group"], ev.fast["awgn_stride"],
                  fast["awgn_from"], fast["awgn_beats"]))
        reference = ev.start()
        results = ev.map(ev.expand(bw, d))
    finally:
        if pool is not None:
            pool.close()
            pool.join()
    loss, mean = ev.losses(results)
    for result in results:
        channel = result["channel"]
        zl.log("target1: replay %-9s equalizer SNR, reference %6.2f dB, %s %6.2f dB, "
               "loss %6.3f dB, CNT_TAP_SAT %d"
               % (channel, reference[channel]["snr"], name, result["snr"], loss[channel],
                  result["counters"]["CNT_TAP_SAT"]))
    zl.log("target1: replay average AWGN equalizer SNR loss %.3f dB" % mean)
    return mean


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True, help="tap-width include file")
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--beats", type=int, default=40000, help="beats per channel")
    parser.add_argument("--settle", type=float, default=0.5,
                        help="fraction of the run left out as convergence")
    parser.add_argument("--workers", type=int, default=ge.default_workers())
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--replay", metavar="RECORDS",
                        help="also score the table by the equalizer replay of a search's records")
    parser.add_argument("--replay-only", action="store_true",
                        help="score by the replay alone, without whole-model runs")
    parser.add_argument("--target", default="measure-target1", help="make target named in the output")
    parser.add_argument("--test", action="store_true", help="end with TEST PASS or TEST FAIL")
    args = parser.parse_args()

    settings = zl.parse_settings(args.set)
    bw, d = zl.zr_model.read_tap_table(args.table)
    name = os.path.basename(args.table)
    tables = [("reference", None, None), (name, bw, d)]

    if args.replay:
        replay_losses(args, name, bw, d)
    elif args.replay_only:
        parser.error("--replay-only needs --replay")
    if args.replay_only:
        zl.log("target1: target 1 not judged, because the replay scores the equalizer SNR only")
        return 0

    # Run the five points with both tables
    jobs = []
    for table, table_bw, table_d in tables:
        for channel in ge.AWGN_POINTS:
            jobs.append({"lanes": args.lanes, "channel": channel, "beats": args.beats,
                         "settings": settings, "bw": table_bw, "d": table_d, "label": table})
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
        snr[job["label"], job["channel"]] = values
        zl.log("target1: %-8s %-16s output %6.2f dB, equalizer %6.2f dB, CNT_TAP_SAT %d"
               % (job["channel"], job["label"], values[0], values[1],
                  result["counters"]["CNT_TAP_SAT"]))

    # Average over the five points and compare with the target
    means = {}
    for table, _, _ in tables:
        means[table] = [sum(snr[table, c][i] for c in ge.AWGN_POINTS) / len(ge.AWGN_POINTS)
                        for i in (0, 1)]
    loss = means["reference"][0] - means[name][0]
    eq_loss = means["reference"][1] - means[name][1]
    zl.log("target1: results of make %s, %s, %d lanes, %d beats per channel"
           % (args.target, name, args.lanes, args.beats))
    zl.log("target1: average output SNR, reference %.2f dB, %s %.2f dB"
           % (means["reference"][0], name, means[name][0]))
    zl.log("target1: average equalizer SNR, reference %.2f dB, %s %.2f dB"
           % (means["reference"][1], name, means[name][1]))
    zl.log("target1: output SNR loss %.3f dB against the target of %g dB (margin %.3f dB), "
           "equalizer SNR loss %.3f dB" % (loss, TARGET_DB, TARGET_DB - loss, eq_loss))

    # Fail on a miss, and on any SNR that is not finite
    finite = all(math.isfinite(v) for pair in snr.values() for v in pair) and math.isfinite(loss)
    if not finite:
        failure = "an SNR is not finite"
    elif loss > TARGET_DB:
        failure = "output SNR loss %.3f dB above %g dB" % (loss, TARGET_DB)
    else:
        failure = None
    zl.log("target1: target 1 %s" % ("met" if failure is None else "missed, " + failure))
    if args.test:
        print("TEST %s %s" % ("PASS" if failure is None else "FAIL", args.target)
              + ("" if failure is None else ": " + failure), flush=True)
    return 0 if failure is None else 1

if __name__ == "__main__":
    sys.exit(main())
