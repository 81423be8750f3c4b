#!/usr/bin/env python3
"""Rank agreement of the fast score with the target 1 runs at 52 lanes"""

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

PRODUCT = os.path.join(zl.ROOT, "rtl", "include", "zr_taps_prod.vh")

# Whole-model settings of the target 1 runs, with the LLR scale fixed for the output SNR
TARGET1_SET = ["DMAP_CTRL=0x20"]


def tables(count, seed):
    """Tables drawn as in the initial population, with floors spread from 4 to 13,
    then the product table and the product table one bit narrower everywhere."""
    rng = random.Random(seed)
    floors = np.linspace(4, 13, count).round().astype(int)
    out = [[rng.randint(int(floor), 15) for _ in range(ge.NCOEF)] for floor in floors]
    product, _ = zl.zr_model.read_tap_table(PRODUCT)
    out.append(list(product))
    out.append([max(0, b - 1) for b in product])
    return out


def ranks(values):
    order = np.argsort(values, kind="stable")
    out = np.empty(len(values))
    out[order] = np.arange(len(values))
    return out


def spearman(a, b):
    return float(np.corrcoef(ranks(a), ranks(b))[0, 1])


def full_job(job):
    """One target 1 run, reduced to its output and equalizer SNR over the second half."""
    result = zl.run_channel(job)
    values = []
    for blocks in (zl.output_snr_blocks, zl.snr_blocks):
        signal, error = blocks(result, 1024)
        first = len(signal) // 2
        values.append(float(zl.snr_db(signal[first:], error[first:])))
    return {"table": job["label"], "channel": job["channel"], "bw": job["bw"],
            "output": values[0], "equalizer": values[1],
            "CNT_TAP_SAT": int(result["counters"]["CNT_TAP_SAT"])}


