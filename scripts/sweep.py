#!/usr/bin/env python3
"""Compensator coefficient design and word-width sweep for the voltage loop.

Designs each coefficient bank by bilinear transform, converts it to the
parallel form of the datapath, sweeps the fixed-point formats against a
double-precision lfilter reference on random open-loop vectors, and writes the
generated coefficient package and the open-loop test vectors.
"""

import argparse
import pathlib
import sys

import numpy as np
from scipy import signal

# Plant and converter
VIN = 5.0
C_OUT = 3e-3
L_PHASE = 220e-9
R_PHASE = 1e-3
LOAD_A = 24.0
VOUT = 0.8
FS = 5e6
PERIOD_COUNTS = 192
DUTY_FRAC = 16
ADC_LSB = 2e-3
LOOP_DELAY = 0.5e-6

# Datapath constants, mirrored in the generated package
COEF_W = 18
ACC_W = 24
ERR_W = 10
OPERAND_W = 18
OPERAND_SHIFT = ACC_W - OPERAND_W
POLE_FRAC = COEF_W - 1
POLE_SHIFT = POLE_FRAC - OPERAND_SHIFT
SHIFT_FIELD_W = 4
SHIFT_MAX = (1 << SHIFT_FIELD_W) - 1
SHIPPED_STATE_FRAC = 10

# Open-loop vector set
VECTOR_GROUPS = [
    # kind, count, length
    ("random", 250, 200),
    ("random", 23, 2000),
    ("constant", 4, 1000),
]
CONSTANT_ERRORS = [1, -1, 3, -3]
START_DUTY = 768
DUTY_MIN = 0
DUTY_MAX = 1536
REF_MARGIN = 16

# Bound from the requirements
BOUND_FRACTION = 0.999
BOUND_MAX = 2.0

# Phase counts on which each bank's margins are printed
MARGIN_PHASES = (1, 2, 3, 4, 6)

BANKS = [
    # name, phases, zero, pole 1, pole 2, crossover
    ("bank0", 6, 12e3, 250e3, 1e6, 50e3),
    ("bank1", 3, 8e3, 400e3, 400e3, 30e3),
]


def plant(phases):
    """Duty word LSB to ADC LSB, averaged buck at half load."""
    inductance = L_PHASE / phases
    resistance = R_PHASE / phases
    r_load = VOUT / LOAD_A
    gain = VIN / (PERIOD_COUNTS * DUTY_FRAC) / ADC_LSB
    den = [inductance * C_OUT, inductance / r_load + resistance * C_OUT, 1 + resistance / r_load]
    return [gain], den


def design(name, phases, f_zero, f_pole1, f_pole2, f_cross):
    """Type III compensator with a double zero, scaled for the crossover."""
    w_zero = 2 * np.pi * f_zero
    w_pole1 = 2 * np.pi * f_pole1
    w_pole2 = 2 * np.pi * f_pole2
    num = np.polymul([1 / w_zero, 1], [1 / w_zero, 1])
    den = np.polymul([1, 0], np.polymul([1 / w_pole1, 1], [1 / w_pole2, 1]))
    plant_num, plant_den = plant(phases)
    w_cross = 2 * np.pi * f_cross
    _, comp = signal.freqs(num, den, [w_cross])
    _, conv = signal.freqs(plant_num, plant_den, [w_cross])
    gain = 1 / abs(comp[0] * conv[0])
    loop = comp[0] * conv[0] * gain * np.exp(-1j * w_cross * LOOP_DELAY)
    margin = 180 + np.angle(loop, deg=True)
    b, a = signal.bilinear(gain * num, den, FS)
    b = b / a[0]
    a = a / a[0]
    poles = [(2 * FS - w) / (2 * FS + w) for w in (w_pole1, w_pole2)]
    bank = dict(name=name, phases=phases, f_zero=f_zero, f_pole1=f_pole1, f_pole2=f_pole2,
                f_cross=f_cross, margin=margin, gain=gain, b=b, a=a)
    bank.update(to_parallel(b, a, poles))
    return bank


