#!/usr/bin/env python3
"""Decided-symbol BER on the AWGN channels against the closed-form 16QAM curve"""

import argparse
import math
import sys

import numpy as np

import zr_link as zl

zc = zl.zc

POINTS = ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18")
TARGET_DB = 0.3
MIN_ERRORS = 100


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--symbols", type=int, default=0,
                        help="symbols per polarization to run (default: 40,000 beats)")
    parser.add_argument("--settle", type=float, default=0.5,
                        help="fraction of the run left out as convergence")
    parser.add_argument("--block", type=int, default=1024,
                        help="symbols per quadrant decision")
    parser.add_argument("--channels", nargs="+", default=list(POINTS))
    parser.add_argument("--table", default="prod", help="tap table: prod, ref, test or a file")
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--allow", nargs="*", default=[], metavar="CHANNEL=DB",
                        help="gap allowed at a point whose miss is listed in the known issues")
    parser.add_argument("--target", default="measure-ber", help="make target named in the output")
    parser.add_argument("--test", action="store_true", help="end with TEST PASS or TEST FAIL")
    args = parser.parse_args()

    allowed = {}
    for item in args.allow:
        name, value = item.split("=")
        allowed[name] = float(value)

    settings = zl.parse_settings(args.set)
    beats = zl.lanes_beats(args.lanes, args.symbols) if args.symbols else 40000
    jobs = [{"lanes": args.lanes, "channel": name, "beats": beats, "settings": settings,
             "table": args.table, "counters_at": int(beats * args.settle)}
            for name in args.channels]
    zl.log("ber: %d runs of %d beats at %d lanes, %s table, %s"
           % (len(jobs), beats, args.lanes, args.table, zl.describe(settings)))
    results = zl.run_all(jobs)

    # Count bit errors of the FEC hard bits over the settled part
    rows = []
    for result in results:
        name = result["job"]["channel"]
        errors = bits = turns = short_errors = 0
        for p in range(2):
            hard = result["hard"][p]
            first = int(len(hard) * args.settle)
            err, count, turn = zl.bit_errors(hard[first:], result["ref"][p][first:],
                                             result["ref_fmt"][p][first:], args.block)
            errors += int(err.sum())
            bits += int(count.sum())
            turns += int(np.count_nonzero(np.diff(turn)))

            # Repeat with a quadrant per 64 symbols, which hides most of a slip
            err, _, _ = zl.bit_errors(hard[first:], result["ref"][p][first:],
                                      result["ref_fmt"][p][first:], 64)
            short_errors += int(err.sum())
        snr = result["cfg"]["snr_db"]
        ber = errors / bits
        curve = float(zc.ber_16qam(snr))
        if not errors:
            gap = float("nan")
        elif ber >= zc.ber_16qam(-10.0):
            gap = float("inf")
        else:
            gap = snr - zc.snr_for_ber_16qam(ber)
        signal, error = zl.output_snr_blocks(result, 1024)
        start = int(len(signal) * args.settle)
        out_snr = zl.snr_db(signal[start:], error[start:])
        slips = result["counters"]["CNT_SLIP"]
        settled_slips = slips - result["counters_mid"]["CNT_SLIP"]
        rows.append((name, snr, bits // 8, errors, ber, curve, gap, out_snr, turns,
                     settled_slips, slips, short_errors / bits))
        zl.log("ber: %-8s %d errors in %d bits, quadrant changes %d, CNT_SLIP %d over the "
               "second half and %d over the run"
               % (name, errors, bits, turns, settled_slips, slips))

    # Report against the closed-form curve
    zl.log("ber: results of make %s, %d lanes, %s table, %s"
           % (args.target, args.lanes, args.table, zl.describe(settings)))
    zl.log("ber: %-8s %6s %10s %8s %10s %10s %7s %8s %7s %6s %6s %10s %s"
           % ("channel", "Es/N0", "symbols", "errors", "BER", "curve", "gap dB", "out SNR",
              "turns", "slips", "run", "BER 64", "verdict"))
    # A point fails past its limit, with too few errors to resolve the gap,
    # or on a gap that is not finite
    failures = []
    listed = []
    for name, snr, symbols, errors, ber, curve, gap, out_snr, turns, slips, run_slips, short in rows:
        limit = allowed.get(name, TARGET_DB)
        verdict = "met"
        if errors < MIN_ERRORS:
            verdict = "fails, %d errors, fewer than %d" % (errors, MIN_ERRORS)
        elif not math.isfinite(gap):
            verdict = "fails, gap not finite"
        elif gap > limit:
            verdict = "fails, missed"
        elif gap > TARGET_DB:
            verdict = "missed, within the listed %.2f dB" % limit
            listed.append(name)
        if verdict.startswith("fails"):
            failures.append("%s %s (gap %.3f dB, limit %.2f dB)" % (name, verdict[7:], gap, limit))
        zl.log("ber: %-8s %6.1f %10d %8d %10.3e %10.3e %7.3f %8.2f %7d %6d %6d %10.3e %s"
               % (name, snr, symbols, errors, ber, curve, gap, out_snr, turns, slips, run_slips,
                  short, verdict))
    zl.log("ber: target 4 (gap at most %g dB%s) %s"
           % (TARGET_DB, "".join(", %s at most %.2f dB as listed" % item
                                 for item in sorted(allowed.items())),
              "missed, " + "; ".join(failures) if failures
              else "missed within the listed figures" if listed else "met"))
    if args.test:
        print("TEST %s %s" % ("FAIL" if failures else "PASS", args.target)
              + (": " + "; ".join(failures) if failures else ""), flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
