#!/usr/bin/env python3
"""Independent bilinear-transform design and lfilter check of the open-loop vectors."""

import argparse
import pathlib
import re
import sys

import numpy as np
from scipy import signal

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Converter, from the requirements and the loop specification
VIN = 5.0
VOUT = 0.8
C_OUT = 3e-3
L_PHASE = 220e-9
R_PHASE = 1e-3
DESIGN_LOAD_A = 24.0
FS = 5e6
PERIOD_COUNTS = 192
DUTY_STEPS = 16
ADC_LSB_V = 2e-3
STATE_FRAC = 10
POLE_FRAC = 17
CASCADE_FRAC = 6
STEP_GAP_LIMIT = 1e-2

# name: phases, double zero, pole 1, pole 2, crossover (Hz)
BANK_DESIGN = {
    0: (6, 12e3, 250e3, 1e6, 50e3),
    1: (3, 8e3, 400e3, 400e3, 30e3),
}


def plant_tf(phases):
    """Averaged buck from duty word LSB to ADC LSB."""
    inductance = L_PHASE / phases
    resistance = R_PHASE / phases
    r_load = VOUT / DESIGN_LOAD_A
    gain = VIN / (PERIOD_COUNTS * DUTY_STEPS) / ADC_LSB_V
    den = [inductance * C_OUT, inductance / r_load + resistance * C_OUT, 1.0 + resistance / r_load]
    return np.array([gain]), np.array(den)


def design_bank(phases, f_zero, f_pole1, f_pole2, f_cross):
    """Type III compensator, unity loop gain at the crossover, then bilinear to z."""
    wz, wp1, wp2, wc = (2 * np.pi * f for f in (f_zero, f_pole1, f_pole2, f_cross))
    num = np.convolve([1 / wz, 1], [1 / wz, 1])
    den = np.convolve([1, 0], np.convolve([1 / wp1, 1], [1 / wp2, 1]))
    plant_num, plant_den = plant_tf(phases)
    comp_at = np.polyval(num, 1j * wc) / np.polyval(den, 1j * wc)
    plant_at = np.polyval(plant_num, 1j * wc) / np.polyval(plant_den, 1j * wc)
    gain = 1.0 / abs(comp_at * plant_at)
    b, a = signal.bilinear(gain * num, den, fs=FS)
    return b / a[0], a / a[0]


def split_integrator(b, a):
    """C(z) = ki z^-1 / (1 - z^-1) + R(z), R without the pole at 1.

    Every polynomial here is in z^-1, lowest power first. Returns ki and R as
    (b_r, a_r).
    """
    a_rest, remainder = divide_by_one_minus_delay(a)
    if abs(remainder) > 1e-9:
        raise ValueError("design has no integrator pole at z = 1")
    ki = np.sum(b) / np.sum(a_rest)
    numerator = add_series(np.asarray(b, dtype=float), -ki * a_rest)
    quotient, remainder = divide_by_one_minus_delay(numerator)
    if abs(remainder) > 1e-9 * np.max(np.abs(b)):
        raise ValueError("integrator residue does not cancel")
    return ki, (add_series(quotient, ki * a_rest), a_rest)


def divide_by_one_minus_delay(poly):
    """Quotient and remainder of poly / (1 - z^-1)."""
    poly = np.trim_zeros(np.asarray(poly, dtype=float), "b")
    quotient = np.cumsum(poly)[:-1]
    return quotient, float(np.sum(poly))


def parse_coef_pkg(path):
    """Coefficient words of each reset bank in the generated package."""
    text = pathlib.Path(path).read_text()
    banks = {}
    for match in re.finditer(r"COEF_BANK(\d)_RESET = \{(.*?)\};", text, re.S):
        words = [int(w, 16) for w in re.findall(r"18'h([0-9a-fA-F]+)", match.group(2))]
        words = [w - (1 << 18) if w & (1 << 17) else w for w in words]
        banks[int(match.group(1))] = list(reversed(words))
    return banks


