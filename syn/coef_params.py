#!/usr/bin/env python3
"""Print the zr_upd_coef parameters of the widest tap of a tap table."""

import sys

from lane_params import read_table


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: coef_params.py TAP_TABLE")
    with open(sys.argv[1]) as handle:
        text = handle.read()
    stored = read_table(text, "BW")
    drop = read_table(text, "D")

    # Take the widest stored tap, and of those the one with most fraction bits
    _, bw, d = max((1 + b - x, b, x) for b, x in zip(stored, drop))
    print("BW %d D %d SPIKE 0" % (bw, d))


if __name__ == "__main__":
    main()
