Verification
============

The top-level testbench closes the loop of ``tk_dpc_top`` on a model of the
power train. It drives the controller through its ports only, like a board
would: an APB4 host, a window ADC that measures the modelled output, one
smart power stage per channel and an averaged buck plant behind the stage
pads. Two internal signals of the top are read as well, because the
specification names them as observation points: the channel duty registers
``dpwm_all_chan_duty`` and the clock-gate enables ``vloop_gate_en``,
``bal_gate_en`` and ``scrub_gate_en``. The tests were written from the
specification, without reading the RTL of the units.

Every test is self-checking on a fixed seed. It prints each figure it
measures as a ``MEASURE`` line with its limit, a summary of its checks and
then ``TEST PASSED`` or ``TEST FAILED``. A test that checked nothing does not
pass.

Testbench
---------

The environment is made of plain SystemVerilog classes in
``dv/env/tk_tb_pkg.sv``. There is no methodology library. Everything that
moves with the clock runs in one step per cycle on the falling edge, so the
models see the values that the controller held during that cycle and their
outputs are stable at the next rising edge.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Job
   * - ``tk_apb_driver``
     - APB4 transfers with a random idle gap (0 to 3 cycles by default),
       random ``pprot``, byte strobes as asked, a wait-state count and a
       time-out of 400 cycles. A transfer that meets a reset is abandoned.
   * - ``tk_apb_monitor``
     - Counts completed transfers and error responses at the port
   * - ``tk_reg_model``
     - Shadow and active copies of the 24 configuration registers from the
       reset values and write masks of ``tk_pkg``, byte strobes, commit,
       coefficient words, and the expected ``PSLVERR`` of every access
   * - ``tk_adc_model``
     - Window ADC, described below, with optional Gaussian noise, spikes
       added to chosen samples and whole samples replaced by given codes
   * - ``tk_stage_model``
     - One smart stage per channel: ready after bias, hold-up after bias
       falls, current and temperature samples, and fault injection
   * - ``tk_plant``
     - Averaged per-phase buck, integrated at the 12.5 ns clock step
   * - ``tk_pulse_monitor``
     - Pulse widths, off-times, dead time and turn-on instants at every
       stage input, as the stage sees it behind its pad
   * - ``tk_vout_monitor``
     - Minimum, maximum, mean and settling time of the output in a window
   * - ``tk_share_monitor``
     - Per-phase mean currents and their largest deviation from the average
   * - ``tk_scoreboard``
     - Collects checks and measurements and prints the verdict
   * - ``tk_upset``
     - Flips one bit of a named signal by force and release

The pads are modelled in ``tk_tb_top``: while ``drive_oe`` is low every
stage sees its PWM, enable and bias inputs released (tri-state, bias off). The
shared drive-enable line is driven by ``drive_claim`` alone, since no twin
controller is on it yet.

Plant-side models
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Model
     - Behaviour and defaults
   * - Window ADC
     - One conversion every 16 cycles. The code delivered with ``adc_valid``
       in cycle t is round((R - Vout) / 2 mV), clipped to [-256, 255], with R
       the ``adc_ref_code`` of cycle t - 16 and Vout of the same cycle.
       Noise is off unless a test sets it.
   * - Stage ready
     - Rises 10 us after bias rises, falls 5 us after bias falls
   * - Stage current
     - Instantaneous phase current, 50 mA per LSB, saturated to 10 bits,
       every 16 cycles (channel k sampled 2k cycles after channel 0)
   * - Stage temperature
     - 45 degC plus 2.5 degC per ampere, slowly filtered, every 80 cycles
   * - Power train
     - 5 V in, 220 nH per phase, 3 mF output, 2.6 to 3.5 mOhm per phase
       (every phase different), 0.7 V body diodes, 12 A stages
   * - Tri-state
     - The switch node sits at -0.7 V or 5.7 V while the inductor current
       freewheels, and the current stops at zero
   * - Load
     - A current sink with a programmed slew. Below 0.6 V it scales with
       the output, so a cold start does not see a fixed current.

