#!/usr/bin/env python3
"""Print the zr_mimo_lane parameters that zr_mimo passes for a tap table."""

import re
import sys

NTAPS = 21
NCOEF = 4 * NTAPS


def read_table(text, key):
    match = re.search(r"ZR_TAP_%s\s*=\s*\{(.*?)\};" % key, text, re.S)
    if not match:
        sys.exit("lane_params: ZR_TAP_%s not found" % key)
    body = re.sub(r"//[^\n]*", "", match.group(1))
    values = [int(v) for v in re.findall(r"4'd(\d+)", body)]
    if len(values) != NCOEF:
        sys.exit("lane_params: ZR_TAP_%s has %d entries" % (key, len(values)))
    # Put coefficient 0 first, it is the last entry written
    return values[::-1]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: lane_params.py TAP_TABLE")
    with open(sys.argv[1]) as handle:
        text = handle.read()
    stored = read_table(text, "BW")
    drop = read_table(text, "D")

    # Sum the packed real and imaginary widths
    widths = [2 * (1 + bw - d) for bw, d in zip(stored, drop)]
    taps_w = sum(widths)
    pair_x_w = sum(widths[: 2 * NTAPS])
    print("TAPS_W %d PAIR_X_W %d" % (taps_w, pair_x_w))


if __name__ == "__main__":
    main()
