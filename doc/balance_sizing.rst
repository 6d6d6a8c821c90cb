Balance loop word widths
========================

The current-balance unit keeps two kinds of narrow state per channel: the
exponential average of the phase current and the trim integrator. We size
both the way the compensator is sized. A script runs the fixed-point
arithmetic of the unit and a double-precision model of the same averaging and
trim loop on identical sample streams, sweeps the number of fractional bits,
and keeps the narrowest width that meets a stated bound. Truncation and
rounding are compared explicitly at every shift in the loop. The same script
then closes the trim loop on a plant with inductor ripple, which shows why
the shares spread after a spare swap.

The script is ``scripts/balance_sweep.py``, and no make target runs it yet.
All figures below are from ``python3 scripts/balance_sweep.py`` with its
default arguments (seed 1, 3,000 samples per average stream, 400 periods per
trim run). It needs NumPy and runs in about two minutes.

What is modelled
----------------

The fixed-point model follows the RTL operation for operation:

* average: ``A += shift(x * 2^F - A, avg_shift)``, with ``F`` fractional bits,
* period sum: ``P_k``, the exact sum of the channel's samples over one period,
* share error: ``N * P_k - S``, with ``S`` the sum of the ``N`` period sums,
* trim: ``T -= shift(N * P_k - S, 4 + trim_shift - G)``, with ``G``
  fractional bits below the duty LSB, clamped to ``+-trim_max * 2^G``,
* trim output: ``shift(T, G)``,

where each ``shift`` is an arithmetic right shift that either truncates or
rounds half up. The double-precision model does the same with real numbers and
no rounding. The period sums are integers and exact in both models, so only
the step and the output of the trim are rounded.

The average streams are eight channels of random walks with steps of up to
300 LSB every 500 samples and 3 LSB of Gaussian noise, saturated to the
10-bit sample range. The trim streams come from a double-precision
closed-loop run of six phases at 36 A total, with up to 1.5 A of fixed
mismatch per phase, 1 mOhm and 220 nH per phase, 5 V in, twelve samples per
192-count period and 3 LSB of noise. One run is made for each ``trim_shift``
from 4 to 12, and both models then read the same samples.

Bounds
------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Quantity
     - Bound
     - Range
   * - Average
     - ``|A_fixed - A_double|`` at most 0.25 current LSB (12.5 mA) at every
       sample
     - ``avg_shift`` 0 to 15
   * - Trim output
     - ``|trim_fixed - T_double|`` at most 1 duty LSB at every period
     - ``trim_shift`` 4 to 12, ``trim_max`` 64

Note that a truncated output alone can already be one LSB away from the real
value, so the trim bound is met only narrowly when the output truncates.

Results
-------

Worst distance from the double-precision model, for the average in current
LSBs:

.. list-table::
   :header-rows: 1

   * - Fractional bits ``F``
     - Truncate
     - Round
   * - 7
     - 14.09
     - 2.96
   * - 8
     - 6.30
     - 0.94
   * - 9
     - 3.06
     - 0.386
   * - 10
     - 1.50
     - 0.112
   * - 11
     - 0.734
     -
   * - 12
     - 0.354
     -
   * - 13
     - 0.175
     -

The error grows with ``avg_shift``, because a long time constant accumulates
many small shifted-out remainders in the same direction. Rounding meets the
bound with 10 fractional bits and truncation needs 13.

Worst distance for the trim output in duty LSBs:

.. list-table::
   :header-rows: 1

   * - Fractional bits ``G``
     - Increment truncate, output truncate
     - Increment truncate, output round
     - Increment round, output truncate
     - Increment round, output round
   * - 5
     - 6.51
     - 7.19
     - 1.86
     - 1.33
   * - 6
     - 3.23
     - 3.74
     - 1.76
     - 1.27
   * - 7
     - 1.56
     - 2.03
     - 1.76
     - 1.28
   * - 8
     - 0.996
     - 1.24
     - 1.37
     - 0.891
   * - 9
     -
     - 0.866
     - 1.19
     -

A truncated increment drifts, because every period it throws away a remainder
of the same sign. A rounded increment with a truncated output never quite gets
under 1 LSB (1.0005 at 15 bits), because the output floor alone can take up to
one LSB. With rounding on both, 6 and 7 bits still miss the bound, since the
share error of six phases is often a multiple of the step's half LSB and
rounding half up then always goes the same way. Truncating both and rounding
both meet it at 8 bits, and we round both because that leaves more margin
(0.891 against 0.996).

Chosen formats
--------------