The stage faults are:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Fault
     - Model
   * - Open phase
     - The phase current stays zero
   * - Shorted FET
     - The switch node is held at the input while the stage is biased
   * - Stuck sensor
     - The current sample freezes at its last value
   * - Overtemperature
     - The temperature sample reads 160 degC
   * - Ready lost
     - The stage turns both FETs off and drops ready

Port checker
~~~~~~~~~~~~

``dv/sva/tk_top_checker.sv`` is bound to every instance of ``tk_dpc_top`` and
reads its ports only. The pulse bounds are the reset values of ``DPWM``
(minimum on-time 4, minimum off-time 4 and dead time 2 counts), taken from
``tk_pkg``, so random configurations never set tighter bounds than these.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``a_reset_outputs``
     - While ``rst_n`` is low and at the first two edges after it rises,
       every stage output, ``drive_oe``, ``drive_claim``, ``pgood``, ``irq``
       and ``pready`` are low and ``xs_tx`` is high
   * - ``a_enable_needs_bias``
     - ``stage_pwm_en`` only with ``stage_bias_en``. A retired phase has no
       bias, so this also covers "no phase driven while retired".
   * - ``a_enable_needs_ready``
     - ``stage_pwm_en`` low within 3 cycles of ``stage_ready`` falling
       (two synchronizer flops and the output flop)
   * - ``a_no_drive_without_oe``, ``a_drive_starts_released``
     - No stage enabled one cycle after ``drive_oe`` falls, and none enabled
       when it rises
   * - ``a_min_on``
     - A high-side pulse lasts at least the minimum on-time, unless the
       channel loses bias or drive within two cycles of its end
   * - ``a_min_off``
     - The gap between two high-side pulses lasts at least the minimum
       off-time
   * - ``a_no_shoot_through``, ``a_dead_time``
     - Between a high-side and a low-side interval the stage is tri-stated
       for at least the dead time
   * - ``a_apb_*``
     - APB4 rules at the port: setup then access, stable request during
       wait states, ``penable`` dropped after completion, no read strobes,
       known response, ``pslverr`` only with ``pready``

Note that the checker cannot tell a protection shutdown or the negative
current limit from a runt, because neither is visible at the ports. The
overvoltage, restart, latch-off and hiccup upset tests raise both on purpose.
On their fixed seeds no high-side pulse is cut (the OV hold keeps the phases
low before the hiccup), but another seed may show a shutdown cut as a runt,
which must then be looked at before it is taken for a fault.

Upsets
~~~~~~

The upset helper takes up to eight signal paths as defines
(``TK_UPSET_PATH0`` to ``TK_UPSET_PATH7``), each with an optional reference
(``TK_UPSET_REF<n>``). The paths start at ``tk_tb_top``, so a path into the
controller begins with ``dut`` (for example
``dut.u_phase_mgr.u_demand.copy1_q``). With ``TK_UPSET_SCOPE`` set to a unit's
module name the helper is bound into that unit instead, and the paths start at
the unit's scope. The test ``upset`` forces each path with one bit flipped
after a falling edge and releases it before the rising edge, so the flipped
value stays until the logic next writes the path, as a real upset would. This
is the injection that the library part of the specification gives for
``tk_tmr_reg``. A bit index past the top of the path flips its top bit, which
is how the tests reach the top bit of a counter without knowing its width.

A voted copy (``copy0_q``, ``copy1_q`` or ``copy2_q`` of a ``tk_tmr_reg``) is
named with another copy of the same register as its reference. A SECDED word
or an offset table entry is named alone and must come back to the value it had
before the upset. The helper watches the path for ``+upset_check_cycles``
cycles and reports the first cycle from which it stayed repaired, and the test
checks that figure against ``+upset_repair_max``: one cycle for a voted
register, and 4,096 cycles (one scrub pass, or one rewrite of the offset table)
for the others.

