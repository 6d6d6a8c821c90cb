Telemetry
---------

Telemetry (``tk_telemetry``) turns the filtered samples and the balance
unit's currents into the values the host reads: averaged output voltage and
current, per-phase current and temperature, the extremes since the last
clear, and energy and charge sums. It works once per ADC sample. A sample
passes two small free-running stages, the second of which forms the power
product and takes the per-phase values, and in the cycle after them the gated
logic updates every value, so the gated clock runs in one cycle of sixteen.
Nothing goes from an input port into the gated logic in one cycle, because
the ports arrive late in the cycle and an average or the product behind them
would not meet the clock period.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg_telem_cfg``
     - in
     - ``enable`` and ``avg_shift`` from the ``TELEM`` register
   * - ``cfg_all_cmd``
     - in
     - Uses ``clear_telem``
   * - ``vloop_all_err_s2``
     - in
     - Filtered sample ``{valid, seed, err}``
   * - ``seq_all_status``
     - in
     - Uses ``ref_mv``
   * - ``bal_all_itotal``
     - in
     - Total current, 50 mA per LSB
   * - ``bal_all_iavg[N]``, ``bal_all_temp[N]``
     - in
     - Per-phase average current (50 mA per LSB) and latest temperature
       (1 degC per LSB)
   * - ``cfg_telem_rd``, ``cfg_telem_addr``
     - in
     - Read of window word ``cfg_telem_addr`` (0 to 31)
   * - ``telem_cfg_data``
     - out
     - The word, in the cycle after the read
   * - ``telem_gate_en``
     - out
     - Registered enable of the clock gate, for observation

Measurements
~~~~~~~~~~~~

A sample counts when ``vloop_all_err_s2.valid`` is high, ``enable`` is set
and no ``clear_telem`` pulse comes in the same cycle. Its output voltage is
``vout = ref_mv - 2 * err`` in millivolts (the same rule as protection), and
its current is ``bal_all_itotal`` of the same cycle. The gated logic runs in
the second cycle after the sample (the update cycle), and the per-phase values
are ``bal_all_iavg`` and ``bal_all_temp`` of the cycle before it, the first
cycle after the sample.

Every average is exponential, with 16 fraction bits and a time constant of
``2^avg_shift`` samples. An update takes ``avg_shift`` from a registered copy,
so it uses the value of the cycle before the update cycle. The first sample after a reset or a clear loads the
average, and each later sample x moves it by
``A = A - (A >>> avg_shift) + ((x * 65536) >>> avg_shift)``, where ``>>>`` is
an arithmetic shift (it rounds towards minus infinity). The host reads the
integer part ``A >>> 16``. For example, with ``avg_shift`` 4 (3.2 us) the
average of a step from 800 mV to 780 mV has covered 64 % of the step after 16
samples. The new average always lies between the old one and the sample, and
a constant input is reached exactly in the integer part, from above and from
below.

The minimum and maximum of ``vout`` and of the sample current start from the
first sample after a clear. The energy sum adds ``vout * itotal`` for every
sample, and the charge sum adds ``itotal``. Both are signed 64-bit values.
One sample lasts 0.2 us, so:

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Sum
     - LSB
     - Range
   * - Energy
     - 1 mV x 50 mA x 0.2 us = 10 pJ
     - Wraps after about 27 days at 0.8 V and 48 A
   * - Charge
     - 50 mA x 0.2 us = 10 nC
     - Wraps after about 60 years at 48 A

Window
~~~~~~

