#!/usr/bin/env python3
"""Double-precision closed-loop model of the voltage loop on the averaged buck."""

import argparse
import math
import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np
from scipy import signal

from lfilter_vectors import (BANK_DESIGN, ROOT, design_bank, parallel_tf, parse_coef_pkg,
                             split_integrator, words_to_real)

CLK_HZ = 80e6
ADC_CYCLES = 16
PIPE_CYCLES = 7
ADC_LSB_V = 2e-3
ADC_MIN = -256
ADC_MAX = 255


def testbench_resistance(k):
    """Per-phase resistance of the testbench plant, a few milliohm each."""
    return 2.6e-3 + 0.15e-3 * ((k * 5) % 7)


@dataclass
class Plant:
    vin: float = 5.0
    l_phase: float = 220e-9
    c_out: float = 3e-3
    phases: int = 6
    period: int = 192
    dead_time: int = 2
    diode_v: float = 0.7
    modulator: str = "averaged"
    r_phase: list = field(default_factory=lambda: [testbench_resistance(k) for k in range(6)])


@dataclass
class Step:
    i_start: float = 12.0
    i_end: float = 36.0
    slew_s: float = 1e-6
    t_step: float = 50e-6
    t_end: float = 250e-6


@dataclass
class Result:
    t: np.ndarray = field(default_factory=lambda: np.zeros(0))
    vout: np.ndarray = field(default_factory=lambda: np.zeros(0))
    duty: np.ndarray = field(default_factory=lambda: np.zeros(0))
    undershoot_mv: float = 0.0
    overshoot_mv: float = 0.0
    settle_us: float = math.inf
    vout_before_mv: float = 0.0
    vout_after_mv: float = 0.0


def load_current(step, t):
    if t < step.t_step:
        return step.i_start
    if t >= step.t_step + step.slew_s:
        return step.i_end
    return step.i_start + (step.i_end - step.i_start) * (t - step.t_step) / step.slew_s


def adc_code(vref, vout):
    code = math.floor((vref - vout) / ADC_LSB_V + 0.5)
    return min(max(code, ADC_MIN), ADC_MAX)


def simulate(controller, plant, step, vref=0.8, duty_max=1536, duty_min=0, step_count=0,
             quantize=()):
    """Run one load step, one clock cycle per integration step.

    The controller maps an error sample in ADC LSB to a duty word in 1/16
    count. step_count moves the load step within the switching period.
    quantize adds what the design quantizes and the double-precision run does
    not: "duty" rounds the duty word to one duty LSB, "dpwm" gives each period
    a whole number of counts from a 4-bit sigma-delta accumulator per phase.
    """
    dt = 1.0 / CLK_HZ
    cycles = int(round(step.t_end * CLK_HZ))
    offsets = [int(round(k * plant.period / plant.phases)) for k in range(plant.phases)]
    full_scale = 16.0 * plant.period
    resistance = np.array(plant.r_phase[:plant.phases])

    # Both dead times of a period freewheel through the low-side body diode
    diode_share = 2.0 * plant.dead_time / plant.period * plant.diode_v

    # Start from the steady state at the initial load, each phase carrying its share
    conductance = 1.0 / resistance
    v0 = vref
    v_drive = v0 + step.i_start / conductance.sum()
    i_phase = (v_drive - v0) * conductance
    duty0 = (v_drive + diode_share) / plant.vin * full_scale
    controller.preload(duty0)

    vcap = v0
    if "duty" in quantize or "dpwm" in quantize:
        duty0 = math.floor(duty0 + 0.5)
    phase_duty = np.full(plant.phases, float(duty0))
    duty_reg = duty0
    dither = np.zeros(plant.phases, dtype=int)
    t_offset = step_count / CLK_HZ

    # Pipeline: a conversion started at cycle t delivers at t + 16, the duty
    # register holds the result at t + 16 + 7
    pending_samples = []
    pending_duty = []

    t_log = np.zeros(cycles)
    v_log = np.zeros(cycles)
    d_log = np.zeros(cycles)

    for cycle in range(cycles):
        t = cycle * dt
        i_load = load_current(step, t - t_offset)
        vout = vcap

        if cycle % ADC_CYCLES == 0:
            pending_samples.append((cycle + ADC_CYCLES, adc_code(vref, vout)))
        while pending_samples and pending_samples[0][0] == cycle:
            _, code = pending_samples.pop(0)
            u = min(max(controller.step(code), duty_min), duty_max)
            if "duty" in quantize or "dpwm" in quantize:
                u = math.floor(u + 0.5)
            pending_duty.append((cycle + PIPE_CYCLES, u))
        while pending_duty and pending_duty[0][0] == cycle:
            _, duty_reg = pending_duty.pop(0)

        # Each phase latches the duty at its own turn-on
        count = cycle % plant.period
        for k in range(plant.phases):
            if count == offsets[k]:
                if "dpwm" in quantize:
                    word = int(duty_reg)
                    dither[k] += word & 15
                    carry = dither[k] >> 4
                    dither[k] &= 15
                    phase_duty[k] = 16.0 * ((word >> 4) + carry)
                else:
                    phase_duty[k] = duty_reg

        # Semi-implicit Euler on the phase currents, then the output
        if plant.modulator == "averaged":
            v_sw = phase_duty / full_scale * plant.vin - np.where(i_phase > 0, diode_share, 0.0)
        else:
            v_sw = interval_switch_node(count, offsets, phase_duty, i_phase, plant)
        i_phase += dt / plant.l_phase * (v_sw - vout - resistance * i_phase)
        vcap += dt / plant.c_out * (i_phase.sum() - i_load)

        t_log[cycle] = t
        v_log[cycle] = vout
        d_log[cycle] = duty_reg

    return measure(t_log - t_offset, v_log, d_log, step, vref)