With ``TK_LOCKSTEP`` defined, ``tk_tb_top`` holds a second controller,
``dut_ref``, on the same inputs as ``dut``. It is never upset, so its outputs
are what ``dut`` would have driven without the upset. Every output of the two
is compared on every falling edge, read data included, except the read data of
``FAULT_STATUS``, ``FAULT_RAW``, ``STORE_STATUS`` and ``TMR_STATUS``, which
report the upset. A test with the lockstep reference passes only with no
differing cycle. This is the check that an upset "changes no output". An
upset of the offset table is allowed to move turn-on instants until the next
rewrite, so those tests run without the reference and rely on the pulse bounds
and the rail band instead. We checked that the comparison can fail by running
the offset table upsets with the reference, which gave 651 differing cycles.

Before each upset the test can clear the counters with ``CMD.clear_counters``
(``+upset_clear_counts``). After a voted upset the nibble of ``TMR_STATUS``
of the register's unit must be one higher and every other nibble unchanged.
After a SECDED upset ``STORE_STATUS.corrected`` must be one higher and
``uncorrectable`` unchanged, and the word is read through APB while the flip
is still in it and again after the repair, both checked against the register
model.

Tests
-----

The top-level tests are listed in ``dv/tests/tests.txt``. The large build is
the default, and ``-GNUM_CH=4 -GLOG_DEPTH=16`` selects the small one. Every
test starts the rail the way the host would: it writes ``RAMP``, sets
``CTRL.sw_en`` and writes ``COMMIT``. The soft-start charge current of the
3 mF output is 240 A divided by ``RAMP.ramp_div``, so we use 10 cycles per mV
with six or more phases and 60 / N (rounded up) with N phases, which keeps it
near 4 A per phase. A faster ramp on two or three phases trips the per-phase
overcurrent limit, as it should.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Stimulus and checks
     - Limits
   * - ``top_startup_large``, ``top_startup_small``
     - Cold start, then 2 A, 4 A and 8 A per active phase. Mean, minimum and
       maximum Vout, the number of switching phases, the interleave, idle
       spares and no fault status bits. At 4 A per phase the fraction of
       cycles with ``vloop_gate_en`` high must be 10 in 16 plus at most 2 per
       period, and with ``scrub_gate_en`` high one in eight, as the unit parts
       state.
     - ±1 %, offsets within 1/16 count
   * - ``top_startup_small_bank1``
     - As ``top_startup_small`` with coefficient bank 1 selected
     - ±1 %
   * - ``top_startup_random_init``
     - As ``top_startup_large``, with the controller starting from a random
       two-state initial state
     - as above
   * - ``top_prebias_low``, ``top_prebias_high``, ``top_prebias_high_heavy``
     - Start into 0.4 V or 0.86 V at 0.1 A or 20 A. The output is never
       pulled more than 10 mV below a pre-bias under target, and no phase
       current goes below the negative limit by more than one current-sample
       interval of low-side slew (0.73 A), since the limit acts on samples.
     - ``OCP.neg_limit``
   * - ``top_prebias_above``, ``_heavy``, ``_small``
     - Start into 0.86 V at 0.1 A or 20 A, large and small build. The output
       never rises more than 2 mV above its pre-bias from the enable until
       power-good (see the sequencer part, start above target).
     - 2 mV
   * - ``top_load_step``
     - 12 A to 36 A in 1 us after regulation at 12 A, then back to 12 A
     - undershoot 35 mV, settling to ±1 % in 25 us
   * - ``top_load_step_small``
     - The same share per phase on three phases (6 A to 18 A). The
       undershoot and settling time are printed, and regulation is checked
       before and after.
     - ±1 %
   * - ``top_load_ramp_0_to_48``
     - 0 A to 48 A at 10 A/us right after power-good. Figures are printed,
       and regulation and the fault status are checked after it.
     - ±1 %
   * - ``top_latency``
     - 24 single samples of +12 or -12 LSB, each followed by eight samples of
       the plant, replace ADC codes in regulation, with trim and the
       transient path off. The cycles from the cycle in which ``adc_valid``
       is high to the cycle in which every active channel's
       ``dpwm_all_chan_duty`` holds a value at least 50 duty LSB away (d is
       about 20 duty LSB per ADC LSB). Isolated samples are used because the
       compensator's poles filter a sample-rate alternation to almost nothing.
     - 8 cycles
   * - ``top_interleave_n2`` to ``top_interleave_n8``, ``top_interleave_n7_p160``
     - Active count 2, 3, 4, 5 (two spares), 7 (one spare) and 8, period 192,
       seven phases at period 160, and three phases with bank 1
       (``top_interleave_n3_bank1``). Mean turn-on offset of each channel
       against k * PERIOD / N over the recorded turn-ons, no runt.
     - 1/16 count
   * - ``top_phase_fault_ready``, ``top_phase_fault_ot``, ``top_phase_fault_small``
     - A stage loses ready (or overheats) half-way through the 12 A to 36 A
       step (6 A to 18 A in the small build). The channel's bias must drop,
       it must never be biased or driven again, and the rail must be back
       within ±1 % on the other phases 150 us later.
     - bias off within 8 cycles of ready loss, or 960 cycles (12 samples) of
       overtemperature
   * - ``top_spare_swap``
     - Ready lost on channel 1 at 48 A. The channel must lose bias within 8
       cycles, the first spare must switch within 500 us, the rail must stay
       within ±3 %, and the shares of the switching phases, averaged over
       450 to 500 us after the fault, must be within 10 % of their average.
     - 500 us, ±3 %, 10 %
   * - ``top_spare_swap_half_load``
     - The same at 24 A
     - as above
   * - ``top_spare_swap_second_fault``, ``top_spare_swap_joining_fault``
     - At 24 A, a second active channel loses ready while the first spare
       wakes, or the first spare loses ready once it switches. The second
       channel must lose bias within 8 cycles and the next spare must cover
       within 500 us of the second fault.
     - as above
   * - ``top_swap_share_48a_ch0`` and the other ``top_swap_share_*`` tests
     - The ``top_spare_swap`` check with the fault on channels 0, 2, 3, 4 or
       5 at 48 A, on channel 2 at 44 A, and on channels 0, 3 or 5 at 40 A
     - as above
   * - ``top_random_s1`` to ``top_random_s3``, ``top_random_small_s4``
     - Random active and spare counts, period, dead time, minimum on and off
       times, target, ramp rate, trim and dither, four random load levels
       and slews, and host traffic beside regulation (shadow writes with
       random strobes, reads checked against the model, writes to read-only
       registers, accesses to unmapped addresses, coefficient writes and
       reads in the inactive bank)
     - ±1 %, register model
   * - ``top_reset_ramp``, ``top_reset_regulate``, ``top_reset_apb``
     - Reset asserted part-way into a cycle during the ramp, during
       regulation at 24 A, or in the access phase of a shadow write. A read
       starts in the first cycle after reset ends and must complete. The rail
       must stay off for 50 us, every register must read its reset value,
       and a restart must regulate.
     - ±1 %
   * - ``top_commit_atomic``
     - A shadow write right behind ``COMMIT``, with the rail off and eight
       times while it runs. The write waits for the copy, and the active
       register keeps the value from before it.
     - 18 wait states
   * - ``top_upset_voted``
     - One copy each of the phase manager's ``u_mode``, ``u_shed_dwell``,
       ``u_skip_dwell``, ``u_skip_run``, ``u_demand``, ``u_count``,
       ``u_join_duty`` and ``u_flags`` flipped during regulation at 24 A,
       with the lockstep reference. Each copy must agree with another copy
       of its register one cycle later, and only the phase manager's
       ``TMR_STATUS`` nibble may rise, by one per upset.
     - no output change, repaired in 1 cycle, ±1 %
   * - ``top_upset_voted_seq_protect``, ``top_upset_voted_dpwm_balance``,
       ``top_upset_voted_vloop_cfg``, ``top_upset_voted_transient_scrub``
     - The same during regulation for every other voted register that the
       specification lists: the sequencer's six, protection's three, the
       DPWM master, offset sequencer, channel, guard and bias registers of
       channel 2, balance's persistence count of channel 3, the voltage
       loop's five, configuration's two, the transient path's four, the
       scrub engine's two, and the role and ready timer of channel 0 and the
       role of spare 7. The scrub walker sits behind a clock gate that runs
       one cycle in eight, so it is given eight cycles to be repaired. The
       specification gives the scrub engine no ``TMR_STATUS`` nibble, so its
       two upsets are checked for repair and for no output change only.
     - as above
   * - ``top_upset_voted_swap``
     - The same on ``u_demand``, ``u_count`` and the waking spare's
       ``g_chan[6].u_role`` and ``g_chan[6].u_timer``, while the spare wakes
       for a channel that lost ready at 24 A, with the helper bound into the
       phase manager. The spare must still cover within 500 us.
     - ±3 %, 500 us
   * - ``top_upset_voted_swap_lockstep``, ``top_upset_voted_swap_small``
     - Upsets while the spare wakes, with the lockstep reference: the top bit
       of the waking spare's ready timer and role, the demand, ``N``, the
       flags, the failed channel's role and the spare's DPWM channel and bias
       registers. The small build loses channel 0 and wakes spare 3, the case
       of finding R12.
     - no output change, ±3 %, 500 us
   * - ``top_upset_voted_hiccup``
     - A hiccup forced by ten ADC samples at 690 mV (under ``OVUV.uv_mv``).
       During the hiccup delay the sequencer's state, hiccup timer (top
       bit), sample count and ramp value, protection's fault state and retry
       count and its timers, and the loop mode are upset. The hiccup must
       have counted one retry, must still last through the upsets, and the
       rail must come back.
     - no output change, ±1 % after the restart
   * - ``top_upset_voted_transient``
     - The transient path's ``u_state``, ``u_timer``, ``u_rearm`` and
       ``u_history`` during regulation, with its ``TMR_STATUS`` count
     - ±1 %, repaired
   * - ``top_upset_secded``
     - One bit in eight stored words during regulation: shadow ``DPWM`` and
       ``HICCUP``, active ``CTRL``, ``PHASE`` and ``OVUV``, and coefficient
       words in both banks, data and check bits. Each word must read back
       corrected, be repaired by the scrub engine, and raise
       ``STORE_STATUS.corrected`` by one.
     - no output change, repaired within 4,096 cycles
   * - ``top_upset_secded_swap``, ``top_upset_secded_hiccup``,
       ``top_upset_secded_small``
     - The same on three words each during a spare swap, during a hiccup
       and in the small build (bank 1 active)
     - as above
   * - ``top_upset_sync``, ``top_upset_sync_swap``
     - One flop of one copy of the voted synchronizers of ``stage_ready``
       (channels 2 and 4) and ``drive_line`` during regulation, and of the
       waking spare 6 and the idle spare 7 during a swap. The flop must
       follow its input again within two cycles.
     - no output change
   * - ``top_upset_offset_table``, ``top_upset_offset_table_hiccup``
     - Interleave offset table entries flipped in a low, a middle and the
       top bit during regulation, and during a hiccup. Each entry must be
       rewritten to its old value, and every pulse must stay in its bounds.
       No entry is upset during a swap, because the swap itself rewrites the
       table for the new ``N``.
     - repaired within 4,096 cycles, ±1 %
   * - ``top_light_load``, ``top_light_load_aligned``
     - Shedding and pulse skipping enabled, 1 A. One phase switching, Vout
       inside the power-good window (±24 mV, the reset ``PGOOD.pg_window_mv``),
       and the fraction of cycles in which each gated group's enable is high.
       The stages take their current samples two cycles apart per channel,
       or all in the same cycle in the aligned test (``+isense_stagger=0``).
     - 15 %
   * - ``top_log_telem``, ``top_log_telem_small``
     - Telemetry cleared, a load step in a 200 us window, and every window
       value against the plant's own measurement. Then an overtemperature of
       one stage and a lost ready of another, read back from the fault log
       through APB oldest first, each inside the timestamps read before the
       fault and after its sticky bit. Last, one stored entry struck with a
       single error and another with a double error: the first is repaired
       within one scrub pass, the second is flagged in word 1 and logged as
       STORE_DED of the log
     - tolerances in the telemetry part, timestamps in order
   * - ``top_ov_ccm``, ``top_ov_ccm_hold_timeout``, ``top_ov_ccm_small``
     - Overvoltage in CCM regulation at 1 A per phase: a load of -80 A
       (-45 A in the small build) for 10 us pushes the output over
       ``OVUV.ov_mv``. The hold ends below the reference, or in the timeout
       test a remaining -40 A keeps the output up until the hold times out.
       ``PROT_STATUS.ov_hold`` is polled for the hold time. No phase may
       turn on its high side during the hold, every phase current must stay
       above the negative limit less one current-sample interval of
       low-side slew (16 + 3 cycles at the highest output seen), and
       ``FAULT_STATUS`` must show OV and HICCUP with
       ``PROT_STATUS.retry_count`` at 1. The rail must come back.
     - ``PROT_TIME.ov_hold_us`` plus the poll interval, ``OCP.neg_limit``
   * - ``top_ov_skip``
     - The same at 1 A in pulse skipping (skip and shedding on) with -15 A
       for 30 us. The loop mode must read pulse skipping before the
       overvoltage. START_FAIL is printed, since whether a channel counts as
       switching depends on the skip pulses of the last two periods.
     - as above
   * - ``top_ov_prebias``
     - A start into 0.95 V. Nothing may be driven, no OV hold may run, and
       OV, HICCUP and START_FAIL must be logged with one retry counted.
     - no drive
   * - ``top_restart_zero``, ``top_restart_prebias``
     - A hiccup forced by the ADC alone (UV), with 24 A or 1 A during the
       hiccup delay, so the restart starts from 0 V or from about 0.5 V. The
       restart must reach power-good with no fault status bit, no new
       transient event (``IOUT_STATUS.transient_events``), no second hiccup,
       phase currents inside the per-phase and negative limits (each plus
       one current-sample interval of slew), and the pre-bias must not be
       pulled down by more than 10 mV.
     - ±1 % after the restart
   * - ``top_interleave_n1``, ``top_interleave_n1_small``
     - One active phase and no spare in both builds
     - ±1 %
   * - ``top_n_change``, ``top_n_change_small``
     - ``PHASE.n_max`` written and committed while the rail runs, through
       4, 5, 2, 8, 1, 3, 0 and 6 in the large build and 2, 1, 4, 3, 0 and 3
       in the small one, at 1 A per phase. After 400 us the number of
       switching phases and ``STATUS.n_active`` must equal the limit (0
       counting as 1, and never above the active count), the offsets must
       match k * PERIOD / N, and no pulse may break its bounds. The swing
       during each change is printed.
     - ±1 %, 1/16 count
   * - ``top_ready_timeout``, ``top_ready_timeout_small``
     - Channel 1 (channel 0 in the small build) loses ready at 4 A per phase
       while the first spare's stage never raises ready. The spare must be
       retired between ``PHASE.ready_timeout_us`` - 1 and
       ``ready_timeout_us`` after its bias rose, with READY in
       ``FAULT_STATUS``. In the large build the next spare must be biased
       within a period and switch. In the small build no spare is left and
       SPARE_EXHAUSTED must be logged, and the rail runs on two phases.
     - ±3 % during, ±1 % after
   * - ``top_hiccup_latch``
     - Every start meets 0.95 V, with ``HICCUP.hiccup_delay_us`` at 200. Each
       of the three hiccups must count one more retry and last between 200
       and 201 us, the fourth request must latch the rail off with LATCHED
       logged and ``irq`` high, and nothing may be driven for 400 us. The
       host then clears the latch and ``FAULT_STATUS``, the retry count and
       ``irq`` must drop, and the rail must start and regulate again.
     - ±1 %

