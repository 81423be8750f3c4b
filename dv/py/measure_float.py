#!/usr/bin/env python3
"""AWGN accuracy of the double-precision model beside the bit-accurate model"""

import argparse
import math
import sys

import numpy as np

import zr_float as zf
import zr_link as zl

zc = zl.zc

POINTS = ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18")
TARGET_DB = 0.3
MIN_ERRORS = 100
NOMINAL_RMS = math.sqrt(0.625)

# The output SNR of the bit-accurate model is rebuilt from the LLRs, which
# needs the fixed scale of 32 rather than the scale from the SNR estimate.
FIXED_SETTINGS = {"DMAP_CTRL": 0x20}
ZR_TAP_BASE = 0x800
CMT_ARM_PRE = 0x5


# Commit sequences replayed on both models, as in the top-level tests. The
# double-precision model has no loss-of-signal path and runs on through a loss.
CASES = {
    "cold": ("conv", "no commit, as in top-lock-cold", lambda: []),
    "preload": ("conv", "spike sets of 20000, 24576 and 22000 with a tail of 410 on tap 9, "
                "loaded at beats 2184, 3410 and 4637 as in top-lock-preload",
                lambda: [(2184, "taps", preload_taps(20000)), (3410, "taps", preload_taps(24576)),
                         (4637, "taps", preload_taps(22000))]),
    "rot": ("rot-fast", "no commit", lambda: []),
    "mrot": ("rot-fast", "m from 8 to 1 at beat 4000, to 4 at 5000, to 2 at 6000, to 8 at 7000",
             lambda: [(4000, "msel", 0), (5000, "msel", 2), (6000, "msel", 1), (7000, "msel", 3)]),
    "los-long": ("conv", "input lost from beat 8000 to beat 14144, as in top-lock-los-long",
                 lambda: [(8000, "los", 1), (14144, "los", 0)]),
}
CASE_BEATS = {"cold": 23040, "los-long": 23040}


def preload_taps(spike):
    taps = np.zeros((4, zf.NTAPS), dtype=np.complex128)
    taps[0, zf.CENTRE] = taps[3, zf.CENTRE] = spike / 32768.0
    taps[:, zf.CENTRE - 1] += 410 / 32768.0
    return taps


