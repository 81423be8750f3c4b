#!/usr/bin/env python3
"""Transmitted symbols of a channel, as a text file for the testbench"""

import argparse
import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import numpy as np  # noqa: E402
import zr_channel as zc  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", required=True, help="path of libzr_chan.so")
    parser.add_argument("--set", default=zc.DEFAULT_SET, help="channel set file")
    parser.add_argument("--chan", required=True, help="channel name")
    parser.add_argument("--count", type=int, required=True, help="symbols from index 0")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    zc.library(args.lib)
    cfg = zc.find(args.chan, args.set)
    if cfg["fmt"] != cfg["fmt2"]:
        sys.exit("tx_symbols: %s switches format, which the file cannot carry" % args.chan)
    chan = zc.Channel(cfg, 8)

    # Run the transmitter ahead in steps and keep what it made
    parts = []
    done = 0
    while done < args.count:
        chan.skip(256)
        ready = min(args.count, int(chan.tx_pos()))
        if ready > done:
            x, y, _ = chan.tx(done, ready - done)
            parts.append(np.stack([x.real, x.imag, y.real, y.imag], axis=1).astype(np.int8))
            done = ready
    chan.close()

    # One line per symbol, integer levels of X and Y
    levels = np.concatenate(parts)
    tmp = "%s.%d.tmp" % (args.out, os.getpid())
    with open(tmp, "w") as out:
        out.write("%d\n" % len(levels))
        np.savetxt(out, levels, fmt="%d")
    os.replace(tmp, args.out)
    print("tx_symbols: %s, %d symbols written to %s" % (args.chan, len(levels), args.out))


if __name__ == "__main__":
    main()