.. list-table::
   :header-rows: 1

   * - State
     - Format
     - Rounding
   * - Average ``A``
     - signed, 10 integer and 10 fractional bits (20 bits)
     - update rounds half up, output rounds half up
   * - Period sum ``P_k``
     - signed, 15 bits, no fraction
     - exact
   * - Trim integrator ``T``
     - signed, 8 integer and 8 fractional bits plus sign (17 bits)
     - increment rounds half up, output rounds half up
   * - Open margin of the detectors
     - signed, 16 bits, no fraction
     - exact

In the RTL the rounding adds the last bit shifted out after the shift, which
gives exactly the same result as adding half before the shift.

The open margin is the period sum of ``x - open_current``, and like the period
sums it needs no sweep. A step lies between -767 (a sample of -512 against an
``open_current`` of 255) and 511, so it takes 11 bits, and 16 bits hold 32
such steps, twice the 16 samples of the longest period. The sum of the
margins over the channels takes three more bits in the large build (19 bits)
and two in the small one.

Share loop after a spare swap
-----------------------------

The word widths do not decide the share after a swap. The second part of the
script closes the loop on the testbench's phases (2.6 to 3.5 mOhm, 220 nH, 5 V
in, 0.8 V out) with a triangular ripple on every phase current. The stages
sample every 16 cycles with the testbench's stagger of two cycles per
channel. The voltage loop is taken as ideal. Six phases run until the loop
has settled, one of channels 0 to 5 fails, spare channel 6 switches 22
periods (53 us) later, and the spread of the mean phase currents from their
average is taken over 450 to 500 us after the fault. Because the script
takes the voltage loop as ideal, it cannot show the spread that the moving
duty word causes, which the top-level results below describe. We compare
three loops at ``trim_shift`` 11:

.. list-table::
   :header-rows: 1

   * - Share taken from
     - 48 A, worst
     - 48 A, mean
     - 40 A, worst
     - 40 A, mean
   * - True mean current, real trim (double precision)
     - 2.43 %
     - 2.39 %
     - 2.43 %
     - 2.39 %
   * - Average ``A`` at the tick, integer trim (alternative)
     - 9.46 %
     - 7.99 %
     - 12.85 %
     - 10.14 %
   * - Period sum ``P_k``, integer trim (this design)
     - 2.38 %
     - 1.72 %
     - 2.45 %
     - 2.05 %

The fixed-point loop on the averages is four times worse than the
double-precision loop, and the trim resolution is not the reason. At 8 A a
phase has about 7.5 A of ripple, and the average with ``avg_shift`` 3 still
passes a quarter of the ripple's fundamental. Read at the tick, it is off by
up to about 0.7 A, by an amount set by where the channel's pulse and samples
sit against the tick. The loop then equalizes the wrong currents, and a swap
renumbers the interleave and moves every channel's error. With period sums
the fixed-point loop follows the double-precision one within the trim's
quantization.

Closed-loop results at the top level
------------------------------------

The top-level tests run the whole controller on the plant model. Each one
fails a channel and reports the cover time, the Vout window from the fault to
the join and the share spread, measured as the current balance part of the
specification defines it (Phase shares), over the 20 whole periods that end
500 us after the fault (the last fault, where there are two). The
requirement is a cover within 500 us, Vout within 3 % (776 to 824 mV) and a
spread within 10 %. The figures are from ``make test`` on this revision.