Test plan
---------

The table maps every target of the requirements and every finding of the
design review to the test that measures it.

.. list-table::
   :header-rows: 1
   :widths: 38 30 32

   * - Target or finding
     - Test
     - Status
   * - Compensator within 1 duty LSB on 99.9 % of 100,000 samples, never
       more than 2
     - not at the top level
     - belongs to the compensator's own testbench
   * - 12 A to 36 A step: undershoot 35 mV, ±1 % in 25 us
     - ``top_load_step``
     - tested
   * - Phase failure at full load covered by a spare within 500 us, rail
       within ±3 %, shares within 10 %
     - ``top_spare_swap``, ``top_spare_swap_half_load``
     - tested
   * - At 1 A one phase in pulse skipping, gated logic enabled in at most
       15 % of cycles
     - ``top_light_load``, ``top_light_load_aligned``
     - tested
   * - Every single upset repaired within one 4,096-cycle scrub pass, no
       pulse outside the bounds
     - ``top_upset_*``
     - every voted register that the specification lists, during regulation,
       and the phase manager, DPWM, sequencer and protection ones during a
       swap or a hiccup; SECDED words of all three stores and offset table
       entries in regulation, swap (not the table) and hiccup; synchronizer
       flops of ready and the drive line. The scrub engine's own registers
       have no ``TMR_STATUS`` nibble to check.
   * - ADC sample to duty update in at most 8 cycles
     - ``top_latency``
     - tested
   * - Five- and seven-phase interleave
     - ``top_interleave_n5``, ``top_interleave_n7``
     - tested
   * - Phase fault in the middle of a load step
     - ``top_phase_fault_*``
     - tested
   * - Pre-biased start above target
     - ``top_prebias_high``, ``top_prebias_high_heavy``, ``top_prebias_above``,
       ``top_prebias_above_heavy``, ``top_prebias_above_small``
     - tested
   * - Upset in the phase manager during a spare swap
     - ``top_upset_voted_swap``, ``top_upset_voted_swap_lockstep``,
       ``top_upset_voted_swap_small``
     - tested at 24 A, and at 12 A in the small build
   * - Hiccup retry limit, latch-off and host clear
     - ``top_hiccup_latch``
     - tested
   * - Cold twin powering up while the owner is in hiccup
     - none
     - not yet tested, needs the second controller
   * - R1 planned handover gap
     - none
     - not yet tested, needs the second controller
   * - R2 unplanned takeover and hold-up
     - none
     - not yet tested, needs the second controller
   * - R3 reference step through the spike filter
     - ``top_startup_*``, ``top_prebias_*``, ``top_reset_*``,
       ``top_restart_zero``, ``top_restart_prebias``
     - cold and pre-biased starts, and restarts after a hiccup from 0 V and
       from about 0.5 V, checked for no fault status bit and no transient
       event
   * - R4 pre-bias above target
     - ``top_prebias_*``
     - tested at 0.4 V and 0.86 V, light and heavy load
   * - R5 interleave offsets
     - ``top_interleave_*``, ``top_startup_*``, ``top_n_change``,
       ``top_n_change_small``
     - tested for N from 1 to 8 at period 192 and N = 7 at 160, and for
       run-time changes of ``n_max`` in both builds with no runt
   * - R6 commit atomicity
     - ``top_commit_atomic``
     - tested
   * - R7 compensator structure
     - not at the top level
     - belongs to the compensator's own testbench
   * - R8 integrator dead zone
     - ``top_startup_*``
     - static error checked at three loads only
   * - R9 pulses cut behind the guard
     - port checker in every test, ``top_spare_swap``, ``top_light_load``
     - spare join and shedding covered; planned handover not yet tested
   * - R10 second fault during a swap
     - ``top_spare_swap_second_fault``, ``top_spare_swap_joining_fault``
     - tested at 24 A. A waking spare whose ready never rises is retired
       by the ready timeout and the next spare tried
       (``top_ready_timeout``, ``top_ready_timeout_small``).
   * - R11 OV hold bound
     - ``top_ov_ccm``, ``top_ov_ccm_hold_timeout``, ``top_ov_ccm_small``,
       ``top_ov_skip``, ``top_ov_prebias``
     - tested in CCM (hold ended below the reference and by its time
       limit), in pulse skipping and during PREBIAS
   * - R12 unvoted counters
     - ``top_upset_voted*``
     - every listed voted counter in regulation, the spare's ready timer in
       both builds during a swap, and the hiccup timer, retry count and
       protection timers during a hiccup; the heartbeat and holdoff
       counters wait for the cross-strap unit

