#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from scenario import E1_SECONDARY


# Distance between the window at one offset and the window at every other offset or polarity.
def minimum_distance(code, window):
    length = len(code)
    chips = 1 - 2 * np.array([int(b) for b in code])
    windows = chips[(np.arange(length)[:, None] + np.arange(window)[None, :]) % length]
    agreement = windows @ windows.T
    same = (window - agreement) / 2
    inverted = (window + agreement) / 2
    np.fill_diagonal(same, window + 1)
    return int(min(same.min(), inverted.min()))


def main():
    parser = argparse.ArgumentParser(description="Minimum distance of a secondary code in a circular sign window.")
    parser.add_argument("--code", default=E1_SECONDARY)
    parser.add_argument("--window", type=int, default=32)
    parser.add_argument("--expect", type=int, help="fail unless the distance equals this")
    args = parser.parse_args()
    distance = minimum_distance(args.code, args.window)
    limit = (distance - 1) // 2
    print(f"code {args.code} length {len(args.code)} window {args.window}: minimum distance {distance}, "
          f"unique match up to {limit} mismatches")
    if args.expect is not None and distance != args.expect:
        sys.exit(1)


if __name__ == "__main__":
    main()