.. list-table::
   :header-rows: 1

   * - Test
     - Load
     - Failed channel
     - Cover
     - Vout
     - Spread
   * - ``top_spare_swap``
     - 48 A
     - 1
     - 52.6 us
     - 793.6 to 808.2 mV
     - 1.72 %
   * - ``top_spare_swap_second_fault``
     - 24 A
     - 1, then 3
     - 67.0 us
     - 791.8 to 809.1 mV
     - 2.20 %
   * - ``top_spare_swap_joining_fault``
     - 24 A
     - 1, then 6
     - 52.8 us
     - 795.9 to 806.6 mV
     - 1.52 %
   * - ``top_spare_swap_half_load``
     - 24 A
     - 1
     - 52.6 us
     - 795.9 to 807.5 mV
     - 1.53 %
   * - ``top_swap_share_48a_ch0``
     - 48 A
     - 0
     - 52.6 us
     - 793.6 to 807.7 mV
     - 2.07 %
   * - ``top_swap_share_48a_ch2``
     - 48 A
     - 2
     - 52.6 us
     - 792.6 to 809.0 mV
     - 2.46 %
   * - ``top_swap_share_48a_ch3``
     - 48 A
     - 3
     - 52.6 us
     - 791.4 to 809.0 mV
     - 1.29 %
   * - ``top_swap_share_48a_ch4``
     - 48 A
     - 4
     - 52.6 us
     - 790.0 to 809.9 mV
     - 1.65 %
   * - ``top_swap_share_48a_ch5``
     - 48 A
     - 5
     - 52.6 us
     - 787.9 to 810.7 mV
     - 2.13 %
   * - ``top_swap_share_44a_ch2``
     - 44 A
     - 2
     - 52.6 us
     - 793.7 to 808.6 mV
     - 1.63 %
   * - ``top_swap_share_40a_ch0``
     - 40 A
     - 0
     - 52.6 us
     - 795.1 to 807.7 mV
     - 2.29 %
   * - ``top_swap_share_40a_ch3``
     - 40 A
     - 3
     - 52.6 us
     - 792.3 to 809.1 mV
     - 2.30 %
   * - ``top_swap_share_40a_ch5``
     - 40 A
     - 5
     - 52.6 us
     - 789.4 to 810.5 mV
     - 2.11 %
   * - ``top_swap_share_24a_ch0``
     - 24 A
     - 0
     - 52.6 us
     - 796.2 to 806.6 mV
     - 4.83 %
   * - ``top_swap_share_24a_ch2``
     - 24 A
     - 2
     - 52.6 us
     - 795.6 to 807.8 mV
     - 3.48 %
   * - ``top_swap_share_24a_ch3``
     - 24 A
     - 3
     - 52.6 us
     - 794.4 to 808.3 mV
     - 1.26 %
   * - ``top_swap_share_24a_ch4``
     - 24 A
     - 4
     - 52.6 us
     - 793.9 to 808.3 mV
     - 1.91 %
   * - ``top_swap_share_24a_ch5``
     - 24 A
     - 5
     - 52.6 us
     - 792.7 to 808.9 mV
     - 2.85 %
   * - ``top_swap_share_36a_ch0``
     - 36 A
     - 0
     - 52.6 us
     - 795.7 to 807.1 mV
     - 1.11 %
   * - ``top_swap_share_36a_ch1``
     - 36 A
     - 1
     - 52.6 us
     - 795.4 to 807.8 mV
     - 2.01 %
   * - ``top_swap_share_36a_ch2``
     - 36 A
     - 2
     - 52.6 us
     - 794.1 to 808.4 mV
     - 2.17 %
   * - ``top_swap_share_36a_ch3``
     - 36 A
     - 3
     - 52.6 us
     - 792.7 to 808.8 mV
     - 3.34 %
   * - ``top_swap_share_36a_ch4``
     - 36 A
     - 4
     - 52.6 us
     - 792.1 to 809.2 mV
     - 3.08 %
   * - ``top_swap_share_36a_ch5``
     - 36 A
     - 5
     - 52.6 us
     - 790.3 to 810.6 mV
     - 1.82 %
   * - ``top_swap_share_small_ch0``
     - 24 A
     - 0 (small)
     - 51.5 us
     - 789.4 to 803.4 mV
     - 4.51 %
   * - ``top_swap_share_small_ch1``
     - 24 A
     - 1 (small)
     - 51.5 us
     - 783.0 to 806.4 mV
     - 6.54 %
   * - ``top_swap_share_small_ch2``
     - 24 A
     - 2 (small)
     - 51.5 us
     - 780.6 to 809.9 mV
     - 4.69 %

Cause of the spread after a swap
--------------------------------

The spread does not come from the balance loop. In regulation the ADC reads
the output as 0 in about nine of ten samples and as +1 or -1 LSB in the
others, and the compensator turns each such sample into a step of about 20
duty LSB, so the duty word moves with a standard deviation of about 9 duty
LSB around its mean. Every channel takes its on-time from the word at its own
point of the period. On ``top_spare_swap_half_load`` without the DPWM's
sample correction, over the 178 periods from 60 us after the join to the end
of the test:

- The word a channel latches differs from the mean of the word over the
  same period by 6 to 10 duty LSB (standard deviation) from period to
  period.
- The means of that difference over the 178 periods lie within 0.7 LSB of
  zero for every channel, which is what independent samples give
  (9 / sqrt(178) is about 0.7). No fixed pattern of the word along the
  period, such as an alias of the interleaved output ripple, is needed to
  explain them.
