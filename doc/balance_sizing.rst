Balance loop word widths
========================

The current-balance unit keeps two kinds of narrow state per channel: the
exponential average of the phase current and the trim integrator. We size
both the way the compensator is sized. A script runs the fixed-point
arithmetic of the unit and a double-precision model of the same averaging and
trim loop on identical sample streams, sweeps the number of fractional bits,
and keeps the narrowest width that meets a stated bound. Truncation and
rounding are compared explicitly at every shift in the loop.

The script is ``scripts/balance_sweep.py``. All figures below are from
``python3 scripts/balance_sweep.py`` with its default arguments (seed 1,
3,000 samples per average stream, 400 periods per trim run, ``avg_shift`` 3
in the trim runs). It needs NumPy and runs in about a minute and a half.

What is modelled
----------------

The fixed-point model follows the RTL operation for operation:

* average: ``A += shift(x * 2^F - A, avg_shift)``, with ``F`` fractional bits,
* share error: ``N * A_k - S``, with ``S`` the sum of the ``N`` averages,
* trim: ``T -= shift(N * A_k - S, F + trim_shift - G)``, with ``G``
  fractional bits below the duty LSB, clamped to ``+-trim_max * 2^G``,
* trim output: ``shift(T, G)``,

where each ``shift`` is an arithmetic right shift that either truncates or
rounds half up. The double-precision model does the same with real numbers and
no rounding.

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

The trim bound is checked with the average width already chosen, so it
covers the error of both stages together. Note that a truncated output alone
can already be one LSB away from the real value, so the trim bound is met
only narrowly when the output truncates.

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

Worst distance for the trim output in duty LSBs, with ``F = 10`` and a
rounded average:

.. list-table::
   :header-rows: 1

   * - Fractional bits ``G``
     - Increment truncate, output truncate
     - Increment truncate, output round
     - Increment round, output truncate
     - Increment round, output round
   * - 5
     - 7.01
     - 7.21
     - 1.83
     - 1.55
   * - 6
     - 3.22
     - 3.75
     - 1.15
     - 0.808
   * - 7
     - 1.64
     - 2.11
     - 1.09
     -
   * - 8
     - 0.993
     - 1.29
     - 1.05
     -
   * - 9
     -
     - 0.891
     - 1.02
     -

A truncated increment drifts, because every period it throws away a remainder
of the same sign, and it needs 8 or 9 bits. A rounded increment with a
truncated output never quite gets under 1 LSB (1.005 at 15 bits), because
the output floor alone can take up to one LSB. Rounding both meets the bound
at 6 bits.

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
   * - Trim integrator ``T``
     - signed, 8 integer and 6 fractional bits plus sign (15 bits)
     - increment rounds half up, output rounds half up

In the RTL the rounding adds the last bit shifted out after the shift, which
gives exactly the same result as adding half before the shift.

What the sweep does not cover
-----------------------------

The sweep sizes the arithmetic. It does not tune the loop. With the 1 mOhm
plant above, one duty LSB moves a phase current by about 1.6 A (33 LSB), so
the trim loop gain per period is roughly ``N * 33 / 2^trim_shift`` against an
inductor time constant of about 90 periods. At the reset ``trim_shift`` of 6
that loop is lightly damped. The unit test ``bal_trim_closed_reset_large``
runs it with integer trims for 1000 periods and the share spread grows from
15 % to 57 %, so it is listed as a known issue. The passing closed-loop test
``bal_trim_closed_large`` uses ``trim_shift`` 13 and a 2 mOhm plant and ends
at 1.2 %. The trim resolution also limits the
share. Half a duty LSB is about 0.8 A at 1 mOhm, which is 10 % of the 8 A
share at full load. A suitable reset value of ``trim_shift`` should be chosen
against the plant model and is an open item.