def run_full(args, candidates):
    """Whole-model runs of the five points for the reference and every table.

    Every finished run is appended to a file at once, so that a stopped
    measurement goes on where it ended.
    """
    path = os.path.join(args.out, "ga_rank_full.jsonl")
    done = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                row = json.loads(line)
                done[tuple(row["bw"]), row["channel"]] = row
    settings = zl.parse_settings(TARGET1_SET)
    jobs = []

    # Product tables first, then cheap and costly tables in turn
    drawn = len(candidates) - 2
    order = [0, drawn + 1, drawn + 2] + sorted(range(1, drawn + 1), key=lambda i: (i % 2, i))
    everything = [ge.REFERENCE_BW] + candidates
    for index in order:
        for channel in ge.AWGN_POINTS:
            if (tuple(everything[index]), channel) in done:
                continue
            jobs.append({"lanes": args.lanes, "channel": channel, "beats": args.beats,
                         "settings": settings, "bw": list(everything[index]),
                         "d": [0] * ge.NCOEF, "label": index})
    zl.log("ga-rank: %d whole-model runs of %d beats at %d lanes to go, %d done, %d workers"
           % (len(jobs), args.beats, args.lanes, len(done), args.workers))
    tic = time.time()
    with multiprocessing.Pool(args.workers) as pool:
        for count, row in enumerate(pool.imap_unordered(full_job, jobs, chunksize=1), 1):
            with open(path, "a") as handle:
                handle.write(json.dumps(row) + "\n")
            done[tuple(row["bw"]), row["channel"]] = row
            zl.log("ga-rank: run %d of %d, table %d %-8s output %6.2f dB, equalizer %6.2f dB, "
                   "%.0f s" % (count, len(jobs), row["table"], row["channel"], row["output"],
                               row["equalizer"], time.time() - tic))
    return done


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--records", required=True, help="ga_records.pkl of a fast search")
    parser.add_argument("--count", type=int, default=10, help="drawn tables")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--beats", type=int, default=40000, help="beats of the whole-model runs")
    parser.add_argument("--workers", type=int, default=1)
    parser.add_argument("--out", default="build/ga-rank")
    parser.add_argument("--full-only", action="store_true",
                        help="only the whole-model runs, without the fast score")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    candidates = tables(args.count, args.seed)
    zl.log("ga-rank: %d tables from %d to %d bits, whole-model runs as make measure-target1"
           % (len(candidates), min(map(sum, candidates)), max(map(sum, candidates))))
    if args.full_only:
        run_full(args, candidates)
        return 0

    # Score the same tables with the fast score of the search
    pool = multiprocessing.Pool(args.workers) if args.workers > 1 else None
    try:
        ev = ge.FastEvaluator(dict(ge.FAST_DEFAULTS), args.workers,
                              os.path.dirname(os.path.abspath(args.records)), pool)
        ev.path = args.records
        if ev.capture_all():
            zl.log("ga-rank: wrote the records in %s" % args.records)
        ev.start()

        # Score every table sampled and on the whole window in turn, so that both
        # see the same load
        tic = time.time()
        jobs = []
        for bw in candidates:
            for sampled in (True, False):
                jobs.append(dict(ev.expand(bw)[0], sampled=sampled))
        results = pool.map(ge.fast_table, jobs, chunksize=1) if pool else \
            [ge.fast_table(job) for job in jobs]
        fast_losses = []
        window_losses = []
        cpu = {"sampled": 0.0, "window": 0.0}
        for index in range(len(candidates)):
            for sampled, kind, out in ((True, "sampled", fast_losses),
                                       (False, "window", window_losses)):
                channels = results[2 * index + (0 if sampled else 1)]
                ev.sampled = sampled
                out.append(ev.losses(channels))
                cpu[kind] += sum(r["cpu"] for r in channels) / len(candidates)
        zl.log("ga-rank: %d tables scored sampled and on the whole window in %.1f s, CPU time "
               "per table %.2f s sampled, %.2f s on every lane of every beat and the whole window"
               % (len(candidates), time.time() - tic, cpu["sampled"], cpu["window"]))
    finally:
        if pool is not None:
            pool.close()
            pool.join()

    done = run_full(args, candidates)

    # Average the five points of every table, as measure-target1 does
    def mean(bw, kind):
        return float(np.mean([done[tuple(bw), c][kind] for c in ge.AWGN_POINTS]))

    reference = {kind: mean(ge.REFERENCE_BW, kind) for kind in ("output", "equalizer")}
    rows = []
    for index, bw in enumerate(candidates, start=1):
        loss, awgn = fast_losses[index - 1]
        row = {"table": index, "cost": sum(bw), "fast_awgn": awgn, "fast_conv": loss["conv"],
               "fast_conv_qpsk": loss["conv-qpsk"], "window_awgn": window_losses[index - 1][1],
               "window_channels": window_losses[index - 1][0], "fast_channels": loss,
               "full_equalizer": reference["equalizer"] - mean(bw, "equalizer"),
               "full_output": reference["output"] - mean(bw, "output"),
               "tap_sat": sum(done[tuple(bw), c]["CNT_TAP_SAT"] for c in ge.AWGN_POINTS)}
        rows.append(row)
        zl.log("ga-rank: table %2d, %4d bits, AWGN loss fast %6.3f dB (whole window %6.3f dB), "
               "whole model equalizer %6.3f dB, output %6.3f dB, conv %6.3f dB, "
               "conv-qpsk %6.3f dB"
               % (index, row["cost"], awgn, row["window_awgn"], row["full_equalizer"],
                  row["full_output"], loss["conv"], loss["conv-qpsk"]))

    # Compare the fast loss with both losses of the whole model
    fast = [r["fast_awgn"] for r in rows]
    summary = {}
    for kind in ("equalizer", "output"):
        full = [r["full_" + kind] for r in rows]
        errors = [abs(a - b) for a, b in zip(fast, full)]
        near = [e for e, f in zip(errors, full) if f <= 1.0]
        summary[kind] = {"spearman": spearman(fast, full), "max_error": max(errors),
                         "max_error_under_1db": max(near) if near else None,
                         "same_side": int(sum((a <= 0.4) == (b <= 0.4)
                                              for a, b in zip(fast, full)))}
        zl.log("ga-rank: against the %s SNR loss, Spearman %.3f, largest error %.3f dB "
               "(%s dB on tables under 1 dB), %d of %d tables on the same side of 0.4 dB"
               % (kind, summary[kind]["spearman"], summary[kind]["max_error"],
                  "%.3f" % max(near) if near else "none", summary[kind]["same_side"], len(rows)))
    sample = max(abs(r["fast_awgn"] - r["window_awgn"]) for r in rows)
    channel = max(abs(r["fast_channels"][c] - r["window_channels"][c])
                  for r in rows for c in ge.AWGN_POINTS)
    near = max(abs(r["fast_awgn"] - r["window_awgn"]) for r in rows if r["window_awgn"] <= 1.0)
    summary["sample"] = {"max_awgn_change": sample, "max_channel_change": channel,
                         "max_awgn_change_under_1db": near}
    zl.log("ga-rank: the sample of the AWGN window changes the average AWGN loss by at most "
           "%.4f dB (%.4f dB on tables under 1 dB), and one point's loss by at most %.4f dB"
           % (sample, near, channel))
    with open(os.path.join(args.out, "ga_rank.json"), "w") as handle:
        json.dump({"rows": rows, "summary": summary, "beats": args.beats, "cpu": cpu,
                   "fast": ge.FAST_DEFAULTS, "reference_full": reference,
                   "tables": candidates}, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
