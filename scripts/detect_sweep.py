#!/usr/bin/env python3
"""Word-width sweep of the phase fault detectors' sample arithmetic.

The detectors compare the step between two samples of a channel with
short_rise and stuck_band, and a sample's magnitude with open_band. This
script forms those comparisons with a narrow step (wrapped or saturated to W
bits) and with a stored previous sample that keeps fewer bits (truncated or
rounded), and counts every decision that differs from the same comparison in
double precision, over every field value and on sample streams of healthy,
open, shorted and stuck phases. The narrowest format with no differing
decision is kept.
"""

import argparse
import sys

import numpy as np

ISENSE_W = 10
ISENSE_MIN = -(1 << (ISENSE_W - 1))
ISENSE_MAX = (1 << (ISENSE_W - 1)) - 1
SAMPLES_PER_PERIOD = 12
PERIOD_COUNTS = 192
SAMPLE_CYCLES = 16

# Plant of one phase, amperes, volts and seconds
VIN = 5.0
VOUT = 0.8
L_PHASE = 220e-9
CYCLE_S = 12.5e-9
CURRENT_LSB = 0.05

SHORT_RISES = range(1, 256)
STUCK_BANDS = range(0, 16)
OPEN_BANDS = range(0, 256)

MODES = ("wrap", "saturate")
STORE_MODES = ("truncate", "round")


def phase_stream(rng, kind, periods, load_a, noise_lsb):
    """Samples of one phase, as 10-bit codes."""
    ripple = (VIN - VOUT) * (VOUT / VIN) * PERIOD_COUNTS * CYCLE_S / L_PHASE
    on_cycles = int(VOUT / VIN * PERIOD_COUNTS)
    start = rng.integers(0, PERIOD_COUNTS)
    amps = []
    current = load_a - ripple / 2
    for cycle in range(periods * PERIOD_COUNTS):
        position = (cycle + start) % PERIOD_COUNTS
        if kind == "short" and cycle > periods * PERIOD_COUNTS // 2:
            current += (VIN - VOUT) * CYCLE_S / L_PHASE
        elif position < on_cycles:
            current += (VIN - VOUT) * CYCLE_S / L_PHASE
        else:
            current -= VOUT * CYCLE_S / L_PHASE
        if cycle % SAMPLE_CYCLES == 0:
            amps.append(0.0 if kind == "open" else current)
    codes = np.round(np.array(amps) / CURRENT_LSB + rng.normal(0, noise_lsb, len(amps)))
    codes = np.clip(codes, ISENSE_MIN, ISENSE_MAX).astype(np.int64)
    if kind == "stuck":
        codes[len(codes) // 2:] = codes[len(codes) // 2]
    if kind == "ramp":
        codes = np.clip(np.arange(ISENSE_MIN, ISENSE_MAX + 1, 3), ISENSE_MIN, ISENSE_MAX)
        codes = np.concatenate([codes, codes[::-1]])
    return codes


def streams(rng, periods):
    out = []
    for kind in ("healthy", "open", "short", "stuck"):
        for load_a in (-8.0, 0.0, 2.0, 8.0, 12.0, 20.0):
            out.append(phase_stream(rng, kind, periods, load_a, 2.0))
    out.append(phase_stream(rng, "ramp", 1, 0.0, 0.0))
    # Full-scale jumps in both directions
    out.append(np.array([ISENSE_MIN, ISENSE_MAX, ISENSE_MIN, 0, ISENSE_MAX, ISENSE_MAX]))
    return out


def store(previous, drop, mode):
    """Previous sample kept with its drop lowest bits removed, as a code."""
    if drop == 0:
        return previous
    if mode == "round":
        kept = (previous + (1 << (drop - 1))) >> drop
    else:
        kept = previous >> drop
    kept = np.clip(kept, ISENSE_MIN >> drop, ISENSE_MAX >> drop)
    return kept << drop


def narrow_step(step, width, mode):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if mode == "saturate":
        return np.clip(step, low, high)
    return ((step - low) % (1 << width)) + low


def mismatches(codes, width, mode, drop, store_mode):
    """Decisions of the narrow format that differ from double precision."""
    current = codes[1:].astype(np.float64)
    previous = codes[:-1].astype(np.float64)
    exact = current - previous
    step = narrow_step(codes[1:] - store(codes[:-1], drop, store_mode), width, mode)
    count = 0
    for rise in SHORT_RISES:
        count += int(np.sum((step >= rise) != (exact >= rise)))
    for band in STUCK_BANDS:
        count += int(np.sum((np.abs(step) > band) != (np.abs(exact) > band)))
    count += int(np.sum((step < 0) != (exact < 0)))
    return count


def magnitude_mismatches(codes, width):
    """open_band decisions with the magnitude saturated to width bits."""
    exact = np.abs(codes.astype(np.float64))
    narrow = np.minimum(np.abs(codes), (1 << width) - 1)
    return sum(int(np.sum((narrow <= band) != (exact <= band))) for band in OPEN_BANDS)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--periods", type=int, default=40)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    data = streams(rng, args.periods)
    decisions = sum(len(codes) - 1 for codes in data)
    print(f"{len(data)} streams, {decisions} sample steps, short_rise 1..255, "
          f"stuck_band 0..15, open_band 0..255")

    print("Step width, previous sample kept whole")
    chosen = {}
    for mode in MODES:
        for width in range(4, ISENSE_W + 2):
            count = sum(mismatches(codes, width, mode, 0, "truncate") for codes in data)
            print(f"  {mode:8s} {width:2d} bits  {count:8d} differing decisions")
            if count == 0 and mode not in chosen:
                chosen[mode] = width
    if not chosen:
        print("no step width meets the bound")
        return 1
    for mode, width in chosen.items():
        print(f"  narrowest {mode}: {width} bits")

    print("Previous sample with low bits dropped, exact step")
    kept = None
    for store_mode in STORE_MODES:
        for drop in range(0, 4):
            count = sum(mismatches(codes, ISENSE_W + 1, "wrap", drop, store_mode)
                        for codes in data)
            print(f"  {store_mode:8s} drop {drop}  {count:8d} differing decisions")
            if count == 0:
                kept = drop if kept is None else max(kept, drop)
    print(f"  widest drop with no differing decision: {kept}")

    print("Magnitude against open_band")
    for width in range(6, ISENSE_W + 1):
        count = sum(magnitude_mismatches(codes, width) for codes in data)
        print(f"  saturate {width:2d} bits  {count:8d} differing decisions")
    return 0


if __name__ == "__main__":
    sys.exit(main())