- Filtered with a phase's L / R of about 30 periods, the differences between
  the channels' latched duty follow the measured differences between their
  currents with a correlation of 0.60. The phase currents move by 0.15 to
  0.27 A (standard deviation) about their mean of 4 A, while the trims stay
  between -1 and +1 duty LSB.

On the five worst cases, one word per period taken at the tick for every
channel brings the spread from 3.4 % to 12.2 % down to 0.9 % to 2.5 %, but
deepens the undershoot of ``top_load_step`` from 25.5 mV to 31.3 mV, because
the later channels then act on an older word. A trim loop four times faster
(``trim_shift`` 9 instead of 11) only brings it to 2.6 % to 6.5 %.

The DPWM therefore keeps each channel's own latch, which keeps the loop's
delay, and adds a per-channel sample correction that removes the slow part
of each channel's difference from the mean latched word (see the DPWM part of
the specification). The correction has a leak. A channel's own pulses leave
output ripple in the ADC samples before its next latch, and a channel that
carries more than the mean current can latch about 0.24 duty LSB lower per
ampere, which closes a positive loop through the phase current. Without the
leak, gains of N / 16 to N / 64 per period let the corrections run away to
as much as 114 duty LSB, and the five worst cases spread by 12 % to 192 %.

We chose the gain on the swap cases themselves, so they are not independent
of the choice. With a gain of N / 16 per period the large build's cases
spread by at most 4.1 %, the small build's by at most 8.2 %, and the load
step undershoots by 26.3 mV and settles in 15.3 us. With N / 8, the shipped
gain, the large build spreads by at most 4.8 %, the small build by at most
6.5 %, and the load step gives 25.8 mV and 15.1 us against 25.5 mV and
15.2 us without the correction. A gain of N / 32 leaves up to 6.1 % in the
large build.

Phase fault detector arithmetic
-------------------------------

The detectors have little arithmetic of their own. Per channel they form the
step ``x - x'`` between two samples and compare it with ``short_rise`` and
``stuck_band``, compare the magnitude ``|x|`` with ``open_band`` and the
samples with the two current limits, and count. The counts are as wide as
their fields and exact. The only narrow choices are the width of the step and
of the magnitude, and how many bits of the previous sample ``x'`` each channel
keeps. We size them the same way as the loop above, with
``scripts/detect_sweep.py`` (``python3 scripts/detect_sweep.py``, seed 1, 40
periods per stream, a few seconds). It forms every comparison in a narrow
format and in double precision on the same samples and counts the decisions
that differ, for every ``short_rise`` from 1 to 255, every ``stuck_band``
from 0 to 15 and every ``open_band`` from 0 to 255. The bound is no
differing decision at all, because a detector decision that differs by one
sample can retire a healthy phase or miss a fault.

The streams are 12,184 sample steps of single phases at -8 to 20 A with the
ripple of the reset plant and 2 LSB of noise, healthy, open, shorted (a rise
of 76 LSB per sample into full scale) and stuck, plus a ramp over the whole
sample range in steps of 3 LSB and jumps between the two full-scale codes.

.. list-table::
   :header-rows: 1

   * - Step width
     - Wrapped
     - Saturated
   * - 7 bits
     - 45,891
     - 7,877
   * - 8 bits
     - 830
     - 384
   * - 9 bits
     - 830
     - 0
   * - 10 bits
     - 544
     - 0
   * - 11 bits
     - 0
     - 0

Dropping low bits of the stored previous sample always changes decisions
(8,662 with one bit dropped and rounded, 9,092 truncated), because the
thresholds are whole sample LSBs, so each channel keeps all 10 bits of
``x'``. The magnitude needs 9 bits with saturation (3,410 differing
decisions at 8 bits, where 256 and more reads as 255).

A saturated 9-bit step would decide the same as the exact one, but it needs
the full 11-bit difference before the clamp, and the step is never stored.
The RTL therefore forms the exact 11-bit step and the exact 11-bit magnitude,
and stores only ``x'`` and ``x`` at 10 bits each.

The rail overcurrent check adds no arithmetic. It compares each 10-bit sample
with the full-scale codes and the two limits, as the pinned and overcurrent
conditions already do, and keeps three one-bit flags per channel and period
and one bit of the period before.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Rounding
   * - Previous and latest sample
     - signed, 10 bits
     - none, the sample itself
   * - Step ``x - x'`` and magnitude ``|x|``
     - signed, 11 bits, not stored
     - exact
   * - Short count, stuck and open counts
     - 4, 8 and 8 bits, as the fields
     - exact
   * - Cycles since the channel was high
     - 5 bits, saturating at 31
     - exact up to the 24-cycle window