def words_to_real(words):
    """Parallel-form coefficients from the eight words of one bank."""
    shift = words[6] & 0x3ffff
    s_d, s_ki, s_r1, s_r2 = ((shift >> (4 * k)) & 0xf for k in range(4))
    cascade = bool((shift >> 16) & 1)
    return dict(
        d=words[0] / 2.0 ** (STATE_FRAC + s_d),
        ki=words[1] / 2.0 ** (STATE_FRAC + s_ki),
        p1=words[2] / 2.0 ** POLE_FRAC,
        r1=words[3] / 2.0 ** (STATE_FRAC + s_r1),
        p2=words[4] / 2.0 ** POLE_FRAC,
        r2=words[5] / 2.0 ** ((CASCADE_FRAC if cascade else STATE_FRAC) + s_r2),
        cascade=cascade,
    )


def parallel_tf(coef):
    """b, a in z^-1 of u = d e + x0 + x1 + x2 for the given real coefficients."""
    one = np.array([1.0])
    integ = (np.array([0.0, coef["ki"]]), np.array([1.0, -1.0]))
    br1 = (np.array([0.0, coef["r1"]]), np.array([1.0, -coef["p1"]]))
    if coef["cascade"]:
        br2 = (np.array([0.0, 0.0, coef["r1"] * coef["r2"]]),
               np.convolve([1.0, -coef["p1"]], [1.0, -coef["p2"]]))
    else:
        br2 = (np.array([0.0, coef["r2"]]), np.array([1.0, -coef["p2"]]))
    b, a = coef["d"] * one, one
    for nb, na in (integ, br1, br2):
        b = add_series(np.convolve(b, na), np.convolve(nb, a))
        a = np.convolve(a, na)
    return b, a


def add_series(p, q):
    """Sum of two polynomials in z^-1, lowest power first."""
    out = np.zeros(max(p.size, q.size))
    out[:p.size] += p
    out[:q.size] += q
    return out


def read_vectors(path):
    """Vectors of a sweep file: list of (start, errors, reference in duty LSB)."""
    vectors = []
    errors, refs, start, length = [], [], 0, 0
    for line in pathlib.Path(path).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if fields[0] == "V":
            if errors:
                vectors.append((start, np.array(errors), np.array(refs) / 65536.0))
            start, length = int(fields[2]), int(fields[3])
            errors, refs = [], []
            continue
        errors.append(int(fields[0]))
        refs.append(int(fields[1]))
    if errors:
        vectors.append((start, np.array(errors), np.array(refs) / 65536.0))
    return vectors


def check_bank(index, vector_path, coef_path):
    """Recompute the reference of one vector file with our own design."""
    b, a = design_bank(*BANK_DESIGN[index])
    vectors = read_vectors(vector_path)
    worst = 0.0
    samples = 0
    for start, errors, refs in vectors:
        ours = start + signal.lfilter(b, a, errors.astype(float))
        worst = max(worst, float(np.max(np.abs(ours - refs))))
        samples += errors.size
    print(f"bank {index}: {len(vectors)} vectors, {samples} samples, "
          f"largest difference to the file's reference {worst:.2e} duty LSB")

    words = parse_coef_pkg(coef_path).get(index)
    if words is None:
        print(f"bank {index}: no reset words in {coef_path}")
        return False, worst
    bq, aq = parallel_tf(words_to_real(words))
    impulse = np.zeros(4000)
    impulse[0] = 1.0
    h_design = signal.lfilter(b, a, impulse)
    h_words = signal.lfilter(bq, aq, impulse)
    step_gap = np.max(np.abs(np.cumsum(h_design) - np.cumsum(h_words)))
    print(f"bank {index}: reset words against the design, largest step-response "
          f"difference {step_gap:.2e} duty LSB per ADC LSB over 4000 samples")
    # The reset words must give the designed filter, up to the 18-bit quantization
    return worst <= 1.0 / 65536.0 and samples > 0 and step_gap < STEP_GAP_LIMIT, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=pathlib.Path, default=ROOT / "dv/tests/cases")
    parser.add_argument("--coef-pkg", type=pathlib.Path, default=ROOT / "rtl/pkg/tk_coef_pkg.sv")
    args = parser.parse_args()

    ok = True
    for index in sorted(BANK_DESIGN):
        path = args.cases / f"vloop_open_loop_bank{index}.txt"
        if not path.exists():
            print(f"missing {path}")
            ok = False
            continue
        good, _ = check_bank(index, path, args.coef_pkg)
        ok = ok and good
    print("lfilter check " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
