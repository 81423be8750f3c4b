#!/usr/bin/env python3
"""Bit-wise GMI of the FEC port LLRs at the stated LSB weight and at the best weight"""

import argparse
import math
import sys

import numpy as np
from scipy.optimize import minimize_scalar

import zr_link as zl
import zr_model

zc = zl.zc

POINTS = ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18")
TARGET_BITS = 0.01
LLR_MAX = 31
ES = 0.625


def stated_weight(lanes):
    """LSB weight in nats that zr_mon aims at with the reset MON_LLR gain.

    zr_mon sets S = G * SNR (Q4.4 scale, G = GAIN / 256) and zr_dmap sends
    S times the max-log distance difference, while the LLR in nats is that
    difference times SNR / Es. One LSB is therefore 1 / (G Es) nats.
    """
    regs = zr_model.register_map(zl.REGS_DOC, lanes)
    gain = (regs["MON_LLR"][1] & 0xFF) / 256.0
    return 1.0 / (gain * ES)


def tx_bits(levels):
    """Bits of the FEC port for integer levels: sign 1 when negative, amplitude 1 inside."""
    return np.stack([levels.real < 0, np.abs(levels.real) < 2,
                     levels.imag < 0, np.abs(levels.imag) < 2]).astype(np.int8)


def quadrant_levels(out, ref, sub):
    """Transmitted levels turned by the quadrant that each block of sub symbols shows."""
    size = len(out) // sub * sub
    o = out[:size].reshape(-1, sub)
    r = ref[:size].reshape(-1, sub)
    corr = np.stack([np.real(np.sum(o * np.conj(r * (1j) ** t), axis=1)) for t in range(4)])
    turn = np.argmax(corr, axis=0)
    return (r * ((1j) ** turn)[:, None]).reshape(-1)


def gmi(llr, bits, weight):
    """Sum over the four bits of 1 - E log2(1 + exp(-(1 - 2c) w L)), bits per symbol."""
    sign = 1.0 - 2.0 * bits
    loss = np.logaddexp(0.0, -sign * weight * llr) / math.log(2.0)
    return float(np.sum(1.0 - loss.mean(axis=1)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--beats", type=int, default=40000)
    parser.add_argument("--settle", type=float, default=0.5,
                        help="fraction of the run left out as convergence")
    parser.add_argument("--channels", nargs="+", default=list(POINTS))
    parser.add_argument("--table", default="prod", help="tap table: prod, ref, test or a file")
    parser.add_argument("--weight", type=float, default=0.0,
                        help="stated LSB weight in nats (default: from the MON_LLR reset gain)")
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--target", default="measure-gmi", help="make target named in the output")
    args = parser.parse_args()

    settings = zl.parse_settings(args.set)
    weight = args.weight or stated_weight(args.lanes)
    jobs = [{"lanes": args.lanes, "channel": name, "beats": args.beats, "table": args.table,
             "settings": settings} for name in args.channels]
    zl.log("gmi: %d runs of %d beats at %d lanes, %s table, %s, stated weight %.3f nat per LSB"
           % (len(jobs), args.beats, args.lanes, args.table, zl.describe(settings), weight))
    results = zl.run_all(jobs)

    rows = []
    for result in results:
        name = result["job"]["channel"]
        llrs, bits = [], []
        for p in range(2):
            first = int(len(result["out"][p]) * args.settle)
            first -= first % 64
            levels = quadrant_levels(result["out"][p][first:], result["ref"][p][first:], 64)
            llrs.append(result["llr"][p][first:first + len(levels)].T.astype(np.float64))
            bits.append(tx_bits(levels))
        llr = np.concatenate(llrs, axis=1)
        bit = np.concatenate(bits, axis=1)

        # Find the weight that maximizes the GMI
        best = minimize_scalar(lambda w: -gmi(llr, bit, w), bounds=(0.05 * weight, 20.0 * weight),
                               method="bounded", options={"xatol": 1e-4 * weight})
        at_stated = gmi(llr, bit, weight)
        at_best = -best.fun
        full = float(np.mean(np.abs(llr) >= LLR_MAX))
        signal, error = zl.output_snr_blocks(result, 1024)
        start = int(len(signal) * args.settle)
        out_snr = zl.snr_db(signal[start:], error[start:])
        rows.append((name, out_snr, at_stated, best.x, at_best, full))
        zl.log("gmi: %-8s %d symbols, GMI %.4f at the stated weight, %.4f at %.3f nat per LSB, "
               "%.2f %% at full scale" % (name, llr.shape[1], at_stated, at_best, best.x, 100 * full))

    zl.log("gmi: results of make %s, %d lanes, %s table, %s, stated weight %.3f nat per LSB"
           % (args.target, args.lanes, args.table, zl.describe(settings), weight))
    zl.log("gmi: %-8s %8s %10s %10s %10s %10s %10s %s"
           % ("channel", "out SNR", "GMI", "best w", "GMI best", "loss", "full", "verdict"))
    missed = 0
    for name, out_snr, at_stated, best_w, at_best, full in rows:
        loss = at_best - at_stated
        verdict = "within" if loss <= TARGET_BITS else "not within"
        missed += loss > TARGET_BITS
        zl.log("gmi: %-8s %8.2f %10.4f %10.3f %10.4f %10.4f %9.2f%% %s %.2f bit"
               % (name, out_snr, at_stated, best_w, at_best, loss, 100 * full, verdict, TARGET_BITS))
    zl.log("gmi: GMI at the stated weight within %.2f bit of the best at every point: %s"
           % (TARGET_BITS, "no" if missed else "yes"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
