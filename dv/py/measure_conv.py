#!/usr/bin/env python3
"""Convergence from cold start and after the QPSK-to-16QAM commit"""

import argparse
import math
import sys

import numpy as np

import zr_link as zl

CHUNK = 1024
TARGET_SYMBOLS = 262144
TARGET_DB = 0.5


def convergence(signal, error, start, window, steady_from):
    """Symbols from start until the sliding SNR first reaches, and then stays
    within, TARGET_DB of the steady state measured from steady_from on."""
    signal = signal[start:]
    error = error[start:]
    steady = zl.snr_db(signal[steady_from - start:], error[steady_from - start:])
    kernel = np.ones(window)
    sliding = 10.0 * np.log10(np.convolve(signal, kernel, "valid") /
                              np.convolve(error, kernel, "valid"))
    inside = np.nan_to_num(sliding, nan=-np.inf) >= steady - TARGET_DB
    reach = int(np.argmax(inside)) if inside.any() else None
    outside = np.nonzero(~inside)[0]
    stay = int(outside[-1]) + 1 if len(outside) else 0
    to_symbols = lambda w: None if w is None or w >= len(sliding) else (w + window) * CHUNK
    return steady, to_symbols(reach), to_symbols(stay), sliding


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--symbols", type=int, default=2097152,
                        help="symbols per polarization to run")
    parser.add_argument("--window", type=int, default=16384,
                        help="sliding SNR window in symbols per polarization")
    parser.add_argument("--table", default="prod", help="tap table: prod, ref, test or a file")
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--target", default="measure-conv", help="make target named in the output")
    parser.add_argument("--test", action="store_true", help="end with TEST PASS or TEST FAIL")
    args = parser.parse_args()

    settings = zl.parse_settings(args.set)
    beats = zl.lanes_beats(args.lanes, args.symbols)
    jobs = [{"lanes": args.lanes, "channel": "conv", "beats": beats, "settings": settings,
             "table": args.table},
            {"lanes": args.lanes, "channel": "conv-qpsk", "beats": beats,
             "settings": dict(settings, MODE=0), "table": args.table}]
    zl.log("conv: 2 runs of %d beats at %d lanes, %s table, %s"
           % (beats, args.lanes, args.table, zl.describe(settings)))
    results = zl.run_all(jobs)

    rows = []
    window = args.window // CHUNK
    for result in results:
        name = result["job"]["channel"]
        start = 0
        if result["commit_at"] is not None:
            start = -(-result["commit_at"] // CHUNK)
        for kind, blocks in (("output", zl.output_snr_blocks), ("equalizer", zl.snr_blocks)):
            signal, error = blocks(result, CHUNK)
            steady_from = start + (len(signal) - start) // 2
            steady, reach, stay, sliding = convergence(signal, error, start, window, steady_from)
            trace = " ".join("%.1f" % v for v in sliding[:32 * window:window])
            zl.log("conv: %s %s SNR over %d symbols, every %d symbols from symbol %d: %s"
                   % (name, kind, args.window, args.window, start * CHUNK, trace))
            rows.append((name, kind, start * CHUNK, steady, reach, stay))
        turns = int(zl.output_blocks(result, CHUNK)[2][start:].sum())
        zl.log("conv: %s %d quadrant changes, mapping %s, counters %s"
               % (name, turns, result["mapping"], result["counters"]))

    # Judge the output SNR of both runs, and show the equalizer SNR beside it
    zl.log("conv: results of make %s, %d lanes, %s table, %s"
           % (args.target, args.lanes, args.table, zl.describe(settings)))
    zl.log("conv: %-10s %-10s %10s %8s %10s %10s %s"
           % ("channel", "SNR", "from", "steady", "reached", "stays", "verdict"))
    failures = []
    for name, kind, start, steady, reach, stay in rows:
        if kind != "output":
            verdict = "not judged"
        elif not math.isfinite(steady):
            verdict = "missed, steady state not finite"
        elif reach is None:
            verdict = "missed, never reached"
        elif reach > TARGET_SYMBOLS:
            verdict = "missed"
        else:
            verdict = "met"
        if verdict.startswith("missed"):
            failures.append("%s %s, reached at %s symbols" % (name, verdict, reach))
        zl.log("conv: %-10s %-10s %10d %8.2f %10s %10s %s"
               % (name, kind, start, steady, reach, stay, verdict))
    if results[1]["commit_at"] is None:
        failures.append("conv-qpsk has no format commit")
    zl.log("conv: target 3 (%d symbols) %s"
           % (TARGET_SYMBOLS, "missed, " + "; ".join(failures) if failures else "met"))
    if args.test:
        print("TEST %s %s" % ("FAIL" if failures else "PASS", args.target)
              + (": " + "; ".join(failures) if failures else ""), flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
