#!/usr/bin/env python3
"""Output SNR lost to the jitter of the timing loop on the AWGN channels"""

import argparse
import sys

import numpy as np

import zr_link as zl

POINTS = ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18")
TARGET_DB = 0.03

# The AWGN channels have no clock offset, so a loop that is off samples at
# the ideal phase of 0 for the whole run.
RUNS = {
    "gear": {},
    "wide": {"TR_CTRL": 0x000E0701},
    "ideal": {"TR_CTRL": 0x000E0700},
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--beats", type=int, default=40000)
    parser.add_argument("--settle", type=float, default=0.5,
                        help="fraction of the run left out as convergence")
    parser.add_argument("--channels", nargs="+", default=list(POINTS))
    parser.add_argument("--runs", nargs="+", default=["gear", "ideal"], choices=list(RUNS))
    parser.add_argument("--seeds", type=int, default=1,
                        help="noise seeds per channel, the channel's own and the next ones")
    parser.add_argument("--first-seed", type=int, default=0,
                        help="index of the first seed, 0 for the channel's own")
    parser.add_argument("--table", default="prod", help="tap table: prod, ref, test or a file")
    parser.add_argument("--set", nargs="*", help="settings REGISTER=value added to every run")
    parser.add_argument("--target", default="measure-jitter", help="make target named in the output")
    args = parser.parse_args()

    extra = zl.parse_settings(args.set)
    jobs = []
    for name in args.channels:
        seed = zl.zc.find(name)["seed"]
        for run in args.runs:
            for k in range(args.first_seed, args.first_seed + args.seeds):
                jobs.append({"lanes": args.lanes, "channel": name, "beats": args.beats,
                             "table": args.table, "settings": dict(extra, **RUNS[run]),
                             "run": run, "overrides": {"seed": seed + 1000 * k},
                             "counters_at": int(args.beats * args.settle)})
    zl.log("jitter: %d runs of %d beats at %d lanes, %s table, runs %s, %d seeds, %s"
           % (len(jobs), args.beats, args.lanes, args.table, " ".join(args.runs), args.seeds,
              zl.describe(extra)))
    results = zl.run_all(jobs, workers=None)

    # Score the settled half of every run, powers summed over the seeds
    powers = {}
    for result in results:
        job = result["job"]
        signal, error = zl.output_snr_blocks(result, 1024)
        start = int(len(signal) * args.settle)
        out = (np.sum(signal[start:]), np.sum(error[start:]))
        signal, error = zl.snr_blocks(result, 1024)
        eq = (np.sum(signal[start:]), np.sum(error[start:]))
        mid, end = result["counters_mid"], result["counters"]
        locked = mid["STATUS"] >> 11 & 1 and end["STATUS"] >> 11 & 1
        sat = end["CNT_TR_SAT"] - mid["CNT_TR_SAT"]
        zl.log("jitter: %-8s %-6s seed %d output %.2f dB, equalizer %.2f dB, timing lock %s, "
               "saturated beats %d in the second half"
               % (job["channel"], job["run"], result["cfg"]["seed"], zl.snr_db(*out),
                  zl.snr_db(*eq), "held" if locked else "not held", sat))
        acc = powers.setdefault((job["channel"], job["run"]), [0.0, 0.0, 0.0, 0.0, True, 0])
        acc[0] += out[0]
        acc[1] += out[1]
        acc[2] += eq[0]
        acc[3] += eq[1]
        acc[4] = acc[4] and bool(locked)
        acc[5] += sat
    table = {key: (zl.snr_db(a[0], a[1]), zl.snr_db(a[2], a[3]), a[4], a[5])
             for key, a in powers.items()}

    # Compare each loop with the ideal phase
    zl.log("jitter: results of make %s, %d lanes, %s table" % (args.target, args.lanes, args.table))
    zl.log("jitter: %-8s %-6s %10s %10s %10s %10s %9s %s"
           % ("channel", "run", "output", "equalizer", "out loss", "eq loss", "lock", "verdict"))
    missed = 0
    for name in args.channels:
        ideal = table.get((name, "ideal"))
        for run in args.runs:
            out, eq, locked, sat = table[name, run]
            lock = "held" if locked and not sat else "lost"
            if ideal is None or run == "ideal":
                zl.log("jitter: %-8s %-6s %10.2f %10.2f %10s %10s %9s" % (name, run, out, eq, "", "", lock))
                continue
            loss, eq_loss = ideal[0] - out, ideal[1] - eq
            verdict = ""
            if run == "gear":
                verdict = "met" if loss <= TARGET_DB else "missed"
                missed += loss > TARGET_DB
            zl.log("jitter: %-8s %-6s %10.2f %10.2f %10.3f %10.3f %9s %s"
                   % (name, run, out, eq, loss, eq_loss, lock, verdict))
    if "gear" in args.runs and "ideal" in args.runs:
        zl.log("jitter: output SNR lost to the timing loop at most %.2f dB: %s"
               % (TARGET_DB, "missed" if missed else "met"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
