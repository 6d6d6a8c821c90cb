Compensator sizing
==================

The voltage loop's compensator is a three-pole three-zero filter in parallel
form: a direct term d, an integrator with its pole exactly at 1, and two
first-order branches. This document explains how the reset coefficient banks
were designed and how the word widths, the binary points and the rounding of
the datapath were chosen. The bit-level arithmetic itself is specified in the
voltage loop part of the interface specification.

We size the arithmetic the way the requirements ask: we sweep the word widths
against a double-precision reference, compare truncation and rounding
explicitly, and keep the narrowest format that meets the bound. The bound is
the requirements' figure: the fixed-point output must match the
double-precision filter within 1 duty LSB on 99.9 % of 100,000 random samples
and never differ by more than 2.

Everything in this document is produced by ``make sweep``, which runs the
sweep script. It designs both banks, runs the sweep, writes the generated
coefficient package and the open-loop test vectors, and prints the figures
that the tables below are taken from. The figures of the RTL come from ``make test``.

Coefficient design
------------------

Both banks are designed in continuous time for the averaged buck and then
mapped to 5 MSa/s by the bilinear transform. The plant gain runs from the duty
word (1/16 of a 192-count period) to the ADC code (2 mV per LSB), so one duty
LSB moves the output by 5 V / 3072 = 1.63 mV, or 0.81 ADC LSB. The design
assumes half load (24 A), 1 mOhm per phase and no capacitor ESR. These
parasitic values are not given by the requirements and are our assumption.

The compensator has a double zero near the LC resonance, an integrator and
two high-frequency poles. Its gain is set for the crossover, and the phase
margin is computed on the continuous loop with a 0.5 us delay for the ADC,
the 8-cycle path and the modulator.

.. list-table::
   :header-rows: 1

   * - Bank
     - Phases
     - Zeros
     - Poles
     - Crossover
     - Phase margin
   * - 0
     - 6
     - 12 kHz, double
     - 250 kHz, 1 MHz
     - 50 kHz
     - 42.8 deg
   * - 1
     - 3
     - 8 kHz, double
     - 400 kHz, double
     - 30 kHz
     - 51.2 deg

Bank 0 is the large build's reset bank and bank 1 the small build's
(``CTRL.bank_sel`` resets to 0 and 1).

Phase counts
~~~~~~~~~~~~

The plant gain above the LC resonance is proportional to the number of
switching phases, because the phase inductors are in parallel, so a bank
crosses over lower on fewer phases and higher on more. The small build runs
on four phases while its spare joins after a retirement, and either build
can drop to one phase after retirements, shedding or a host setting of
``PHASE``. The sweep therefore prints each bank's margins on one to four
phases and on six, with the plant and delay of the design.

.. list-table:: Continuous loop margins (``make sweep``)
   :header-rows: 1

   * - Bank
     - Phases
     - Crossover
     - Phase margin
     - Gain margin
   * - 0
     - 1
     - 14.7 kHz
     - 15.5 deg
     - 30.6 dB
   * - 0
     - 2
     - 22.2 kHz
     - 29.9 deg
     - 24.6 dB
   * - 0
     - 3
     - 29.3 kHz
     - 37.0 deg
     - 21.1 dB
   * - 0
     - 4
     - 36.3 kHz
     - 40.7 deg
     - 18.6 dB
   * - 0
     - 6
     - 50.0 kHz
     - 42.8 deg
     - 15.0 dB
   * - 1
     - 1
     - 13.7 kHz
     - 35.0 deg
     - 29.2 dB
   * - 1
     - 2
     - 21.9 kHz
     - 46.9 deg
     - 23.1 dB
   * - 1
     - 3
     - 30.0 kHz
     - 51.2 deg
     - 19.6 dB
   * - 1
     - 4
     - 38.0 kHz
     - 52.4 deg
     - 17.1 dB

Note that bank 0 keeps only 15.5 deg on one phase and 29.9 deg on two, so
the large build is poorly damped once it runs on fewer than three phases.

The sweep also prints a duty noise gain, the RMS of the compensator's impulse
response without the integrator, in duty LSB per ADC LSB. Every channel
latches the duty word at its own point of the period, so the word's jumps on
a flicker of the ADC code spread the phase currents (see the balance sizing
document, Cause of the spread after a swap). Bank 0 has 30.3 and bank 1
29.8. Raising a bank's crossover by its gain alone raises this figure by the
same factor, and lowering the poles to hold it down lowers the gain margin.

As a check in the time domain, the closed-loop model (``python3
dv/model/closed_loop.py --bank 1 --phase-counts 1 2 3 4``) runs a load step
from 2 A to 6 A per phase in 1 us on each phase count, with the testbench
plant's per-phase resistance and the real sample and turn-on timing, once in
double precision and once with the coefficient words and whole DPWM counts
with dither. The script fails if a run is still outside 800 mV +-1 % at its
end.

