#!/usr/bin/env python3
"""Check the detector's Q.4 slope readout against a least-squares fit of the same samples.

Each line of the dump is: phase, window size m, the m samples oldest first, and the
readout. The readout must be within one Q.4 LSB of 16 times the fitted slope.
"""

import sys

import numpy as np


def main():
    if len(sys.argv) != 2:
        print("usage: check_slope.py DUMP")
        return 2
    try:
        lines = open(sys.argv[1]).read().split("\n")
    except OSError as error:
        print(f"FAIL check_slope: {error}")
        return 1

    rows = 0
    worst = 0.0
    failures = 0
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        try:
            words = [int(word) for word in line.split()]
            phase, size = words[0], words[1]
            samples = np.array(words[2:2 + size], dtype=float)
            readout = words[2 + size]
            if size < 4 or size > 8 or len(words) != size + 3 or not 0 <= phase < 8:
                raise ValueError("bad field count or window size")
        except (ValueError, IndexError) as error:
            print(f"FAIL check_slope: line {number} unparsable ({error})")
            return 1

        position = np.arange(size, dtype=float)
        design = np.vstack([position, np.ones(size)]).T
        slope = np.linalg.lstsq(design, samples, rcond=None)[0][0]
        error = abs(readout - 16.0 * slope)
        worst = max(worst, error)
        rows += 1
        if error > 1.0:
            failures += 1
            if failures <= 10:
                print(f"line {number}: phase {phase}, readout {readout}, fit {16.0 * slope:.3f}")

    if rows == 0:
        print("FAIL check_slope: empty dump")
        return 1
    if failures:
        print(f"FAIL check_slope: {failures} of {rows} readouts off by more than 1 LSB")
        return 1
    print(f"PASS check_slope: {rows} readouts, largest error {worst:.3f} LSB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
