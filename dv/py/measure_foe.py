#!/usr/bin/env python3
"""Settled residual of the zr_foe step on the channel set"""

import argparse
import multiprocessing
import sys

import numpy as np

import zr_link as zl

zc = zl.zc

# One LSB of FOE_FREQ in Hz at 25 GBd
LSB_HZ = 25e9 / 262144.0


def run(job):
    """Run one channel and read FOE_FREQ every 32 cycles over the second half.

    A channel that starts in QPSK gets MODE = 0 committed after reset, and one
    that switches to 16QAM gets MODE = 1 committed at the switch symbol, as
    zr_link.run_channel does, because zr_foe selects its rings by format.
    """
    bw, d = zl.tap_table(job["table"])
    link = zl.Link(job["lanes"], job["channel"], bw, d)
    settings = dict(job["settings"])
    if link.cfg["fmt"] == zc.QPSK:
        settings["MODE"] = 0
    if settings:
        link.commit(settings)
    switch = link.cfg["switch_sym"] if link.cfg["fmt"] != link.cfg["fmt2"] else -1
    if switch >= 0:
        lead = switch - 4 * job["lanes"] * 16
        link.run(max(0, lead // job["lanes"] - link.cycle))
        z, _, tx, _ = link.arrays()
        count = min(8192, len(z[0]) // 2)
        mapping = zl.align(z, tx, len(z[0]) - count - 256, count, max_delay=64)
        at = switch + mapping[0][1]
        link.commit({"MODE": 1}, at=at)
        zl.log("foe: %s, format commit at symbol %d" % (job["channel"], at))
    half = job["beats"] // 2
    link.run(half - link.cycle, report=max(1, job["beats"] // 2))
    reads = []
    while link.cycle < job["beats"]:
        link.run(31)
        word = link.read("FOE_FREQ") & 0xFFFF
        reads.append(word - 65536 if word & 0x8000 else word)
    link.close()
    freq = np.array(reads, dtype=float) * LSB_HZ
    resid = freq - link.cfg["foffset_hz"]
    return {"job": job, "mean": float(np.mean(resid)), "rms": float(np.std(resid)),
            "worst": float(np.max(np.abs(resid))), "reads": len(reads)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=8)
    parser.add_argument("--beats", type=int, default=40000)
    parser.add_argument("--channels", nargs="+")
    parser.add_argument("--limit-mhz", type=float, default=5.0, help="most settled residual")
    parser.add_argument("--table", default="prod", help="tap table: prod, ref, test or a file")
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--target", default="measure-foe", help="make target named in the output")
    args = parser.parse_args()

    settings = zl.parse_settings(args.set)
    channels = args.channels or [cfg["name"] for cfg in zc.load_set()]
    jobs = [{"lanes": args.lanes, "channel": name, "beats": args.beats, "settings": settings,
             "table": args.table}
            for name in channels]
    zl.log("foe: %d runs of %d beats at %d lanes, %s table, %s"
           % (len(jobs), args.beats, args.lanes, args.table, zl.describe(settings)))
    with multiprocessing.Pool(min(args.workers, len(jobs))) as pool:
        results = pool.map(run, jobs)

    zl.log("foe: results of make %s, %d lanes, %s table, %s"
           % (args.target, args.lanes, args.table, zl.describe(settings)))
    zl.log("foe: FOE_FREQ less the offset over the second half of the run, MHz")
    zl.log("foe: %-11s %8s %8s %8s %6s" % ("channel", "mean", "rms", "worst", "reads"))
    failed = []
    for result in results:
        name = result["job"]["channel"]
        bad = not abs(result["mean"]) <= args.limit_mhz * 1e6 or result["reads"] == 0
        zl.log("foe: %-11s %8.2f %8.2f %8.2f %6d%s"
               % (name, result["mean"] / 1e6, result["rms"] / 1e6, result["worst"] / 1e6,
                  result["reads"], "  over the limit" if bad else ""))
        if bad:
            failed.append(name)
    if failed:
        zl.log("foe: FAIL, mean residual over %.1f MHz on %s" % (args.limit_mhz, " ".join(failed)))
        return 1
    zl.log("foe: PASS, mean residual at most %.1f MHz on all %d channels" % (args.limit_mhz, len(jobs)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