Results
-------

The figures are printed by ``make test`` as ``MEASURE`` lines. Tests that
fail because a feature is not built yet, or because the design and the
specification disagree, stay in the suite and are listed with their reason
in ``dv/known_issues.txt``.

How to run
----------

``make test`` runs every ``tests.txt`` under ``dv/``. A line of
``dv/tests/tests.txt`` gives the test name, the testbench top
(``tk_tb_top``), the file list (``dv/tests/tk_top_tests.f``, which reads
``rtl/tk_dpc.f``) and the arguments of the run. The plusarg ``+test`` picks
the test class, and the others set its options:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Plusarg
     - Meaning
   * - ``+test=NAME``
     - ``startup``, ``load_step``, ``latency``, ``interleave``,
       ``phase_fault``, ``spare_swap``, ``random``, ``reset``, ``commit``,
       ``upset``, ``light_load``, ``ov``, ``restart``, ``n_change``,
       ``ready_timeout`` or ``latch``
   * - ``+seed=N``
     - Seed of every random choice of the testbench
   * - ``+max_cycles=N``
     - Cycle watchdog, 400,000 by default
   * - ``+active=N``, ``+spares=N``, ``+period=N``
     - Phase counts and period of ``interleave``
   * - ``+fault=KIND``, ``+fault_ch=N``
     - Fault (``ready``, ``ot``, ``open``, ``short`` or ``stuck``) and its
       channel
   * - ``+second_fault=N``, ``+swap_load_a=X``
     - Second fault in ``spare_swap`` (1 another active channel, 2 the
       joining spare) and the load of the swap
   * - ``+upset_swap``
     - Upsets while a spare wakes
   * - ``+bank_sel=N``
     - Coefficient bank selected with the start
   * - ``+isense_stagger=N``
     - Cycles between the current samples of neighbouring stages, 2 by
       default
   * - ``+upset_unit=N``, ``+upset_store``
     - Counter that an upset must raise
   * - ``+step_low_a=X``, ``+step_high_a=X``, ``+step_slew=X``
     - Load levels and slew (A/us) of ``load_step``
   * - ``+prebias_mv=N``, ``+prebias_load_a=X``
     - Pre-biased output and load before the start
   * - ``+reset_at=WHERE``
     - ``ramp``, ``regulate`` or ``apb``
   * - ``+upset_paths=N``, ``+upset_bit=N``, ``+upset_check_cycles=N``
     - Upset paths used, the bit flipped, and the cycles before the repair
       check
   * - ``+upset_bit<n>=N``, ``+upset_unit<n>=N``, ``+upset_addr<n>=HEX``,
       ``+upset_check_cycles<n>=N``, ``+upset_repair_max<n>=N``
     - The same for path n alone, the ``TMR_STATUS`` nibble it must raise,
       and the register address that reads the upset word back
   * - ``+upset_repair_max=N``, ``+upset_clear_counts``
     - Largest repair time in cycles, and ``CMD.clear_counters`` before each
       upset
   * - ``+upset_phase=WHEN``, ``+upset_gap_us=N``
     - ``regulate``, ``swap`` or ``hiccup``, and the time between upsets
   * - ``+define+TK_LOCKSTEP``
     - Build the lockstep reference controller beside ``dut``
   * - ``+ov_case=WHERE``, ``+ov_load_a=X``, ``+ov_pulse_us=X``,
       ``+ov_tail_a=X``
     - ``ccm``, ``skip`` or ``prebias``, and the negative load that pushes
       the output up, its time and the load that follows it
   * - ``+restart_from=WHERE``
     - ``zero`` or ``prebias``
   * - ``+hiccup_delay_us=N``
     - Hiccup delay of ``latch``, 200 us by default

The testbench also builds under Verilator 5 with ``--timing``, which is how
line and branch coverage are measured.
