#!/usr/bin/env python3
"""Type III compensator sets for the top-level testbench plant."""

import argparse
import sys

import numpy as np
from scipy import signal

# Testbench plant, per rail
PHASES = 6
L_PHASE = 150e-9
C_OUT = 600e-6
ESR = 0.5e-3
DCR = 0.6e-3
RDS_ON = 3.0e-3
R_LOAD = 1.0

VERR_LSB = 2e-3
F_CLK = 450e6
F_ERR = F_CLK / 16

# Error ADC, loop pipeline and the mean wait for the next phase start
LOOP_DELAY = 0.35e-6

B_FRAC = 28
A_FRAC = 22
COEF_BITS = 24

# Set name, Vin, crossover
SETS = [
    ("vin5", 5.0, 80e3),
    ("vin7", 7.0, 80e3),
    ("vin9", 9.0, 80e3),
    ("vin12", 12.0, 80e3),
    ("vin12_fast", 12.0, 120e3),
]


# Recommended set of each input range and the range's ends
RANGES = [
    ("vin5", 5.0, 8.5),
    ("vin12", 8.5, 12.0),
]


def plant(vin):
    """Averaged duty-to-Vout transfer function of the paralleled phases."""
    l_eq = L_PHASE / PHASES
    r_l = (DCR + RDS_ON) / PHASES
    num = np.array([vin * ESR * C_OUT, vin])
    den = np.array([
        l_eq * C_OUT * (1 + ESR / R_LOAD),
        l_eq / R_LOAD + C_OUT * (ESR + r_l) + C_OUT * r_l * ESR / R_LOAD,
        1 + r_l / R_LOAD,
    ])
    return num, den


def lc_corner():
    return 1 / (2 * np.pi * np.sqrt(L_PHASE / PHASES * C_OUT))


def esr_zero():
    return 1 / (2 * np.pi * ESR * C_OUT)


def controller_shape():
    """Unit-gain numerator and denominator in z^-1, with a1 kept below 2."""
    # Both zeros sit below the LC corner, one pole an octave above the ESR
    # zero and one at DC. Poles and zeros map to z one to one at the error
    # sample rate, and the gain is set afterwards for the crossover.
    t = 1 / F_ERR
    f0 = lc_corner()
    zeros = [np.exp(-2 * np.pi * 0.5 * f0 * t), np.exp(-2 * np.pi * 0.8 * f0 * t)]
    p1 = np.exp(-2 * np.pi * 2 * esr_zero() * t)
    # The a coefficients are Q2.22, so 1 + p1 + p2 must stay under 2. We move
    # the second pole up in frequency until it fits with some headroom.
    p2 = min(np.exp(-2 * np.pi * F_ERR / 4 * t), 0.97 - p1)
    p2 = max(p2, 0.0)
    num = np.poly(zeros)
    den = np.poly([1.0, p1, p2])
    return num, den


def loop_response(b, a_den, vin, freqs):
    """Loop gain T(f) for controller b / a_den (both in z^-1) and the plant."""
    w = 2 * np.pi * freqs
    _, hc = signal.freqz(b, a_den, worN=freqs, fs=F_ERR)
    num, den = plant(vin)
    _, hp = signal.freqs(num, den, worN=w)
    return hc * hp / VERR_LSB * np.exp(-1j * w * LOOP_DELAY)


def margins(t_resp, freqs):
    mag = np.abs(t_resp)
    idx = np.where((mag[:-1] >= 1) & (mag[1:] < 1))[0]
    if len(idx) == 0:
        return None, None
    k = idx[-1]
    fc = freqs[k]
    pm = 180 + np.degrees(np.angle(t_resp[k]))
    pm = (pm + 180) % 360 - 180
    return fc, pm


def design(vin, fc):
    num, den = controller_shape()
    t_unit = loop_response(num, den, vin, np.array([fc]))[0]
    gain = 1 / abs(t_unit)
    b = gain * num
    a = -den[1:]
    return b, a


def quantize(b, a):
    bq = [int(round(x * 2**B_FRAC)) for x in b]
    aq = [int(round(x * 2**A_FRAC)) for x in a]
    # Keep the integrator pole exactly at z = 1 after rounding, or a small
    # constant error would leak away instead of being integrated.
    aq[2] = 2**A_FRAC - aq[0] - aq[1]
    lim = 2**(COEF_BITS - 1)
    for value in bq + aq:
        if not -lim <= value < lim:
            raise ValueError(f"coefficient {value} does not fit {COEF_BITS} bits")
    return bq, aq


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--write", metavar="FILE", help="write the quantized table")
    args = parser.parse_args()

    freqs = np.logspace(3, 6.5, 4000)
    rows = []
    print(f"LC corner {lc_corner() / 1e3:.1f} kHz, ESR zero {esr_zero() / 1e3:.1f} kHz, "
          f"error rate {F_ERR / 1e6:.3f} MHz")
    for name, vin, fc in SETS:
        b, a = design(vin, fc)
        bq, aq = quantize(b, a)
        b_back = np.array(bq) / 2**B_FRAC
        den_back = np.concatenate(([1.0], -np.array(aq) / 2**A_FRAC))
        fc_q, pm_q = margins(loop_response(b_back, den_back, vin, freqs), freqs)
        if fc_q is None or pm_q < 35:
            print(f"{name}: margin too small ({fc_q}, {pm_q})", file=sys.stderr)
            return 1
        print(f"{name:12s} Vin {vin:4.1f} V  crossover {fc_q / 1e3:6.1f} kHz  "
              f"phase margin {pm_q:5.1f} deg  b {bq}  a {aq}")
        rows.append((name, vin, bq, aq))

    # The two recommended sets must keep their margin over the whole of their input range
    for name, low, high in RANGES:
        bq, aq = next((b, a) for n, _, b, a in rows if n == name)
        b_back = np.array(bq) / 2**B_FRAC
        den_back = np.concatenate(([1.0], -np.array(aq) / 2**A_FRAC))
        for vin in (low, high):
            fc_q, pm_q = margins(loop_response(b_back, den_back, vin, freqs), freqs)
            if fc_q is None or pm_q < 35:
                print(f"{name} at {vin} V: margin too small ({fc_q}, {pm_q})", file=sys.stderr)
                return 1
            print(f"{name:12s} range end {vin:4.1f} V  crossover {fc_q / 1e3:6.1f} kHz  "
                  f"phase margin {pm_q:5.1f} deg")

    # Pinned set for the saturation tests: a pure integrator with a large gain,
    # so any positive error drives the command to DUTY_MAX within one sample
    # and MAX_ON alone sets the on-time.
    hold = ("max_hold", 0.0, [2**20, 0, 0], [2**A_FRAC, 0, 0])
    print(f"{hold[0]:12s} b {hold[2]}  a {hold[3]}")
    rows.append(hold)

    if args.write:
        with open(args.write, "w", encoding="ascii") as out:
            out.write("# Generated by dv/scripts/design_comp.py --write; do not edit by hand.\n")
            out.write("# name b0 b1 b2 a1 a2 a3 (b in 2^-28 duty per error LSB, a in 2^-22)\n")
            for name, _, bq, aq in rows:
                out.write(" ".join([name] + [str(v) for v in bq + aq]) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