def loop_margins(bank, phases):
    """Crossover, phase margin and gain margin of the continuous loop on a phase count."""
    w_zero = 2 * np.pi * bank["f_zero"]
    w_pole1 = 2 * np.pi * bank["f_pole1"]
    w_pole2 = 2 * np.pi * bank["f_pole2"]
    num = np.polymul([1 / w_zero, 1], [1 / w_zero, 1])
    den = np.polymul([1, 0], np.polymul([1 / w_pole1, 1], [1 / w_pole2, 1]))
    plant_num, plant_den = plant(phases)
    w = 2 * np.pi * np.logspace(2, 6.5, 20000)
    _, comp = signal.freqs(bank["gain"] * num, den, w)
    _, conv = signal.freqs(plant_num, plant_den, w)
    loop = comp * conv * np.exp(-1j * w * LOOP_DELAY)
    magnitude = np.abs(loop)
    phase = np.unwrap(np.angle(loop))
    cross = np.nonzero((magnitude[:-1] >= 1) & (magnitude[1:] < 1))[0]
    flip = np.nonzero((phase[:-1] > -np.pi) & (phase[1:] <= -np.pi))[0]
    if cross.size != 1 or flip.size == 0:
        raise SystemExit(f"{bank['name']}: no single crossover on {phases} phases")
    f_cross = w[cross[0]] / (2 * np.pi)
    margin = 180 + np.degrees(phase[cross[0]])
    gain_margin = -20 * np.log10(magnitude[flip[0]])
    return f_cross, margin, gain_margin


def noise_gain(bank):
    """RMS duty response to one ADC LSB of white noise, without the integrator.

    Every channel latches the duty word at its own point of the period, so the
    sample-to-sample movement of the word that ADC flicker causes spreads the
    phase currents. The integrator moves too slowly to matter and is left out.
    """
    n = np.arange(400)
    impulse = np.zeros(n.size)
    impulse[0] = 1
    h = signal.lfilter(bank["b"], bank["a"], impulse)
    return float(np.sqrt(np.sum((h - bank["ki"] * (n >= 1)) ** 2)))


def to_parallel(b, a, poles):
    """Fit d, ki and the two branches to the impulse response of b/a.

    Distinct poles give x_i[n+1] = p_i x_i[n] + r_i e[n]. A double pole uses
    the cascade x2[n+1] = p x2[n] + r2 x1[n]. The fit is exact up to rounding
    because the structure spans the same space as the partial fractions.
    """
    n = np.arange(64)
    impulse = np.zeros(n.size)
    impulse[0] = 1
    h = signal.lfilter(b, a, impulse)
    p1, p2 = poles
    cascade = abs(p1 - p2) < 1e-9
    step = (n >= 1).astype(float)
    branch1 = np.where(n >= 1, p1 ** np.maximum(n - 1, 0), 0.0)
    if cascade:
        branch2 = np.where(n >= 2, (n - 1) * p1 ** np.maximum(n - 2, 0), 0.0)
    else:
        branch2 = np.where(n >= 1, p2 ** np.maximum(n - 1, 0), 0.0)
    basis = np.column_stack([impulse, step, branch1, branch2])
    coef, *_ = np.linalg.lstsq(basis, h, rcond=None)
    fit_error = np.max(np.abs(basis @ coef - h))
    d, ki, r1, last = coef
    r2 = last / r1 if cascade else last
    return dict(d=d, ki=ki, p1=p1, r1=r1, p2=p2, r2=r2, cascade=cascade, fit_error=fit_error)


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def shift_right(value, shift, rounding):
    if shift == 0:
        return value
    if rounding:
        return (value + (1 << (shift - 1))) >> shift
    return value >> shift


def gain_shift(value, scale_bits):
    """Largest shift that keeps round(value * 2^(scale + s)) inside an 18-bit word."""
    top = (1 << (COEF_W - 1)) - 1
    best = 0
    for shift in range(SHIFT_MAX + 1):
        if abs(round(value * 2.0 ** (scale_bits + shift))) <= top:
            best = shift
    return best


def quantize(bank, coef_w, state_frac, per_branch=True):
    """Coefficient words and shifts for one format.

    Gains on e[n] are word * 2^-(state_frac + s) duty LSB per ADC LSB. The
    cascade gain r2 multiplies the x1 operand and is word * 2^-(6 + s). Poles
    are word * 2^-17. A width below 18 keeps coef_w significant bits of the
    18-bit word and clears the rest, which is what a narrower multiplier
    would see.
    """
    gains = {"d": (bank["d"], state_frac), "ki": (bank["ki"], state_frac),
             "r1": (bank["r1"], state_frac)}
    gains["r2"] = (bank["r2"], OPERAND_SHIFT if bank["cascade"] else state_frac)
    shifts = {key: gain_shift(val, scale) for key, (val, scale) in gains.items()}
    if not per_branch:
        common = min(shifts.values())
        shifts = {key: common for key in shifts}
    exact = {key: val * 2.0 ** (scale + shifts[key]) for key, (val, scale) in gains.items()}
    exact["p1"] = bank["p1"] * 2.0 ** POLE_FRAC
    exact["p2"] = bank["p2"] * 2.0 ** POLE_FRAC
    step = 1 << (COEF_W - coef_w)
    words = {key: int(saturate(int(round(val / step)) * step, COEF_W)) for key, val in exact.items()}
    return words, shifts


