#!/usr/bin/env python3
"""Word-width sweep for the current-balance averages and trim integrators.

Runs the fixed-point averaging and trim arithmetic of the balance unit against
a double-precision model on the same sample streams, for every candidate
fractional width and for truncating and rounding shifts, and keeps the
narrowest width that meets the bound.
"""

import argparse
import sys

import numpy as np

# Formats of the datapath
ISENSE_W = 10
ISENSE_MIN = -(1 << (ISENSE_W - 1))
ISENSE_MAX = (1 << (ISENSE_W - 1)) - 1
SHIFT_MAX = 15
PHASES = 6
SAMPLES_PER_PERIOD = 12

# Plant seen by the trim loop, per phase
VIN = 5.0
PERIOD_COUNTS = 192
DUTY_LSB_V = VIN / (PERIOD_COUNTS * 16)
R_PHASE = 1e-3
L_PHASE = 220e-9
PERIOD_S = PERIOD_COUNTS * 12.5e-9
CURRENT_LSB = 0.05
LOAD_A = 36.0
MISMATCH_A = 1.5
NOISE_LSB = 3.0

# Bounds
AVG_BOUND = 0.25
TRIM_BOUND = 1.0
TRIM_MAX = 64
TRIM_SHIFTS = range(4, 13)

MODES = ("truncate", "round")


def shift_right(value, shift, mode):
    """Arithmetic right shift of integer arrays, truncating or rounding."""
    if shift <= 0:
        return value << (-shift)
    if mode == "round":
        value = value + (1 << (shift - 1))
    return value >> shift


def average_error(frac, shift, mode, streams):
    """Largest distance between the fixed-point and the exact average."""
    acc = streams[0].astype(np.int64) << frac
    exact = streams[0].astype(np.float64)
    worst = 0.0
    for sample in streams[1:]:
        diff = (sample.astype(np.int64) << frac) - acc
        acc = acc + shift_right(diff, shift, mode)
        exact = exact + (sample - exact) / float(1 << shift)
        worst = max(worst, float(np.max(np.abs(acc / float(1 << frac) - exact))))
    return worst


def average_streams(rng, length, count):
    """Steps, ramps and noise, saturated to the sample format."""
    base = np.cumsum(rng.normal(0.0, 4.0, (length, count)), axis=0)
    steps = np.repeat(rng.integers(-300, 300, (length // 500 + 1, count)), 500, axis=0)[:length]
    noise = rng.normal(0.0, NOISE_LSB, (length, count))
    stream = np.round(base + steps + noise)
    return np.clip(stream, ISENSE_MIN, ISENSE_MAX).astype(np.int64)


def plant_streams(rng, periods, trim_shift):
    """Closed-loop double-precision run of the trim loop, giving sample streams."""
    mismatch = rng.uniform(-MISMATCH_A, MISMATCH_A, PHASES)
    mismatch -= mismatch.mean()
    current = np.full(PHASES, LOAD_A / PHASES) + mismatch
    alpha = PERIOD_S * R_PHASE / L_PHASE
    gain = DUTY_LSB_V / R_PHASE
    trim = np.zeros(PHASES)
    samples = []
    for _ in range(periods):
        target = LOAD_A / PHASES + mismatch + gain * (trim - trim.mean())
        for _ in range(SAMPLES_PER_PERIOD):
            current = current + (target - current) * alpha / SAMPLES_PER_PERIOD
            raw = np.round(current / CURRENT_LSB + rng.normal(0.0, NOISE_LSB, PHASES))
            samples.append(np.clip(raw, ISENSE_MIN, ISENSE_MAX))
        share = current / CURRENT_LSB
        trim = np.clip(trim - (PHASES * share - share.sum()) / float(1 << trim_shift), -TRIM_MAX,
                       TRIM_MAX)
    return np.array(samples, dtype=np.int64)


def trim_error(avg_frac, avg_mode, trim_frac, trim_mode, out_mode, trim_shift, avg_shift, samples):
    """Largest distance between the fixed-point trim output and the exact integrator."""
    acc = np.zeros(PHASES, dtype=np.int64)
    exact_avg = np.zeros(PHASES)
    trim_acc = np.zeros(PHASES, dtype=np.int64)
    exact_trim = np.zeros(PHASES)
    limit = TRIM_MAX << trim_frac
    worst = 0.0
    for index, sample in enumerate(samples):
        diff = (sample << avg_frac) - acc
        acc = acc + shift_right(diff, avg_shift, avg_mode)
        exact_avg = exact_avg + (sample - exact_avg) / float(1 << avg_shift)
        if (index + 1) % SAMPLES_PER_PERIOD:
            continue
        error = PHASES * acc - acc.sum()
        step = shift_right(error, avg_frac + trim_shift - trim_frac, trim_mode)
        trim_acc = np.clip(trim_acc - step, -limit, limit)
        exact_trim = np.clip(exact_trim - (PHASES * exact_avg - exact_avg.sum()) /
                             float(1 << trim_shift), -TRIM_MAX, TRIM_MAX)
        trim_out = shift_right(trim_acc, trim_frac, out_mode)
        worst = max(worst, float(np.max(np.abs(trim_out - exact_trim))))
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=int, default=3000)
    parser.add_argument("--periods", type=int, default=400)
    parser.add_argument("--avg-shift", type=int, default=3)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    print(f"Average: bound {AVG_BOUND} LSB over avg_shift 0..{SHIFT_MAX}")
    streams = average_streams(rng, args.length, 8)
    avg_choice = {}
    for mode in MODES:
        print(f"  {mode}")
        for frac in range(0, 20):
            worst = max(average_error(frac, shift, mode, streams) for shift in range(SHIFT_MAX + 1))
            print(f"    frac {frac:2d}  worst {worst:8.4f}")
            if worst <= AVG_BOUND:
                avg_choice[mode] = frac
                break
    if not avg_choice:
        print("no average width meets the bound")
        return 1
    avg_mode = min(avg_choice, key=lambda mode: (avg_choice[mode], MODES.index(mode)))
    avg_frac = avg_choice[avg_mode]
    print(f"  chosen: {avg_frac} fractional bits, {avg_mode}")

    print(f"Trim: bound {TRIM_BOUND} duty LSB over trim_shift {TRIM_SHIFTS.start}.."
          f"{TRIM_SHIFTS.stop - 1}, avg_shift {args.avg_shift}")
    runs = [plant_streams(rng, args.periods, shift) for shift in TRIM_SHIFTS]
    trim_choice = {}
    for trim_mode in MODES:
        for out_mode in MODES:
            label = f"increment {trim_mode}, output {out_mode}"
            print(f"  {label}")
            for frac in range(0, 16):
                worst = max(
                    trim_error(avg_frac, avg_mode, frac, trim_mode, out_mode, shift, args.avg_shift,
                               samples) for shift, samples in zip(TRIM_SHIFTS, runs))
                print(f"    frac {frac:2d}  worst {worst:8.4f}")
                if worst <= TRIM_BOUND:
                    trim_choice[(trim_mode, out_mode)] = frac
                    break
    if not trim_choice:
        print("no trim width meets the bound")
        return 1
    best = min(trim_choice, key=lambda key: trim_choice[key])
    print(f"  chosen: {trim_choice[best]} fractional bits, increment {best[0]}, output {best[1]}")

    return 0


if __name__ == "__main__":
    sys.exit(main())