.. list-table:: Bank 1 in the closed-loop model, 2 A to 6 A per phase in 1 us
   :header-rows: 1

   * - Phases
     - Undershoot
     - Overshoot after the dip
     - Settling to +-1 %
   * - 1
     - 12.27 mV (11.41 mV)
     - 7.36 mV (7.54 mV)
     - 26.5 us (23.4 us)
   * - 2
     - 16.19 mV (16.92 mV)
     - 5.66 mV (6.45 mV)
     - 20.5 us (21.4 us)
   * - 3
     - 20.23 mV (20.23 mV)
     - 4.90 mV (5.16 mV)
     - 17.0 us (17.0 us)
   * - 4
     - 23.29 mV (22.41 mV)
     - 3.52 mV (3.73 mV)
     - 14.1 us (14.2 us)

The figures in parentheses are the quantized runs. Every run settles. The
model leaves out the transient path, which answers the first microseconds of
a large step in the RTL.

After the transform the filter is split into the parallel form. The poles
are known exactly from the transform, so the sweep fits d, ki, r1 and r2 to
the impulse response of the transformed filter by least squares, which is
exact up to rounding (the residual is below 1e-13). Bank 1 has a double pole,
so its branch 2 is fed from x1 instead of e[n] (the cascade bit), which gives
the r1 r2 z^-2 / (1 - p z^-1)^2 term.

.. list-table::
   :header-rows: 1

   * - Bank
     - d
     - ki
     - p1
     - r1
     - p2
     - r2
   * - 0
     - 19.8089
     - 0.042354
     - 0.728490
     - -16.5918
     - 0.228261
     - 36.0946
   * - 1
     - 17.0416
     - 0.021134
     - 0.598303
     - 20.7119
     - 0.598303
     - -0.502280 (from x1)

Gains are in duty LSB per ADC LSB, and r2 of bank 1 is dimensionless.

Method
------

The sweep holds a Python model of the datapath that follows the specified
order of multiply, shift, rounding and saturation step by step, with the
state fractional bits, the coefficient width and the rounding as parameters.
A narrower coefficient keeps that many significant bits of the 18-bit word,
which is what a narrower multiplier would see. Each gain word gets the
largest shift (0 to 15) that keeps it inside 18 bits, unless the row says
"common", where every gain shares the smallest of those shifts.

The reference is SciPy's lfilter with the double-precision coefficients of
the bilinear transform. Both run on the open-loop vectors defined in the
interface specification: per bank 100,000 samples in 277 vectors, each
starting from a preload of 768 and drawn so that the reference never comes
near a clamp. The sweep compares the rounded duty word with the reference
sample by sample.

Results
-------

The first table varies the state fractional bits with 18-bit coefficients.
Each cell gives the share of samples within 1 duty LSB and the worst error in
duty LSB. Truncation replaces round half up at every internal shift (the
product shifts and the pole operands), while the final rounding to the duty
word stays round half up in both columns.

.. list-table:: State fractional bits, 18-bit coefficients
   :header-rows: 1

   * - State fraction
     - Bank 0, round half up
     - Bank 0, truncate
     - Bank 1, round half up
     - Bank 1, truncate
   * - 8
     - 98.433 %, 2.55
     - 54.375 %, 5.34
     - 99.381 %, 1.95
     - 65.138 %, 4.73
   * - 9
     - 99.945 %, 1.15
     - 73.462 %, 2.86
     - 99.884 %, 1.29
     - 79.001 %, 2.57
   * - 10
     - 100.000 %, 0.78
     - 93.445 %, 1.60
     - 100.000 %, 0.88
     - 95.382 %, 1.49
   * - 11
     - 100.000 %, 0.66
     - 99.994 %, 1.02
     - 100.000 %, 0.59
     - 99.994 %, 1.04

Truncation loses half an LSB on average at every shift, and the integrator
and the pole branches accumulate that bias. It needs 11 fractional bits to
meet the bound, while round half up meets it with 10. Eleven bits would also
halve the state range to 4,096 duty LSB, which leaves the integrator no
headroom above a full duty word. Nine bits with rounding pass bank 0 but not
bank 1, so 10 is the narrowest format that meets the bound for both banks,
and it is also the architecture's minimum of ten bits below the duty LSB.

The second table varies the coefficient width with 10 fractional bits and
round half up.

.. list-table:: Coefficient width, 10 fractional bits, round half up
   :header-rows: 1

   * - Coefficient bits
     - Bank 0
     - Bank 1
   * - 10
     - 74.515 %, 5.38
     - 71.949 %, 6.60
   * - 11
     - 96.297 %, 1.96
     - 98.779 %, 1.83
   * - 12
     - 99.752 %, 1.22
     - 100.000 %, 0.93
   * - 13
     - 100.000 %, 0.83
     - 100.000 %, 0.88
   * - 18
     - 100.000 %, 0.78
     - 100.000 %, 0.88

Thirteen significant bits are the narrowest that meet the bound for both
banks. We keep 18-bit words because the coefficient store and the two
multipliers are 18 bits wide in the architecture, and the five extra bits
leave room for designs at other operating points that the host may load.