def shift_word(shifts, cascade):
    return (shifts["d"] | shifts["ki"] << 4 | shifts["r1"] << 8 | shifts["r2"] << 12
            | int(cascade) << 16)


def run_fixed(words, shifts, cascade, errors, start, state_frac, rounding,
              duty_min=DUTY_MIN, duty_max=DUTY_MAX):
    """Fixed-point compensator, one vector per row of errors.

    Follows the datapath step by step: multiply, shift with the given
    rounding, saturate, then add with saturation. The rounding to the duty
    word is always round half up, so a truncation run truncates only the
    internal shifts.
    """
    rows, length = errors.shape
    x0 = np.full(rows, start << state_frac, dtype=np.int64)
    x1 = np.zeros(rows, dtype=np.int64)
    x2 = np.zeros(rows, dtype=np.int64)
    out = np.zeros((rows, length), dtype=np.int64)
    for n in range(length):
        e = errors[:, n].astype(np.int64)
        product_d = saturate(shift_right(words["d"] * e, shifts["d"], rounding), ACC_W)
        state_sum = saturate(saturate(x0 + x1, ACC_W) + x2, ACC_W)
        total = saturate(product_d + state_sum, ACC_W)
        duty = shift_right(total, state_frac, True)
        high = duty > duty_max
        low = duty < duty_min
        out[:, n] = np.clip(duty, duty_min, duty_max)

        increment = saturate(shift_right(words["ki"] * e, shifts["ki"], rounding), ACC_W)
        blocked = (high & (increment > 0)) | (low & (increment < 0))
        x0_next = np.where(blocked, x0, saturate(x0 + increment, ACC_W))
        operand1 = saturate(shift_right(x1, OPERAND_SHIFT, rounding), OPERAND_W)
        operand2 = saturate(shift_right(x2, OPERAND_SHIFT, rounding), OPERAND_W)
        pole1 = saturate(shift_right(words["p1"] * operand1, POLE_SHIFT, rounding), ACC_W)
        drive1 = saturate(shift_right(words["r1"] * e, shifts["r1"], rounding), ACC_W)
        x1_next = saturate(pole1 + drive1, ACC_W)
        pole2 = saturate(shift_right(words["p2"] * operand2, POLE_SHIFT, rounding), ACC_W)
        input2 = operand1 if cascade else e
        drive2 = saturate(shift_right(words["r2"] * input2, shifts["r2"], rounding), ACC_W)
        x2_next = saturate(pole2 + drive2, ACC_W)
        x0, x1, x2 = x0_next, x1_next, x2_next
    return out


def make_vectors(bank, rng):
    """Open-loop vectors whose reference stays inside the clamps.

    Random vectors alternate between white noise of a random amplitude and
    random levels held for a random number of samples. Constant vectors hold a
    small error for the whole vector, which shows a dead zone or a rounding
    drift in the integrator. A random vector whose reference leaves
    [DUTY_MIN + margin, DUTY_MAX - margin] is drawn again. Returns one
    (errors, refs) pair per group, with one vector per row.
    """
    groups = []
    for kind, count, length in VECTOR_GROUPS:
        errors = np.zeros((count, length), dtype=np.int64)
        refs = np.zeros((count, length))
        row = 0
        while row < count:
            if kind == "constant":
                e = np.full(length, CONSTANT_ERRORS[row % len(CONSTANT_ERRORS)], dtype=np.int64)
            elif row % 2 == 0:
                amplitude = int(rng.integers(1, 40 if length <= 200 else 16))
                e = rng.integers(-amplitude, amplitude + 1, length)
            else:
                e = np.zeros(length, dtype=np.int64)
                n = 0
                while n < length:
                    hold = int(rng.integers(1, 60))
                    e[n:n + hold] = rng.integers(-30, 31) if length <= 200 else rng.integers(-8, 9)
                    n += hold
            ref = START_DUTY + signal.lfilter(bank["b"], bank["a"], e.astype(float))
            if ref.min() < DUTY_MIN + REF_MARGIN or ref.max() > DUTY_MAX - REF_MARGIN:
                continue
            errors[row] = e
            refs[row] = ref
            row += 1
        groups.append((errors, refs))
    return groups


