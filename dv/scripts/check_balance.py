#!/usr/bin/env python3
"""Recompute every balance frame of a dump from the interface specification and compare."""

import sys

FIELDS = (
    "W", "run", "soft", "clear", "phases", "mask", "next_mask", "ready", "trunc", "vin",
    "period", "gain", "ki", "shift", "trim_max", "y", "i_prev", "t_prev", "i_new", "t_new",
)
LISTS = ("y", "i_prev", "t_prev", "i_new", "t_new")


def clamp(value, low, high):
    return max(low, min(high, value))


def gains(vin, period, gain, ki):
    # Vin and period scaling
    rv = 0 if vin < 32 else (1 << 17) // (2 * (vin // 32) + 1)
    recip = (1 << 32) // period
    rp = recip >> 9
    sc = min((1 << 18) - 1, (rp * rv) >> 12)
    kp = min((1 << 17) - 1, (gain * sc) >> 8)
    kint = min((1 << 17) - 1, (ki * sc) >> 8)
    return kp, kint


def frame_update(frame):
    """Return the integrators and trims expected after one frame, phase by phase."""
    phases = frame["phases"]
    trim_max = frame["trim_max"]
    shift = frame["shift"]
    integ = list(frame["i_prev"])
    trim = list(frame["t_prev"])

    # nothing moves without a running sequencer
    if frame["run"]:
        balancing = [p for p in range(phases) if (frame["mask"] >> p) & 1 and (frame["ready"] >> p) & 1]
        if balancing:
            count = len(balancing)
            reciprocal = (2 * 65536 + count) // (2 * count)
            mean = (sum(frame["y"][p] for p in balancing) * reciprocal) >> 16
            kp, kint = gains(frame["vin"], frame["period"], frame["gain"], frame["ki"])

            # zero-sum errors
            errors = {}
            for p in balancing[:-1]:
                errors[p] = clamp((mean - frame["y"][p]) // 16, -(1 << 17), (1 << 17) - 1)
            errors[balancing[-1]] = clamp(-sum(errors.values()), -(1 << 17), (1 << 17) - 1)

            for p in balancing:
                error = errors[p]
                integral_error = 0 if error > 0 and (frame["trunc"] >> p) & 1 else error
                integ[p] = clamp(
                    (256 * integ[p] + integral_error * kint * (1 << shift) + (1 << 7)) >> 8,
                    -256 * trim_max,
                    256 * trim_max,
                )
                trim[p] = clamp(
                    ((error * kp * (1 << shift) + (1 << 11)) >> 12) + (integ[p] >> 8),
                    -trim_max,
                    trim_max,
                )

    # clears after the frame
    for p in range(phases):
        if frame["clear"] or not (frame["next_mask"] >> p) & 1:
            integ[p] = 0
            trim[p] = 0
    return integ, trim


def parse(line):
    frame = {}
    for word in line.split():
        key, value = word.split("=", 1)
        if key not in FIELDS or key in frame:
            raise ValueError(f"unknown or repeated field {key}")
        frame[key] = [int(item) for item in value.split(",")] if key in LISTS else int(value)
    missing = [key for key in FIELDS if key not in frame]
    if missing:
        raise ValueError("missing " + " ".join(missing))
    if not 1 <= frame["phases"] <= 8 or not 112 <= frame["period"] <= 2047:
        raise ValueError("phase count or period out of range")
    if any(len(frame[key]) != frame["phases"] for key in LISTS):
        raise ValueError("list length differs from the phase count")
    return frame


def main():
    if len(sys.argv) != 2:
        print("usage: check_balance.py DUMP")
        return 2
    try:
        lines = open(sys.argv[1]).read().split("\n")
    except OSError as error:
        print(f"FAIL check_balance: {error}")
        return 1

    frames = 0
    balanced = 0
    soft_start = 0
    failures = 0
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        try:
            frame = parse(line)
        except (ValueError, IndexError) as error:
            print(f"FAIL check_balance: line {number} unparsable ({error})")
            return 1

        integ, trim = frame_update(frame)
        frames += 1
        if frame["run"] and frame["mask"] & frame["ready"]:
            balanced += 1
            soft_start += frame["soft"]
        if integ != frame["i_new"] or trim != frame["t_new"]:
            failures += 1
            if failures <= 10:
                print(f"frame at W={frame['W']}: expected I {integ} T {trim}, "
                      f"model I {frame['i_new']} T {frame['t_new']}")

    if frames == 0:
        print("FAIL check_balance: empty dump")
        return 1
    if balanced == 0:
        print(f"FAIL check_balance: none of {frames} frames had a balancing set")
        return 1
    if failures:
        print(f"FAIL check_balance: {failures} of {frames} frames differ")
        return 1
    print(f"PASS check_balance: {frames} frames, {balanced} with a balancing set "
          f"({soft_start} of them in soft start)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