Per-branch shifts matter more than the word width. With one shift shared by
all gains (18 bits, 10 fractional bits, round half up), bank 0 reaches only
99.527 % with a worst error of 1.42, and bank 1 71.748 % with 6.57, because
the small integrator gain then keeps only a few significant bits.

Direct form I is shown for comparison with 18-bit coefficients and ideal
(unlimited) accumulators, so only the coefficient quantization counts.

.. list-table:: Direct form I, 18-bit coefficients
   :header-rows: 1

   * - Bank
     - Within 1 LSB
     - Worst
     - Numerator sum, double and quantized
     - Largest pole after quantization
   * - 0
     - 68.207 %
     - 16.54
     - 8.875e-3 and 9.033e-3 (+1.79 %)
     - 1.0000728
   * - 1
     - 100.000 %
     - 0.68
     - 3.410e-3 and 3.418e-3 (+0.23 %)
     - 1.0000000

For bank 0 the numerator sums to less than 5e-4 of its largest coefficient,
so quantizing it moves the integral gain by 1.8 % and puts the integrator
pole just outside the unit circle, and the direct form misses the bound by
far. Bank 1 happens to quantize its denominator to a sum of exactly zero and
passes, which shows that the direct form depends on the luck of each design,
while the parallel form meets the bound for both.

Chosen formats
--------------

.. list-table::
   :header-rows: 1

   * - Item
     - Choice
   * - Rounding
     - Round half up at every shift, including the duty word
   * - States
     - 24 bits, 10 fractional bits below the duty LSB
   * - Coefficients
     - 18-bit words, 13 significant bits needed
   * - Gain scaling
     - One 4-bit right shift per gain, in the SHIFT word
   * - Poles
     - 17 fractional bits, state operand rounded to 18 bits
   * - Error e[n]
     - 10 bits, integer ADC LSB

These values are the named parameters of the generated coefficient package
(``VLOOP_STATE_FRAC_W``, ``VLOOP_OPERAND_W``, ``VLOOP_OPERAND_SHIFT``,
``VLOOP_POLE_SHIFT``, ``VLOOP_SHIFT_FIELD_W`` and ``VLOOP_ERR_W``), together
with the two reset banks.

Measured on the RTL
-------------------

The unit tests ``vloop_open_loop_bank0`` and ``vloop_open_loop_bank1`` run the
same vectors through ``tk_vloop`` in the simulator and compare every duty
update with the lfilter reference (``make test``).

.. list-table::
   :header-rows: 1

   * - Bank
     - Samples
     - Within 1 duty LSB
     - Worst
     - Target
   * - 0
     - 100,000
     - 100.000 %
     - 0.781
     - 99.9 %, 2
   * - 1
     - 100,000
     - 100.000 %
     - 0.883
     - 99.9 %, 2

The worst errors equal those of the sweep's model for the shipped format,
which is a good sign that the RTL follows the specified arithmetic, although
the bit-exact comparison itself belongs to the reference model's tests.

Feed-forward step
-----------------

The reference feed-forward adds the duty change of each 1 mV reference step to
the integrator. The exact change is vin_recip / 2^16 duty LSB, and the step is
rounded to a fixed number of bits below the duty LSB in the sequencer. Its
rounding error adds up over a ramp, so we size it for the longest one, a
full-scale ramp of 1023 steps. We set the bound ourselves, since the
requirements give none for this path: after a full-scale ramp the sum of the
steps must stay within half a duty LSB of the exact change. The integrator
removes any such drift once the ramp stops, so the bound only keeps the duty
word during the ramp within one LSB of the exact duty of the reference.

The sweep script for the step (``scripts/ff_sweep.py``, run by ``make
sweep``) tries every 16-bit vin_recip at each width, with round half up and
with truncation, and prints the worst drift.

.. list-table:: Feed-forward step, worst drift after 1023 steps in duty LSB
   :header-rows: 1

   * - Bits below the duty LSB
     - Round half up
     - Truncate
   * - 8
     - 1.998
     - 3.981
   * - 9
     - 0.999
     - 1.982
   * - 10
     - 0.4995
     - 0.983
   * - 11
     - 0.250
     - 0.484

Round half up meets the bound with 10 bits, while truncation needs 11. Ten
bits is also the state's own fraction, so the step is added to x0 without a
further shift and the pending sum F has the state's format. The step itself
is at most 1024 in magnitude, which gives 12 bits with the sign. At the reset
``vin_recip`` of 40265 the step is 629 and a full-scale ramp drifts by 0.14
duty LSB.

The integrator hold after a step lasts 256 cycles. This is a time, not a
width, and we chose it from the ramp rates rather than from a sweep: every
ramp of at least 1 mV per 3.2 us keeps the integrator held without a gap,
and a slower one charges the 3 mF output with under 1 A.

Limits
------

The figures hold for open-loop vectors that keep away from the clamps. On a
clamp the fixed-point output and the linear reference part by design, and the
clamp and anti-windup are tested separately. The phase margins come from the
continuous model with an assumed delay and the assumed parasitic values above,
not from a closed-loop run.