def interval_switch_node(count, offsets, phase_duty, i_phase, plant):
    """Switch node averaged over one count, with the high interval right after turn-on.

    Trailing-edge modulation puts the volt-seconds at the start of the period,
    about half a period earlier than the period average does.
    """
    v_sw = np.zeros(len(offsets))
    for k, offset in enumerate(offsets):
        position = (count - offset) % plant.period
        on_counts = phase_duty[k] / 16.0
        diode = -plant.diode_v if i_phase[k] > 0 else 0.0
        if position + 1 <= on_counts:
            v_sw[k] = plant.vin
        elif position < on_counts:
            share = on_counts - position
            v_sw[k] = share * plant.vin + (1.0 - share) * diode
        elif position < on_counts + plant.dead_time or position >= plant.period - plant.dead_time:
            v_sw[k] = diode
    return v_sw


def measure(t, vout, duty, step, vref):
    result = Result(t=t, vout=vout, duty=duty)
    before = t < step.t_step
    after = t >= step.t_step
    result.vout_before_mv = 1e3 * vout[before][-1]
    result.undershoot_mv = 1e3 * (vout[before][-1] - vout[after].min())
    result.overshoot_mv = 1e3 * (vout[after][np.argmin(vout[after]):].max() - vref)

    band = 0.01 * vref
    outside = np.nonzero(after & (np.abs(vout - vref) > band))[0]
    if outside.size == 0:
        result.settle_us = 0.0
    elif outside[-1] == len(t) - 1:
        result.settle_us = math.inf
    else:
        result.settle_us = 1e6 * (t[outside[-1] + 1] - step.t_step)
    result.vout_after_mv = 1e3 * vout[-1]
    return result


class DoubleComp:
    """Compensator in double precision: integrator branch plus the rest in direct form."""

    def __init__(self, b, a, duty_min=0, duty_max=1536):
        self.ki, (self.b_rest, self.a_rest) = split_integrator(b, a)
        self.duty_min = duty_min
        self.duty_max = duty_max
        self.x0 = 0.0
        self.zi = np.zeros(max(self.a_rest.size, self.b_rest.size) - 1)

    def preload(self, duty):
        self.x0 = float(duty)
        self.zi[:] = 0.0

    def step(self, error):
        rest, self.zi = signal.lfilter(self.b_rest, self.a_rest, [float(error)], zi=self.zi)
        u = self.x0 + rest[0]
        increment = self.ki * error
        blocked = (u > self.duty_max and increment > 0) or (u < self.duty_min and increment < 0)
        if not blocked:
            self.x0 += increment
        return u


