#!/usr/bin/env python3
"""Word-width sweep and share-loop check for the current-balance unit.

Runs the fixed-point averaging and trim arithmetic of the balance unit against
a double-precision model on the same sample streams, for every candidate
fractional width and for truncating and rounding shifts, and keeps the
narrowest width that meets the bound. Then closes the trim loop on a plant
with inductor ripple and compares the share spread after a spare swap for the
two share measurements (running average or period sum) with the
double-precision loop.
"""

import math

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
SHARE_FRAC = 4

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


def trim_error(trim_frac, trim_mode, out_mode, trim_shift, samples):
    """Largest distance between the fixed-point trim output and the exact integrator.

    Both integrate N times a channel's sample sum over the period minus the
    sum over all channels, scaled so that 2^SHARE_FRAC samples count as one
    average. The sums are exact integers, so only the step and the output
    are rounded.
    """
    trim_acc = np.zeros(PHASES, dtype=np.int64)
    exact_trim = np.zeros(PHASES)
    limit = TRIM_MAX << trim_frac
    worst = 0.0
    for start in range(0, len(samples) - SAMPLES_PER_PERIOD + 1, SAMPLES_PER_PERIOD):
        total = samples[start:start + SAMPLES_PER_PERIOD].sum(axis=0)
        error = PHASES * total - total.sum()
        step = shift_right(error, SHARE_FRAC + trim_shift - trim_frac, trim_mode)
        trim_acc = np.clip(trim_acc - step, -limit, limit)
        exact_trim = np.clip(exact_trim - error / float(1 << (SHARE_FRAC + trim_shift)), -TRIM_MAX,
                             TRIM_MAX)
        trim_out = shift_right(trim_acc, trim_frac, out_mode)
        worst = max(worst, float(np.max(np.abs(trim_out - exact_trim))))
    return worst


# Share loop after a spare swap, with the testbench's phase resistances
SWAP_R_OHM = [(2.6 + 0.15 * ((5 * ch) % 7)) * 1e-3 for ch in range(8)]
SWAP_VOUT = 0.8
SWAP_TRIM_SHIFT = 11
SWAP_AVG_SHIFT = 3
SWAP_STAGGER = 2
SWAP_JOIN_PERIODS = 22
SWAP_WINDOW_US = (450.0, 500.0)
SWAP_LOADS = (48.0, 40.0)
CYCLES_PER_SAMPLE = PERIOD_COUNTS // SAMPLES_PER_PERIOD
MEASURES = ("exact", "average", "period sum")


def phase_sample(mean_a, on_counts, start, cycle):
    """Instantaneous current of a phase with a triangular ripple."""
    ripple = (VIN - SWAP_VOUT) * on_counts * 12.5e-9 / L_PHASE
    into = (cycle - start) % PERIOD_COUNTS
    if into < on_counts:
        return mean_a - ripple / 2 + ripple * into / on_counts
    return mean_a + ripple / 2 - ripple * (into - on_counts) / (PERIOD_COUNTS - on_counts)


