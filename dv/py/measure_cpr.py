#!/usr/bin/env python3
"""Carrier recovery: output SNR, quadrant changes and slip count at the FEC port"""

import argparse
import multiprocessing
import sys

import numpy as np

import zr_link as zl

CHANNELS = ("awgn-16", "awgn-18", "conv", "foe-p2g", "foe-m2g", "rot-fast")


def run(job):
    """Run one channel and line the FEC port up with the transmitted symbols.

    The alignment uses the symbols at the FEC port, which carry no frequency
    offset, where zr_link aligns on mimo_*.
    """
    link = zl.Link(job["lanes"], job["channel"])
    if job["settings"]:
        link.commit(job["settings"])
    half = job["beats"] // 2
    link.run(half - link.cycle, report=max(1, job["beats"] // 4))
    slips_half = link.read("CNT_SLIP")
    link.run(job["beats"] - link.cycle, report=max(1, job["beats"] // 4))
    slips = link.read("CNT_SLIP")
    z, hard, tx, fmt = link.arrays()
    out = link.out_symbols
    link.close()

    n = min(len(out[0]), len(tx[0]) - 256)
    count = min(16384, n // 4)
    mapping = zl.align(out, tx, n - count - 256, count)
    ref, ref_fmt = zl.matched_tx(tx, fmt, mapping, n)
    result = {"ref": ref, "ref_fmt": ref_fmt, "out": out[:, :n]}
    signal, error, turns = zl.output_blocks(result, 1024)
    first = len(signal) // 2
    return {"job": job, "snr": zl.snr_db(signal[first:], error[first:]),
            "turns": int(np.nansum(turns[first:])), "all_turns": int(np.nansum(turns)),
            "slips": slips, "late_slips": slips - slips_half, "symbols": (len(signal) - first) * 1024, "mapping": mapping}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--beats", type=int, default=40000)
    parser.add_argument("--channels", nargs="+", default=list(CHANNELS))
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--target", default="measure-cpr", help="make target named in the output")
    args = parser.parse_args()

    settings = zl.parse_settings(args.set)
    jobs = [{"lanes": args.lanes, "channel": name, "beats": args.beats, "settings": settings}
            for name in args.channels]
    zl.log("cpr: %d runs of %d beats at %d lanes, %s"
           % (len(jobs), args.beats, args.lanes, zl.describe(settings)))
    with multiprocessing.Pool(min(args.workers, len(jobs))) as pool:
        results = pool.map(run, jobs)

    zl.log("cpr: results of make %s, %d lanes, %s" % (args.target, args.lanes, zl.describe(settings)))
    zl.log("cpr: second half of the run, then the whole run")
    zl.log("cpr: %-9s %10s %8s %8s %8s %8s %s" % ("channel", "output", "turns", "slips", "turns",
                                                 "slips", "mapping"))
    for result in results:
        zl.log("cpr: %-9s %7.2f dB %8d %8d %8d %8d %s"
               % (result["job"]["channel"], result["snr"], result["turns"], result["late_slips"],
                  result["all_turns"], result["slips"], result["mapping"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