# Requirements' limits for the 12 A to 36 A step
UNDERSHOOT_LIMIT_MV = 35.0
SETTLE_LIMIT_US = 25.0


def reset_word_tf(bank_index):
    """Transfer function of the reset coefficient words, as the design stores them."""
    words = parse_coef_pkg(ROOT / "rtl/pkg/tk_coef_pkg.sv")[bank_index]
    return parallel_tf(words_to_real(words))


def perturbed_runs(b, a, plant, step, bank_index):
    """Nominal run first, then the quantized runs that set the tolerance, then sensitivities.

    The tolerance comes from the model alone: how far its figures move when the
    quantization it leaves out is put back (the duty word, whole DPWM counts
    with dither, the 18-bit coefficient words), each at eight places of the
    step in the period. The other runs are printed for information only.
    """
    b_words, a_words = reset_word_tf(bank_index)
    positions = list(range(0, plant.period, plant.period // 8))
    spread = [("nominal", plant, 0, (b, a), ())]
    for count in positions:
        spread.append((f"duty word, step at count {count}", plant, count, (b, a), ("duty",)))
        spread.append((f"DPWM counts and dither, step at count {count}", plant, count, (b, a),
                       ("dpwm",)))
        spread.append((f"coefficient words, step at count {count}", plant, count,
                       (b_words, a_words), ()))
        spread.append((f"all three, step at count {count}", plant, count, (b_words, a_words),
                       ("dpwm",)))
    interval = Plant(modulator="interval")
    sensitivity = [
        ("loop gain -10 %", plant, 0, (0.9 * b, a), ()),
        ("loop gain +10 %", plant, 0, (1.1 * b, a), ()),
        ("interval modulator", interval, 0, (b, a), ()),
        ("no dead-time diode drop", Plant(dead_time=0), 0, (b, a), ()),
        ("phase resistance halved", Plant(r_phase=[r / 2 for r in plant.r_phase]), 0, (b, a), ()),
        ("phase resistance doubled", Plant(r_phase=[r * 2 for r in plant.r_phase]), 0, (b, a), ()),
    ]
    results = []
    for group, runs in (("spread", spread), ("sensitivity", sensitivity)):
        for name, variant, count, (num, den), quantize in runs:
            result = simulate(DoubleComp(num, den), variant, step, step_count=count,
                              quantize=quantize)
            results.append((group, name, result))
    return results


def write_prediction(path, bank_index, results):
    spread = [r for group, _, r in results if group == "spread"]
    nominal = spread[0]

    # Tolerance: the largest move of a figure from the nominal run over the
    # quantized runs, with no floor
    def tolerance(values):
        values = np.array(values)
        return float(np.max(np.abs(values - values[0])))

    undershoot_tol = tolerance([r.undershoot_mv for r in spread])
    overshoot_tol = tolerance([r.overshoot_mv for r in spread])
    settle_tol = tolerance([r.settle_us for r in spread])

    lines = [
        "# Generated by dv/model/closed_loop.py, do not edit.",
        "# Double-precision closed-loop prediction of the 12 A to 36 A load step in 1 us,",
        f"# coefficient bank {bank_index} designed by bilinear transform, six phases, averaged buck",
        "# with the testbench plant's per-phase resistance. A top-level figure agrees with the",
        "# model when it lies within the tolerance of the prediction, and the limits apply to",
        "# both. Undershoot is the drop below the output just before the step, overshoot",
        "# the peak above 800 mV after the dip, and settling the time from the start of the",
        "# load ramp to the last instant outside 800 mV +-1 %. The settling time is",
        "# ill-conditioned when the overshoot peak lies near the band edge, so the overshoot",
        "# is predicted too. Each tolerance is the largest move of its figure when the",
        "# quantization that the model leaves out is put back (duty word, whole DPWM counts",
        "# with dither, coefficient words), each with the step at eight places in the period.",
        "# The sensitivity lines are for information and do not enter the tolerances.",
        "# name value unit",
        f"undershoot_mv {nominal.undershoot_mv:.2f} mV",
        f"undershoot_tolerance_mv {undershoot_tol:.2f} mV",
        f"undershoot_limit_mv {UNDERSHOOT_LIMIT_MV:.2f} mV",
        f"overshoot_mv {nominal.overshoot_mv:.2f} mV",
        f"overshoot_tolerance_mv {overshoot_tol:.2f} mV",
        f"settle_us {nominal.settle_us:.2f} us",
        f"settle_tolerance_us {settle_tol:.2f} us",
        f"settle_limit_us {SETTLE_LIMIT_US:.2f} us",
        "settle_band_pct 1.0 %",
        f"vout_before_mv {nominal.vout_before_mv:.1f} mV",
    ]
    for group, name, result in results:
        lines.append(f"# {group}, {name}: undershoot {result.undershoot_mv:.2f} mV, "
                     f"overshoot {result.overshoot_mv:.2f} mV, settling {result.settle_us:.2f} us")
    pathlib.Path(path).write_text("\n".join(lines) + "\n")
    return nominal, undershoot_tol, settle_tol


def phase_count_runs(bank_index, counts):
    """The step at 2 A to 6 A per phase on each phase count, averaged and fully quantized.

    A run that is still outside 800 mV +-1 % at its end counts as unstable.
    """
    b, a = design_bank(*BANK_DESIGN[bank_index])
    b_words, a_words = reset_word_tf(bank_index)
    stable = True
    for phases in counts:
        plant = Plant(phases=phases, r_phase=[testbench_resistance(k) for k in range(phases)])
        step = Step(i_start=2.0 * phases, i_end=6.0 * phases, t_end=300e-6)
        for name, (num, den), quantize in (("averaged", (b, a), ()),
                                           ("coefficient words, DPWM counts", (b_words, a_words),
                                            ("dpwm",))):
            result = simulate(DoubleComp(num, den), plant, step, quantize=quantize)
            settled = math.isfinite(result.settle_us)
            stable = stable and settled
            label = f"{phases} phase" + ("s" if phases > 1 else "")
            print(f"bank {bank_index}, {label}, {2 * phases} A to {6 * phases} A, {name:31s} "
                  f"undershoot {result.undershoot_mv:6.2f} mV  overshoot {result.overshoot_mv:6.2f} mV  "
                  f"settling {result.settle_us:6.2f} us{'' if settled else '  NOT SETTLED'}")
    print("settles on every phase count" if stable else "does NOT settle on every phase count")
    return 0 if stable else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = pathlib.Path(__file__).resolve().parents[2]
    parser.add_argument("--out", type=pathlib.Path,
                        default=root / "dv/tests/cases/closed_loop_prediction.txt")
    parser.add_argument("--bank", type=int, default=0)
    parser.add_argument("--phase-counts", type=int, nargs="+", default=None,
                        help="run the per-phase step on these phase counts instead of the prediction")
    args = parser.parse_args()

    if args.phase_counts:
        return phase_count_runs(args.bank, args.phase_counts)

    b, a = design_bank(*BANK_DESIGN[args.bank])
    plant = Plant()
    step = Step()
    results = perturbed_runs(b, a, plant, step, args.bank)
    nominal, undershoot_tol, settle_tol = write_prediction(args.out, args.bank, results)
    for group, name, result in results:
        print(f"{group:11s} {name:44s} undershoot {result.undershoot_mv:6.2f} mV  "
              f"overshoot {result.overshoot_mv:6.2f} mV  settling {result.settle_us:6.2f} us")

    ok = nominal.undershoot_mv <= UNDERSHOOT_LIMIT_MV and nominal.settle_us <= SETTLE_LIMIT_US
    print(f"prediction: undershoot {nominal.undershoot_mv:.2f} mV (limit {UNDERSHOOT_LIMIT_MV} mV, "
          f"tolerance {undershoot_tol:.2f}), settling {nominal.settle_us:.2f} us "
          f"(limit {SETTLE_LIMIT_US} us, tolerance {settle_tol:.2f})")
    print("model meets the limits" if ok else "model MISSES the limits")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
