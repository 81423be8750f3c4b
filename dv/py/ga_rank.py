#!/usr/bin/env python3
"""Rank agreement of the fast score with whole-model runs at 52 lanes"""

import argparse
import json
import multiprocessing
import os
import random
import sys
import time

import numpy as np

import ga_eval as ge
import zr_link as zl


def tables(count, seed):
    """Tables drawn as in the initial population, with floors spread from 5 to 12."""
    rng = random.Random(seed)
    floors = np.linspace(5, 12, count).round().astype(int)
    return [[rng.randint(int(floor), 15) for _ in range(ge.NCOEF)] for floor in floors]


def ranks(values):
    order = np.argsort(values, kind="stable")
    out = np.empty(len(values))
    out[order] = np.arange(len(values))
    return out


def spearman(a, b):
    return float(np.corrcoef(ranks(a), ranks(b))[0, 1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--records", required=True, help="ga_records.pkl of a fast search")
    parser.add_argument("--count", type=int, default=8)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--beats", type=int, default=40000, help="beats of the whole-model runs")
    parser.add_argument("--workers", type=int, default=1)
    parser.add_argument("--out", default="build/ga-rank")
    parser.add_argument("--full-from", metavar="JSON",
                        help="take the whole-model losses from an earlier ga_rank.json")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    candidates = tables(args.count, args.seed)
    lanes = ge.FAST_DEFAULTS["lanes"]
    zl.log("ga-rank: %d tables, fast score from %s, whole-model runs of %d beats at %d lanes"
           % (len(candidates), args.records, args.beats, lanes))

    # Score with the fast replay, recording the channels unless done
    pool = multiprocessing.Pool(args.workers) if args.workers > 1 else None
    ev = ge.FastEvaluator(dict(ge.FAST_DEFAULTS), args.workers, args.out, pool)
    ev.path = args.records
    os.makedirs(os.path.dirname(os.path.abspath(args.records)), exist_ok=True)
    if ev.capture_all():
        zl.log("ga-rank: wrote the records in %s" % args.records)
    ev.start()
    tic = time.time()
    fast_losses, _ = ev.evaluate(candidates)
    zl.log("ga-rank: fast score of %d tables took %.1f s" % (len(candidates), time.time() - tic))

    # Run the five points with every table and the reference, or reuse those runs
    earlier = None
    if args.full_from:
        with open(args.full_from) as handle:
            earlier = json.load(handle)
        if earlier["tables"] != candidates or earlier["beats"] != args.beats:
            raise RuntimeError("%s holds other tables or run lengths" % args.full_from)
    jobs = []
    for index, bw in enumerate([ge.REFERENCE_BW] + candidates):
        for channel in ge.AWGN_POINTS:
            jobs.append({"lanes": lanes, "channel": channel, "beats": args.beats,
                         "bw": list(bw), "d": [0] * ge.NCOEF, "table": index})
    if earlier is None:
        tic = time.time()
        results = zl.run_all(jobs, args.workers) if pool is None else pool.map(zl.run_channel, jobs)
        zl.log("ga-rank: %d whole-model runs took %.1f s" % (len(jobs), time.time() - tic))
        snr = {}
        for result in results:
            signal, error = zl.snr_blocks(result, 1024)
            first = len(signal) // 2
            snr[result["job"]["table"], result["job"]["channel"]] = zl.snr_db(signal[first:],
                                                                             error[first:])
        mean = {t: float(np.mean([snr[t, c] for c in ge.AWGN_POINTS]))
                for t in range(len(candidates) + 1)}
    else:
        mean = {0: earlier["reference_full"]}
        for row in earlier["rows"]:
            mean[row["table"]] = earlier["reference_full"] - row["full_awgn"]
        zl.log("ga-rank: whole-model losses taken from %s" % args.full_from)

    # Compare the AWGN losses of both scores
    rows = []
    for index, bw in enumerate(candidates, start=1):
        loss, awgn = fast_losses[index - 1]
        rows.append({"table": index, "cost": sum(bw), "fast_awgn": awgn, "fast_conv": loss["conv"],
                     "fast_conv_qpsk": loss["conv-qpsk"], "full_awgn": float(mean[0] - mean[index])})
        zl.log("ga-rank: table %d, %4d bits, AWGN loss fast %6.3f dB, whole model %6.3f dB, "
               "conv %6.3f dB, conv-qpsk %6.3f dB"
               % (index, sum(bw), awgn, mean[0] - mean[index], loss["conv"], loss["conv-qpsk"]))
    rho = spearman([r["fast_awgn"] for r in rows], [r["full_awgn"] for r in rows])
    agree = int(sum((r["fast_awgn"] <= 0.4) == (r["full_awgn"] <= 0.4) for r in rows))
    zl.log("ga-rank: Spearman rank correlation %.3f, %d of %d tables on the same side of 0.4 dB"
           % (rho, agree, len(rows)))
    with open(os.path.join(args.out, "ga_rank.json"), "w") as handle:
        json.dump({"rows": rows, "spearman": rho, "same_side": agree, "beats": args.beats,
                   "fast": ge.FAST_DEFAULTS,
                   "reference_full": float(mean[0]), "tables": candidates}, handle, indent=1)
    if pool is not None:
        pool.close()
        pool.join()
    return 0


if __name__ == "__main__":
    sys.exit(main())