def run_groups(groups, words, shifts, cascade, state_frac, rounding):
    return [run_fixed(words, shifts, cascade, errors, START_DUTY, state_frac, rounding)
            for errors, _ in groups]


def score(outs, groups):
    diff = np.concatenate([np.abs(out - refs).ravel() for out, (_, refs) in zip(outs, groups)])
    return np.mean(diff <= 1.0), diff.max()


def meets(fraction, worst):
    return fraction >= BOUND_FRACTION and worst <= BOUND_MAX


def direct_form(bank, groups):
    """Direct form I with 18-bit coefficients and ideal accumulators."""
    b, a = bank["b"], bank["a"]
    b_frac = COEF_W - 1 - int(np.ceil(np.log2(np.max(np.abs(b)))))
    a_frac = COEF_W - 1 - int(np.ceil(np.log2(np.max(np.abs(a)))))
    bq = np.round(b * 2.0 ** b_frac) / 2.0 ** b_frac
    aq = np.round(a * 2.0 ** a_frac) / 2.0 ** a_frac
    outs = []
    for errors, _ in groups:
        outs.append(np.round(START_DUTY + signal.lfilter(bq, aq, errors.astype(float), axis=1)))
    fraction, worst = score(outs, groups)
    return fraction, worst, b_frac, a_frac, bq, aq


def sweep_bank(bank, groups):
    rows = []
    for rounding in (True, False):
        for state_frac in (8, 9, 10, 11):
            for coef_w in range(8, COEF_W + 1):
                words, shifts = quantize(bank, coef_w, state_frac)
                outs = run_groups(groups, words, shifts, bank["cascade"], state_frac, rounding)
                fraction, worst = score(outs, groups)
                rows.append(dict(rounding=rounding, state_frac=state_frac, coef_w=coef_w,
                                 per_branch=True, fraction=fraction, worst=worst))
    for rounding in (True, False):
        words, shifts = quantize(bank, COEF_W, 10, per_branch=False)
        outs = run_groups(groups, words, shifts, bank["cascade"], 10, rounding)
        fraction, worst = score(outs, groups)
        rows.append(dict(rounding=rounding, state_frac=10, coef_w=COEF_W, per_branch=False,
                         fraction=fraction, worst=worst))
    return rows


def choose(rows):
    """Narrowest format meeting the bound, state fraction at least 10 bits."""
    good = [r for r in rows if r["per_branch"] and r["state_frac"] >= 10
            and meets(r["fraction"], r["worst"])]
    good.sort(key=lambda r: (not r["rounding"], r["state_frac"], r["coef_w"]))
    return good[0] if good else None


def write_package(path, banks):
    lines = [
        "// Generated by scripts/sweep.py, do not edit.",
        "package tk_coef_pkg;",
        "  import tk_pkg::*;",
        "",
        "  // Compensator formats chosen by the sweep",
        f"  localparam int unsigned VLOOP_STATE_FRAC_W = {SHIPPED_STATE_FRAC};",
        f"  localparam int unsigned VLOOP_ERR_W = {ERR_W};",
        f"  localparam int unsigned VLOOP_OPERAND_W = {OPERAND_W};",
        f"  localparam int unsigned VLOOP_OPERAND_SHIFT = {OPERAND_SHIFT};",
        f"  localparam int unsigned VLOOP_POLE_SHIFT = {POLE_SHIFT};",
        f"  localparam int unsigned VLOOP_SHIFT_FIELD_W = {SHIFT_FIELD_W};",
        "",
    ]
    for index, (bank, words, shifts) in enumerate(banks):
        values = [0] * 8
        values[0] = words["d"]
        values[1] = words["ki"]
        values[2] = words["p1"]
        values[3] = words["r1"]
        values[4] = words["p2"]
        values[5] = words["r2"]
        values[6] = shift_word(shifts, bank["cascade"])
        values[7] = 0
        labels = ["KD", "KI", "P1", "R1", "P2", "R2", "SHIFT", "SPARE"]
        lines.append(f"  // {bank['phases']} phases, crossover {bank['f_cross'] / 1e3:.0f} kHz")
        lines.append(f"  localparam coef_t [COEF_WORDS-1:0] COEF_BANK{index}_RESET = {{")
        for slot in range(7, -1, -1):
            word = values[slot] & ((1 << COEF_W) - 1)
            comma = "," if slot else ""
            lines.append(f"    18'h{word:05x}{comma}  // {labels[slot]} = {values[slot]}")
        lines.append("  };")
        lines.append("")
    lines.append("endpackage")
    path.write_text("\n".join(lines) + "\n")