def swap_spread(load_a, fault, measure, avg_frac=10, trim_frac=6):
    """Share spread in the window after a swap, from the mean phase currents.

    The voltage loop is ideal, so the common duty puts the load current into
    the switching phases at once. 'exact' integrates the true period mean in
    double precision with a real-valued trim. The other two run the unit's
    fixed-point loop on quantized samples, with the share taken from the
    running average at the tick or from the period sum, and integer trims.
    """
    active = list(range(PHASES))
    spare = PHASES
    current = [0.0] * 8
    trim_real = [0.0] * 8
    trim_acc = [0] * 8
    trim_out = [0] * 8
    average = [0] * 8
    fault_period = 400
    join_period = fault_period + SWAP_JOIN_PERIODS
    window = [int(us * 1e-6 / PERIOD_S) + fault_period for us in SWAP_WINDOW_US]
    window_sum = [0.0] * 8
    window_count = 0

    def common_duty(switching, trims):
        conductance = sum(1 / SWAP_R_OHM[ch] for ch in switching)
        drive = load_a + sum((SWAP_VOUT - trims[ch] * DUTY_LSB_V) / SWAP_R_OHM[ch]
                             for ch in switching)
        return drive / conductance / DUTY_LSB_V

    duty = common_duty(active, [0] * 8)
    for ch in active:
        current[ch] = (duty * DUTY_LSB_V - SWAP_VOUT) / SWAP_R_OHM[ch]
    for period in range(window[1]):
        if period == fault_period:
            active.remove(fault)
            current[fault] = 0.0
        if period == join_period:
            active.append(spare)
        switching = sorted(active + ([spare] if fault_period <= period < join_period else []))
        trims = [(trim_real[ch] if measure == "exact" else trim_out[ch]) if ch in active else 0
                 for ch in range(8)]
        duty = common_duty(switching, trims)

        # Samples of the period, twelve per phase
        period_sum = [0] * 8
        for ch in switching:
            on_counts = (duty + trims[ch]) / 16
            start = switching.index(ch) * PERIOD_COUNTS / len(switching) + 3
            for cycle in range(PERIOD_COUNTS):
                if (cycle + SWAP_STAGGER * ch) % CYCLES_PER_SAMPLE:
                    continue
                amps = phase_sample(current[ch], on_counts, start, cycle)
                sample = int(math.floor(amps / CURRENT_LSB + 0.5))
                period_sum[ch] += sample
                diff = (sample << avg_frac) - average[ch]
                average[ch] += int(shift_right(diff, SWAP_AVG_SHIFT, "round"))

        # Trim step at the tick
        count = len(active)
        if measure == "exact":
            total = sum(current[ch] for ch in active)
            for ch in active:
                step = (count * current[ch] - total) / CURRENT_LSB / (1 << SWAP_TRIM_SHIFT)
                trim_real[ch] = min(max(trim_real[ch] - step, -TRIM_MAX), TRIM_MAX)
        else:
            if measure == "average":
                share = {ch: average[ch] for ch in active}
                shift = avg_frac + SWAP_TRIM_SHIFT - trim_frac
            else:
                share = {ch: period_sum[ch] for ch in active}
                shift = SHARE_FRAC + SWAP_TRIM_SHIFT - trim_frac
            total = sum(share.values())
            limit = TRIM_MAX << trim_frac
            for ch in active:
                step = int(shift_right(count * share[ch] - total, shift, "round"))
                trim_acc[ch] = min(max(trim_acc[ch] - step, -limit), limit)
                trim_out[ch] = int(shift_right(trim_acc[ch], trim_frac, "round"))
        for ch in range(8):
            if ch not in switching:
                average[ch] = 0
                trim_acc[ch] = 0
                trim_out[ch] = 0

        # One period of the averaged power train
        for ch in switching:
            decay = math.exp(-PERIOD_S * SWAP_R_OHM[ch] / L_PHASE)
            target = ((duty + trims[ch]) * DUTY_LSB_V - SWAP_VOUT) / SWAP_R_OHM[ch]
            current[ch] = target + (current[ch] - target) * decay
        if period >= window[0]:
            for ch in active:
                window_sum[ch] += current[ch]
            window_count += 1
    means = [window_sum[ch] / window_count for ch in active]
    mean = sum(means) / len(means)
    return max(abs(value - mean) for value in means) / mean


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=int, default=3000)
    parser.add_argument("--periods", type=int, default=400)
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
          f"{TRIM_SHIFTS.stop - 1}, period sums")
    runs = [plant_streams(rng, args.periods, shift) for shift in TRIM_SHIFTS]
    trim_choice = {}
    for trim_mode in MODES:
        for out_mode in MODES:
            label = f"increment {trim_mode}, output {out_mode}"
            print(f"  {label}")
            for frac in range(0, 16):
                worst = max(
                    trim_error(frac, trim_mode, out_mode, shift, samples)
                    for shift, samples in zip(TRIM_SHIFTS, runs))
                print(f"    frac {frac:2d}  worst {worst:8.4f}")
                if worst <= TRIM_BOUND:
                    trim_choice[(trim_mode, out_mode)] = (frac, worst)
                    break
    if not trim_choice:
        print("no trim width meets the bound")
        return 1
    best = min(trim_choice, key=lambda key: trim_choice[key])
    print(f"  chosen: {trim_choice[best][0]} fractional bits, increment {best[0]}, output "
          f"{best[1]}")

    print(f"Share spread {SWAP_WINDOW_US[0]:.0f} to {SWAP_WINDOW_US[1]:.0f} us after a swap, "
          f"trim_shift {SWAP_TRIM_SHIFT}, avg_shift {SWAP_AVG_SHIFT}, fault on channels 0 to 5")
    for measure in MEASURES:
        for load_a in SWAP_LOADS:
            spreads = [100 * swap_spread(load_a, fault, measure) for fault in range(PHASES)]
            print(f"  {measure:10s} {load_a:4.0f} A  worst {max(spreads):5.2f} %  mean "
                  f"{sum(spreads) / len(spreads):5.2f} %")

    return 0


if __name__ == "__main__":
    sys.exit(main())
