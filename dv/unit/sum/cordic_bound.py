#!/usr/bin/env python3
"""CORDIC last-step bound

The CORDIC adds the sign of y in place of y >> 10 in its last iteration. This
holds when y, before that iteration, lies in [-1024, 1023]. Run the
specification's first ten iterations over every normalised input pair.
"""

import sys

import numpy as np

NORM_BITS = 13
LAST = 10
BLOCK = 512


def main():
    side = 1 << NORM_BITS
    low = 0
    high = 0
    print(f"cordic_bound: {side} x {side} normalised inputs, {LAST} iterations")
    for start in range(0, side, BLOCK):
        x, y = np.meshgrid(np.arange(start, start + BLOCK, dtype=np.int64),
                           np.arange(side, dtype=np.int64), indexing="ij")
        for i in range(LAST):
            up = y >= 0
            x_step = x >> i
            y_step = y >> i
            x, y = np.where(up, x + y_step, x - y_step), np.where(up, y - x_step, y + x_step)
        low = min(low, int(y.min()))
        high = max(high, int(y.max()))
    print(f"cordic_bound: y before the last iteration lies in [{low}, {high}]")
    if low < -(1 << LAST) or high >= (1 << LAST):
        print("cordic_bound: FAIL, y >> 10 can be other than 0 and -1")
        return 1
    print("cordic_bound: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