def write_vectors(path, bank_index, groups):
    header = [
        "# Generated by scripts/sweep.py, do not edit.",
        f"# Open-loop vectors for coefficient bank {bank_index} and their lfilter reference.",
        f"# Every vector starts from a preload of {START_DUTY} with clamps [{DUTY_MIN}, {DUTY_MAX}].",
        "# A line 'V index start length' opens a vector, then one line per sample",
        "# holds e[n] and the double-precision output in units of 2^-16 duty LSB.",
    ]
    body = []
    index = 0
    for errors, refs in groups:
        for row in range(errors.shape[0]):
            body.append(f"V {index} {START_DUTY} {errors.shape[1]}")
            index += 1
            for e, ref in zip(errors[row], refs[row]):
                body.append(f"{int(e)} {int(round(ref * 65536))}")
    path.write_text("\n".join(header + body) + "\n")


def print_rows(rows):
    print("  rounding  state_frac  coef_w  shift   within_1_%  worst")
    for r in rows:
        print(f"  {'round' if r['rounding'] else 'trunc':8s}  {r['state_frac']:10d}  "
              f"{r['coef_w']:6d}  {'branch' if r['per_branch'] else 'common':6s}  "
              f"{100 * r['fraction']:10.3f}  {r['worst']:.3f}")


def print_direct_form(bank, groups):
    fraction, worst, b_frac, a_frac, bq, aq = direct_form(bank, groups)
    pole = np.max(np.abs(np.roots(aq)))
    print(f"  direct form I, 18-bit b Q.{b_frac}, a Q.{a_frac}: within_1 {100 * fraction:.3f} % "
          f"worst {worst:.3f}")
    print(f"    numerator sum {np.sum(bank['b']):.4e} double, {np.sum(bq):.4e} quantized "
          f"({100 * (np.sum(bq) / np.sum(bank['b']) - 1):+.2f} %), largest |b| {np.max(np.abs(bq)):.3f}, "
          f"integrator pole {pole:.7f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = pathlib.Path(__file__).resolve().parent.parent
    parser.add_argument("--root", type=pathlib.Path, default=root,
                        help="repository root that receives the generated files")
    parser.add_argument("--seed", type=int, default=20)
    parser.add_argument("--no-sweep", action="store_true",
                        help="write the package and vectors without the sweep table")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    packaged = []
    for index, spec in enumerate(BANKS):
        bank = design(*spec)
        print(f"{bank['name']}: {bank['phases']} phases, fc {bank['f_cross'] / 1e3:.0f} kHz, "
              f"phase margin {bank['margin']:.1f} deg with {LOOP_DELAY * 1e6:.1f} us delay")
        print(f"  d {bank['d']:.6f} ki {bank['ki']:.6f} p1 {bank['p1']:.6f} r1 {bank['r1']:.6f} "
              f"p2 {bank['p2']:.6f} r2 {bank['r2']:.6f} cascade {bank['cascade']} "
              f"fit {bank['fit_error']:.1e}")
        print(f"  duty noise gain {noise_gain(bank):.1f} duty LSB rms per ADC LSB rms")
        for count in MARGIN_PHASES:
            f_loop, margin, gain_margin = loop_margins(bank, count)
            print(f"  on {count} phase{'s' if count > 1 else ''}: crossover {f_loop / 1e3:.1f} kHz, "
                  f"phase margin {margin:.1f} deg, gain margin {gain_margin:.1f} dB")
        groups = make_vectors(bank, rng)
        if not args.no_sweep:
            rows = sweep_bank(bank, groups)
            print_rows(rows)
            print_direct_form(bank, groups)
            best = choose(rows)
            print(f"  narrowest meeting the bound: {best}")
        words, shifts = quantize(bank, COEF_W, SHIPPED_STATE_FRAC)
        packaged.append((bank, words, shifts))
        print(f"  words {words} shifts {shifts}")
        outs = run_groups(groups, words, shifts, bank["cascade"], SHIPPED_STATE_FRAC, True)
        fraction, worst = score(outs, groups)
        print(f"  shipped format: within_1 {100 * fraction:.3f} % worst {worst:.3f} "
              f"on {sum(g[0].size for g in groups)} samples")
        write_vectors(args.root / "dv/tests/cases" / f"vloop_open_loop_bank{index}.txt", index, groups)
    write_package(args.root / "rtl/pkg/tk_coef_pkg.sv", packaged)
    return 0


if __name__ == "__main__":
    sys.exit(main())