The host reads word w at 0x300 + 4 w through the configuration unit. Every
read waits two cycles for the read port, and writes answer PSLVERR. Words
that the table does not list, and the phase words of channels at or above
``NUM_CH``, read zero.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Address
     - Name
     - Contents
   * - 0x300
     - ``VOUT_AVG``
     - Average Vout in mV, signed 32 bits
   * - 0x304
     - ``VOUT_RANGE``
     - [15:0] minimum, [31:16] maximum Vout in mV, signed
   * - 0x308
     - ``IOUT_AVG``
     - Average total current, 50 mA per LSB, signed 32 bits
   * - 0x30C
     - ``IOUT_RANGE``
     - [15:0] minimum, [31:16] maximum total current, 50 mA per LSB, signed
   * - 0x310
     - ``ENERGY_LO``
     - Energy sum [31:0]. The read also keeps [63:32] for ``ENERGY_HI``.
   * - 0x314
     - ``ENERGY_HI``
     - Energy sum [63:32] as kept by the last ``ENERGY_LO`` read
   * - 0x318
     - ``CHARGE_LO``
     - Charge sum [31:0]. The read also keeps [63:32] for ``CHARGE_HI``.
   * - 0x31C
     - ``CHARGE_HI``
     - Charge sum [63:32] as kept by the last ``CHARGE_LO`` read
   * - 0x320
     - ``SAMPLES``
     - Samples since the last clear, saturating at 2^32 - 1
   * - 0x340 + 4 k
     - ``PHASE`` k
     - [15:0] average current of channel k, 50 mA per LSB, signed, [23:16]
       average temperature in degC

A 64-bit sum is read low word first, so both halves belong to one sample.
A read and an update in the same cycle return the value from before the
update.

Control
~~~~~~~

``TELEM`` (configuration register 24) holds ``avg_shift`` [3:0] (reset 4) and
``enable`` [4] (reset 1). With ``enable`` low no sample counts, every value
holds and the clock gate stays closed, while reads still work. ``CMD`` bit 3
(``clear_telem``) clears every value, the sums and the sample count, which
read zero from the fourth cycle after the write is decided. The pulse passes
the same two stages as a sample, so a clear and the samples around it keep
their order. A sample in the cycle of the ``clear_telem`` pulse is dropped. A reset clears everything, including the kept high halves.

Clock gating
~~~~~~~~~~~~

The averages, extremes, sums and per-phase values sit behind ``tk_clk_gate``.
Its enable ``telem_gate_en`` is registered and is high in the second cycle
after a counted sample or a ``clear_telem`` pulse, and in no other cycle. With a
sample every 16 cycles the enable is high in 1/16 = 6.25 % of cycles, well
under the 15 % light-load target. The telemetry unit test measures exactly
one gated cycle per sample (``make test``, ``telem_gate``: 2,000 of 32,000
cycles), and ``top_light_load`` reports ``telem_gate_en_pct`` at 1 A. The
two stages ahead of the update, the kept high halves and the read register
run on the free clock.

Verification
~~~~~~~~~~~~

The unit testbench (dv/unit/telemetry) compares every read with a model of
the rules above, and checks the gate enable in every cycle. A bound checker
(``tk_telemetry_checker``) asserts that the gate opens only for a sample or a
clear, that the averages stay between the extremes and that a read answers in
the next cycle. The top-level test ``top_log_telem`` reads the window after a
load step and compares it with the plant model.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Case
   * - ``telem_average``, ``_small``
     - 600 samples with random reads, ``avg_shift`` changed on the fly, a
       settled average against its input
   * - ``telem_extremes``, ``_small``
     - Extremes and the 64-bit energy against the testbench's own sums, a
       clear with a sample in the same cycle
   * - ``telem_limits``
     - Full-scale errors and currents, zero reference, enable low, negative
       extremes after a clear
   * - ``telem_gate``, ``_small``
     - One gated cycle per sample over 2,000 samples
   * - ``telem_reset``, ``_small``
     - Reset in mid-traffic and a read right after it
   * - ``top_log_telem``, ``_small``
     - Against the plant over a 200 us window with a load step: charge and
       energy within 3 %, sample count within 3, ``VOUT_AVG`` within 5 mV
       and ``IOUT_AVG`` within 5 % + 0.5 A of the plant's mean over the last
       2,048 cycles, Vout extremes within 4 mV, per-phase current within
       10 % + 0.5 A and temperature within 1.5 degC
