#!/usr/bin/env python3
"""Check a voltage-loop compensator dump against a floating-point IIR filter.

The dump starts with a comment line naming the columns, then a comment line with
the integer coefficients b0 b1 b2 a1 a2 a3 and DUTY_MAX. Each further line holds
one accepted sample: the error code e[n], the command D[n] and the sum u[n] in
units of 2^-32 duty, all as seen in the RTL. The run starts from a zero preload.

The float filter uses the same quantized coefficients (b in 2^-28 duty per error
LSB, a in 2^-22). The bounds are one command LSB on D[n] against round(u * 65536)
and 2^-20 duty on u[n], which covers the per-product floors of the a terms.
"""

import argparse
import sys

import numpy as np
from scipy import signal

COMMAND_BOUND = 1
U_BOUND = 2.0 ** -20
B_SCALE = 2.0 ** -28
A_SCALE = 2.0 ** -22
MIN_SAMPLES = 10_000


def fail(message):
    print(f"check_comp: FAIL {message}")
    sys.exit(1)


def read_dump(path):
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    header = [line for line in lines if line.startswith("#")]
    rows = [line.split() for line in lines if line.strip() and not line.startswith("#")]
    if len(header) < 2:
        fail(f"{path}: no coefficient line")
    try:
        coefficients = [int(word) for word in header[1].lstrip("#").split()]
        data = np.array([[int(word) for word in row] for row in rows], dtype=np.int64)
    except ValueError as error:
        fail(f"{path}: unparsable line ({error})")
    if len(coefficients) != 7:
        fail(f"{path}: expected seven numbers on the coefficient line")
    if data.ndim != 2 or data.shape[0] == 0 or data.shape[1] != 3:
        fail(f"{path}: no samples of three columns")
    return coefficients, data


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump")
    parser.add_argument("--min-samples", type=int, default=MIN_SAMPLES)
    parser.add_argument("--min-span", type=int, default=0,
                        help="smallest max(D) - min(D) that counts as a moving command")
    options = parser.parse_args()

    (b0, b1, b2, a1, a2, a3, duty_max), data = read_dump(options.dump)
    error, command, u_rtl = data[:, 0], data[:, 1], data[:, 2]
    if len(error) < options.min_samples:
        fail(f"{len(error)} samples, fewer than {options.min_samples}")

    b = np.array([b0, b1, b2], dtype=float) * B_SCALE
    a = np.array([1.0, -a1 * A_SCALE, -a2 * A_SCALE, -a3 * A_SCALE])
    # The loop starts from rest, with the first sample's error standing in for the two
    # older ones
    past = signal.lfiltic(b, a, y=[0.0, 0.0, 0.0], x=[float(error[0]), float(error[0])])
    u_float, _ = signal.lfilter(b, a, error.astype(float), zi=past)

    # Outside the clamps the float filter no longer describes the loop
    limit = duty_max / 65536.0
    outside = np.count_nonzero((u_float < 0.0) | (u_float > limit))
    if outside:
        fail(f"{outside} samples leave [0, DUTY_MAX]; the stimulus does not suit this check")

    expected = np.round(u_float * 65536.0).astype(np.int64)
    command_error = np.abs(command - expected)
    u_error = np.abs(u_rtl * 2.0 ** -32 - u_float)
    worst = int(np.argmax(command_error))
    span = int(command.max() - command.min())

    print(f"check_comp: {len(error)} samples, command span {span} LSB, "
          f"worst command error {command_error[worst]} LSB at sample {worst}, "
          f"worst u error {u_error.max():.3g} duty")

    if command_error[worst] > COMMAND_BOUND:
        fail(f"sample {worst}: D = {command[worst]}, float filter gives {expected[worst]}")
    if u_error.max() > U_BOUND:
        fail(f"u error {u_error.max():.3g} above {U_BOUND:.3g}")
    if span < options.min_span:
        fail(f"command moved {span} LSB, less than {options.min_span}")
    print("check_comp: PASS")


if __name__ == "__main__":
    main()