def replay_fixed(channel, lanes, beats, events):
    """Replay a commit sequence on the bit-accurate model, each commit at the
    first symbol of its beat, with the fixed LLR scale."""
    link = zl.Link(lanes, channel)
    link.commit(FIXED_SETTINGS)
    for beat, name, value in sorted(events, key=lambda event: event[0]):
        # leave room for the writes and the lead that zr_csr asks for
        link.run(max(0, beat - 150 - link.cycle))
        if name == "taps":
            for c in range(4 * zf.NTAPS):
                tap = value[c // zf.NTAPS, c % zf.NTAPS]
                word = (int(round(tap.imag * 32768)) & 0xFFFF) << 16 | int(round(tap.real * 32768)) & 0xFFFF
                link.model.write(ZR_TAP_BASE + 4 * c, word)
                link.step()
            link.write("CMT_IDX_LO", beat * lanes)
            link.write("CMT_IDX_HI", 0)
            link.write("INT_STATUS", 0x1F)
            link.write("CMT_CTRL", CMT_ARM_PRE)
            while not link.read("STATUS") & 0x8:
                pass
        elif name == "msel":
            link.commit({"UPD_CTRL": link.read("UPD_CTRL") & ~0x3 | value}, at=beat * lanes)
        elif name == "los":
            link.run(beat - link.cycle)
            link.chan.set_los(value)
    link.run(beats - link.cycle)
    z, hard, tx, fmt = link.arrays()
    out = link.out_symbols
    cfg = link.cfg
    link.close()
    n = min(len(z[0]), len(hard[0]), len(tx[0]) - 256)
    count = min(16384, n // 4)
    mapping = zl.align(z, tx, n - count - 256, count)
    ref, ref_fmt = zl.matched_tx(tx, fmt, mapping, n)
    return {"cfg": cfg, "z": [zp[:n] for zp in z], "out": out[:, :n], "ref": ref,
            "ref_fmt": ref_fmt}


def run_case(name, lanes, beats, chunk=1024):
    """Replay a commit sequence on both models and print their course side by side."""
    channel, what, events = CASES[name]
    results = {"float": zf.run_float({"lanes": lanes, "channel": channel, "beats": beats,
                                      "float_settings": {"events": events()}}),
               "fixed": replay_fixed(channel, lanes, beats, events())}
    zl.log("float: case %s on %s at %d lanes, %s" % (name, channel, lanes, what))
    symbols = chunk * lanes
    for model, result in results.items():
        signal, error, turns = zl.output_blocks(result, symbols)
        eq_signal, eq_error = zl.snr_blocks(result, symbols)
        for n in range(len(signal)):
            amp = np.sqrt(np.mean([np.mean(np.abs(z[n * symbols:(n + 1) * symbols]) ** 2)
                                   for z in result["z"]])) / NOMINAL_RMS
            zl.log("%s: case %s, beats %5d to %5d: equalizer SNR %6.2f dB, output SNR %6.2f dB, "
                   "amplitude %.3f, %3d quadrant changes"
                   % (model, name, n * chunk, (n + 1) * chunk,
                      zl.snr_db(eq_signal[n:n + 1], eq_error[n:n + 1]),
                      zl.snr_db(signal[n:n + 1], error[n:n + 1]), amp, turns[n]))


def run_job(job):
    if job["model"] == "float":
        return zf.run_float(job)
    return zl.run_channel(job)


def figures(result, settle, block):
    """Accuracy figures of one run over its settled part."""
    row = {}
    signal, error = zl.snr_blocks(result, block)
    first = int(len(signal) * settle)
    row["eq"] = zl.snr_db(signal[first:], error[first:])
    signal, error, turns = zl.output_blocks(result, block)
    row["out"] = zl.snr_db(signal[first:], error[first:])
    row["turns"] = int(turns[first:].sum())
    start = first * block
    row["amp"] = float(np.sqrt(np.mean([np.mean(np.abs(z[start:]) ** 2) for z in result["z"]])))
    row["amp"] /= NOMINAL_RMS
    errors = bits = short = 0
    for p in range(2):
        hard = result["hard"][p][start:]
        ref = result["ref"][p][start:]
        fmt = result["ref_fmt"][p][start:]
        err, count, _ = zl.bit_errors(hard, ref, fmt, 1024)
        errors += int(err.sum())
        bits += int(count.sum())
        err, _, _ = zl.bit_errors(hard, ref, fmt, 64)
        short += int(err.sum())
    row["errors"] = errors
    row["symbols"] = bits // 8
    row["ber"] = errors / bits
    row["ber64"] = short / bits
    snr = result["cfg"]["snr_db"]
    row["curve"] = float(zc.ber_16qam(snr))
    if not errors:
        row["gap"] = float("nan")
    elif row["ber"] >= zc.ber_16qam(-10.0):
        row["gap"] = float("inf")
    else:
        row["gap"] = snr - zc.snr_for_ber_16qam(row["ber"])
    return row


def verdict(row):
    if row["errors"] < MIN_ERRORS:
        return "too few errors"
    return "met" if abs(row["gap"]) <= TARGET_DB else "missed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=52)
    parser.add_argument("--symbols", type=int, default=0,
                        help="symbols per polarization to run (default: 40,000 beats)")
    parser.add_argument("--settle", type=float, default=0.5,
                        help="fraction of the run left out as convergence")
    parser.add_argument("--block", type=int, default=1024, help="symbols per SNR block")
    parser.add_argument("--channels", nargs="+", default=list(POINTS))
    parser.add_argument("--float-only", action="store_true",
                        help="run the double-precision model alone")
    parser.add_argument("--smoke", action="store_true",
                        help="end with TEST PASS when the 18 dB BER is within the target of the curve")
    parser.add_argument("--target", default="measure-float", help="make target named in the output")
    parser.add_argument("--set", nargs="*", default=[],
                        help="REGISTER=value words committed on the bit-accurate model as well")
    parser.add_argument("--case", choices=sorted(CASES),
                        help="replay a commit sequence of a top-level test instead")
    args = parser.parse_args()

    if args.case:
        beats = zl.lanes_beats(args.lanes, args.symbols) if args.symbols else CASE_BEATS.get(args.case, 12000)
        run_case(args.case, args.lanes, beats)
        return 0

    beats = zl.lanes_beats(args.lanes, args.symbols) if args.symbols else 40000
    fixed_settings = dict(FIXED_SETTINGS, **zl.parse_settings(args.set))
    models = ["float"] if args.float_only else ["float", "fixed"]
    jobs = [{"lanes": args.lanes, "channel": name, "beats": beats, "model": model,
             "settings": fixed_settings if model == "fixed" else None}
            for name in args.channels for model in models]
    zl.log("float: %d runs of %d beats at %d lanes, reset settings, bit-accurate model with %s"
           % (len(jobs), beats, args.lanes, zl.describe(fixed_settings)))
    results = zl.run_all_with(run_job, jobs)

    # Report both models channel by channel
    rows = {}
    for job, result in zip(jobs, results):
        rows[job["channel"], job["model"]] = figures(result, args.settle, args.block)
        zl.log("float: %s %s mapping %s, counters %s"
               % (job["channel"], job["model"], result["mapping"], result["counters"]))
    zl.log("float: results of make %s, %d lanes, reset settings" % (args.target, args.lanes))
    zl.log("float: %-8s %-6s %8s %8s %6s %10s %10s %10s %7s %6s %s"
           % ("channel", "model", "eq SNR", "out SNR", "amp", "BER", "BER 64", "curve",
              "gap dB", "turns", "target 4"))
    for name in args.channels:
        for model in models:
            row = rows[name, model]
            zl.log("float: %-8s %-6s %8.2f %8.2f %6.3f %10.3e %10.3e %10.3e %7.2f %6d %s"
                   % (name, model, row["eq"], row["out"], row["amp"], row["ber"], row["ber64"],
                      row["curve"], row["gap"], row["turns"], verdict(row)))
        if not args.float_only:
            fixed = rows[name, "fixed"]
            double = rows[name, "float"]
            zl.log("float: %-8s fixed minus float: equalizer %.2f dB, output %.2f dB, gap %.2f dB"
                   % (name, fixed["eq"] - double["eq"], fixed["out"] - double["out"],
                      fixed["gap"] - double["gap"]))

    if args.smoke:
        row = rows.get(("awgn-18", "float"))
        if row is None:
            print("TEST FAIL: float-smoke needs awgn-18")
            return 1
        if row["errors"] < MIN_ERRORS:
            print("TEST FAIL: float-smoke counted %d errors, fewer than %d" % (row["errors"], MIN_ERRORS))
            return 1
        if not abs(row["gap"]) <= TARGET_DB:
            print("TEST FAIL: float-smoke, 18 dB BER %.3e is %.2f dB from the curve, band %.1f dB"
                  % (row["ber"], row["gap"], TARGET_DB))
            return 1
        print("TEST PASS: float-smoke, 18 dB BER %.3e, %.2f dB from the curve" % (row["ber"], row["gap"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
