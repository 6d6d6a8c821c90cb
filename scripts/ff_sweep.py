#!/usr/bin/env python3
"""Word-width sweep of the reference feed-forward step.

The sequencer sends the duty change of a 1 mV reference step, vin_recip / 2^16
duty LSB, rounded to a fixed number of bits below the duty LSB. The loop adds
one step per millivolt, so the rounding error of a step grows with the length
of a ramp. For every 16-bit vin_recip and each candidate width, with round
half up and with truncation, this prints the worst drift after a full-scale
ramp of 1023 steps against the exact duty change.
"""

import argparse

VIN_RECIP_W = 16
FULL_SCALE_STEPS = 1023
RESET_VIN_RECIP = 40265
BOUND_LSB = 0.5


def step_of(vin_recip, frac_bits, rounding):
    shift = VIN_RECIP_W - frac_bits
    if shift <= 0:
        return vin_recip << -shift
    if rounding:
        return (vin_recip + (1 << (shift - 1))) >> shift
    return vin_recip >> shift


def worst_drift(frac_bits, rounding):
    worst = 0.0
    worst_at = 0
    for vin_recip in range(1, 1 << VIN_RECIP_W):
        step = step_of(vin_recip, frac_bits, rounding) / (1 << frac_bits)
        drift = abs(step - vin_recip / (1 << VIN_RECIP_W)) * FULL_SCALE_STEPS
        if drift > worst:
            worst, worst_at = drift, vin_recip
    return worst, worst_at


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--widths", type=int, nargs="+", default=list(range(6, 14)),
                        help="bits below the duty LSB to try")
    args = parser.parse_args()

    print(f"feed-forward step: worst drift in duty LSB after {FULL_SCALE_STEPS} steps, "
          f"bound {BOUND_LSB}")
    print(f"{'bits':>4} {'round half up':>24} {'truncate':>24}")
    chosen = None
    for bits in args.widths:
        cells = []
        for rounding in (True, False):
            worst, at = worst_drift(bits, rounding)
            cells.append(f"{worst:8.4f} (vin_recip {at:5d})")
            if rounding and worst < BOUND_LSB and chosen is None:
                chosen = bits
        print(f"{bits:>4} {cells[0]:>24} {cells[1]:>24}")
    print(f"narrowest with round half up below the bound: {chosen} bits")
    step = step_of(RESET_VIN_RECIP, 10, True)
    print(f"reset vin_recip {RESET_VIN_RECIP}: step {step}, drift after {FULL_SCALE_STEPS} steps "
          f"{abs(step / 1024 - RESET_VIN_RECIP / 65536) * FULL_SCALE_STEPS:.4f} duty LSB")


if __name__ == "__main__":
    main()
