#!/usr/bin/env python3
"""Signal amplitude of the equalizer output and of the decided symbols on the AWGN channels"""

import argparse
import math
import sys

import numpy as np

import zr_link as zl

zc = zl.zc

POINTS = ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18")
# rms of the 16QAM levels of the reset radii (plus or minus 0.25 and 0.75)
NOMINAL = math.sqrt(0.625)


def equalizer_gain(result, block):
    """Real gain of mimo_* against the unit-power reference, after data-aided phase."""
    gains = []
    for p in range(2):
        z = result["z"][p]
        ref = zc.normalize(result["ref"][p], np.maximum(result["ref_fmt"][p], 0))
        rot = z * np.conj(zl.phase_track(z, ref, zl.phase_half_window(result["cfg"])))
        nblk = len(z) // block
        rot = rot[:nblk * block].reshape(nblk, block)
        ref = ref[:nblk * block].reshape(nblk, block)
        gains.append(np.real(np.sum(rot * np.conj(ref), axis=1)) / np.sum(np.abs(ref) ** 2, axis=1))
    return (gains[0] + gains[1]) / 2


def output_gain(result, block, sub=64):
    """Real gain of the symbols at the FEC port, quadrant chosen per sub symbols."""
    gains = []
    for p in range(2):
        fmt = result["ref_fmt"][p]
        nblk = len(fmt) // block
        size = nblk * block
        out = result["out"][p][:size].reshape(-1, sub)
        ref = zc.normalize(result["ref"][p][:size], np.maximum(fmt[:size], 0)).reshape(-1, sub)
        corr = np.stack([np.real(np.sum(out * np.conj(ref * (1j) ** t), axis=1)) for t in range(4)])
        ref = ref * ((1j) ** np.argmax(corr, axis=0))[:, None]
        out = out.reshape(nblk, block)
        ref = ref.reshape(nblk, block)
        gains.append(np.real(np.sum(out * np.conj(ref), axis=1)) / np.sum(np.abs(ref) ** 2, axis=1))
    return (gains[0] + gains[1]) / 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--beats", type=int, default=40000)
    parser.add_argument("--settle", type=float, default=0.5,
                        help="fraction of the run left out as convergence")
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--channels", nargs="+", default=list(POINTS))
    parser.add_argument("--table", default="prod", help="tap table: prod, ref, test or a file")
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--target", default="measure-amp", help="make target named in the output")
    args = parser.parse_args()

    settings = zl.parse_settings(args.set)
    jobs = [{"lanes": args.lanes, "channel": name, "beats": args.beats, "settings": settings,
             "table": args.table} for name in args.channels]
    zl.log("amp: %d runs of %d beats at %d lanes, %s table, %s"
           % (len(jobs), args.beats, args.lanes, args.table, zl.describe(settings)))
    results = zl.run_all(jobs, workers=min(args.workers, len(jobs)))

    # Report the settled gains against the nominal levels
    zl.log("amp: results of make %s, %d lanes, %s table, %s"
           % (args.target, args.lanes, args.table, zl.describe(settings)))
    zl.log("amp: %-8s %6s %12s %12s %12s" % ("channel", "Es/N0", "equalizer", "FEC port", "FEC spread"))
    for result in results:
        eq = equalizer_gain(result, 1024)
        out = output_gain(result, 1024)
        first = int(len(eq) * args.settle)
        eq = eq[first:] / NOMINAL
        out = out[first:] / NOMINAL
        zl.log("amp: %-8s %6.1f %12.4f %12.4f %12.4f"
               % (result["job"]["channel"], result["cfg"]["snr_db"], np.nanmean(eq),
                  np.nanmean(out), np.nanstd(out)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
