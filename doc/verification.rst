Verification
============

We verify the controller in simulation at three levels, and prove the
properties that a simulation reaches only by luck. A closed-loop top-level
testbench runs ``tk_dpc_top`` on a model of the power train, the unit
testbenches check each unit cycle by cycle against a model written from its
part of the specification, and a two-controller testbench puts two
controllers on one set of stages. Every test is self-checking on a fixed
seed. It prints each figure it measures as a ``MEASURE`` line with its limit,
then a summary of its checks and ``TEST PASSED`` or ``TEST FAILED``. A test
that checked nothing fails, and so does a test that hits its cycle watchdog.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Method
     - What it is
     - Make target
   * - Top-level testbench
     - ``dv/env``, top ``tk_tb_top``, tests in ``dv/tests/tests.txt``.
       Class-based, with constrained-random stimulus, plant model, reference
       model checker, scoreboard, bound port checker and upset injection
       (below).
     - ``make test``
   * - Unit testbenches
     - ``dv/unit/<unit>``, one ``tests.txt`` each. Each unit is driven at
       its ports and compared cycle by cycle with a model of its part of the
       specification, with the unit's checkers from ``dv/sva`` bound in.
     - ``make test``
   * - Two-controller testbench
     - ``dv/xs``, top ``tk_xs_tb_top``, tests in ``dv/xs/tests.txt``. Two
       controllers on their own clocks share one plant, one set of stage
       pins and the drive line, with link, receiver and ownership models.
     - ``make test``
   * - Proofs
     - SymbiYosys tasks in ``dv/formal`` (doc/formal.rst), and Murphi models
       of the ownership and retirement protocols in ``model/``
     - ``make formal``, ``make formal-long``, ``make model``
   * - Mutants
     - Deliberate test bugs in ``dv/mutants/mutants.tsv``, each applied to a
       copy of ``rtl/`` and run against its killing test
     - ``make mutants``, ``make mutants-eqy``
   * - Coverage
     - Line and branch coverage of ``rtl/`` in Verilator over the whole
       test list (doc/coverage.rst)
     - ``make coverage``
   * - Gate level
     - The routed large-build netlist from unknown state, through reset
       and a load step
     - ``make gate``

``make test`` runs all the ``tests.txt`` files under ``dv/``. A line gives
the test name, the testbench top, its file list and the arguments of the run.
The large build is the default, and ``-GNUM_CH=4 -GLOG_DEPTH=16`` selects the
small one (the tests with ``small`` in their names). ``make test`` excuses a
failed test only when every check that failed in it is listed for it in
``dv/known_issues.txt`` and stays within the bound given there. Any other
failed check, assertion, ``$error`` or ``$fatal``, a watchdog, a time-out or
a build error fails the run (see Known failures below).

Top-level testbench
-------------------

The testbench drives the controller through its ports only, as a board would.
It reads two internal nets that the specification names as observation
points, the channel duty registers ``dpwm_all_chan_duty`` and the clock-gate
enables. The environment is made of plain SystemVerilog classes in
``dv/env/tk_tb_pkg.sv``, with no methodology library. Everything that moves
with the clock is stepped once a cycle on the falling edge, so the models see
the values the controller held during the cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Part
     - Job
   * - APB agent (``tk_apb_agent.svh``)
     - APB4 transfers with a random idle gap of 0 to 3 cycles, random
       ``pprot``, byte strobes, wait-state count and a time-out of 400
       cycles, and a monitor of completed transfers and errors. Reads are
       checked against the register model.
   * - Register model (``tk_reg_model.svh``)
     - Shadow and active copies of every register from the reset values and
       write masks of ``tk_pkg``, byte strobes, commit, coefficient words,
       and the expected ``PSLVERR`` of every access
   * - Window ADC (``tk_adc_model.svh``)
     - One conversion every 16 cycles, round((R - Vout) / 2 mV) clipped to
       [-256, 255], with R the ``adc_ref_code`` of 16 cycles before.
       Optional Gaussian noise, added spikes and replaced samples.
   * - Stages (``tk_stage_model.svh``)
     - One smart stage per channel. Ready 10 us after bias rises, dropped
       5 us after it falls, phase current at 50 mA per LSB every 16 cycles
       (channel k 2k cycles after channel 0, all shifted by an offset that a
       test can draw), temperature 45 degC plus
       2.5 degC per ampere, sampled every 80 cycles. With the plant it makes
       the stage faults: open phase, shorted high or low side, stuck sensor,
       overtemperature (160 degC) and ready lost.
   * - Plant (``tk_plant.svh``)
     - Averaged per-phase buck at the 12.5 ns step. 5 V in, 220 nH per
       phase, 3 mF out, 2.6 to 3.5 mOhm per phase, 0.7 V body diodes. The
       switch node of a tri-stated phase freewheels through the diodes. The
       load is a current sink with a programmed slew that scales with the
       output below a knee, 0.6 V unless the test sets it.
   * - Monitors (``tk_monitors.svh``)
     - Pulse widths, off-times, dead time and turn-on instants at the
       stage pins, Vout minimum, maximum, mean and settling in a window, and
       per-phase mean currents over whole switching periods
   * - Model checker (``tk_model_check.svh``)
     - Predicts every word that reaches the channel duty registers with the
       bit-exact compensator model (``dv/env/ref/tk_ref_comp.sv``) and every
       phase-manager decision with the phase-manager model
       (``dv/env/ref/tk_ref_pm.sv``), cycle by cycle in each top-level test
   * - Scoreboard (``tk_scoreboard.svh``)
     - Collects checks and measurements and prints the verdict
   * - Upset helper (``tk_upset.sv``)
     - Flips one bit of up to eight named signals by force and release
   * - Lockstep reference (``+define+TK_LOCKSTEP``)
     - A second controller ``dut_ref`` on the same inputs, never upset.
       Their outputs are compared on each falling edge.

The soft-start charge current of the 3 mF output is 240 A divided by
``RAMP.ramp_div``, so the tests start at 10 cycles per mV with six or more
phases and at 60 / N cycles with N phases. That keeps the charge current near
4 A per phase, under the per-phase limit.

The model checker takes the ADC samples at the port and the coefficient
words from the register model, never from the design's store. It reads the
holds, preloads, trims, roles and join fields that enter the duty words
from the nets the specification names, through ``tk_obs_if``. A test that
reached REGULATE fails if it compared no duty word or no phase-manager cycle,
and it prints the words and cycles it compared. The phase-manager comparison
ends at the first difference, because the model's state departs from the
design's from then on. Events and summary outputs of the phase manager are
compared in its unit testbench only.

The upset helper takes its signal paths as ``TK_UPSET_PATH<n>`` defines, each
with an optional reference path. It forces a path with one bit flipped after
a falling edge and releases it before the rising edge, so the flip stays until
the logic next writes the path. A bit index past the top of the path flips
the top bit. A voted copy (``copy0_q`` to ``copy2_q`` of a ``tk_tmr_reg``) is
named with another copy as its reference and must agree with it again within
``+upset_repair_max`` cycles. A SECDED word or an offset-table entry is named
alone and must return to its value. Where the test names the unit of a
voted upset, the unit's ``TMR_STATUS`` nibble must rise by one and no other
nibble may move. After a
SECDED upset ``STORE_STATUS.corrected`` must rise by one, and the word is read
over APB both while the flip is in it and after the repair.

Bound checkers
~~~~~~~~~~~~~~

The checkers in ``dv/sva`` run in each testbench that holds their
module. The port checker ``tk_top_checker`` is bound to every instance of
``tk_dpc_top``, beside the log and telemetry checkers. The other checkers
are bound in their unit testbenches. The pulse bounds of the port checker are
the fields of the active ``DPWM`` word as the unit sees them
(``cfg_dpwm_cfg``). A committed value reaches the pins through the DPWM's
own configuration register, the guard and the pin flop, so for four cycles
after a change of that net the checker takes the lower of the old and new
values. With a dead time of 0 the stage may switch
straight between its high and low side. The netlist has no such net, and its
checker uses the reset values (minimum on-time 4, minimum off-time 4, dead
time 2 counts). The pulse monitor of the top-level testbench takes its bounds
from the register model's active word, a lower value at once and a higher
one 24 cycles after the commit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion (``tk_top_checker``)
     - Rule
   * - ``a_reset_outputs``
     - During reset and the first two edges after it, every stage output,
       ``drive_oe``, ``drive_claim``, ``pgood``, ``irq`` and ``pready`` low
       and ``xs_tx`` high
   * - ``a_enable_needs_bias``, ``a_enable_needs_ready``
     - ``stage_pwm_en`` only with ``stage_bias_en``, and low within 3 cycles
       of ``stage_ready`` falling. A retired phase has no bias, so this also
       covers a retired phase that switches.
   * - ``a_no_drive_without_oe``, ``a_drive_starts_released``
     - No stage enabled one cycle after ``drive_oe`` falls, and none when it
       rises
   * - ``a_takeover_then_drive``, ``a_drive_after_takeover``
     - ``drive_oe`` rises exactly in the cycle after the cross-strap unit's
       takeover strobe (RTL only, since the netlist has no such net)
   * - ``a_min_on``, ``a_min_off``
     - High-side pulse and gap at least the minimum on and off time. A pulse
       is excused only if bias or drive is lost within two cycles of its end,
       or the DPWM's negative-limit or shutdown cut is high in its last cycle.
   * - ``a_no_shoot_through``, ``a_dead_time``
     - The stage is tri-stated for at least the dead time between a high-side
       and a low-side interval
   * - ``a_apb_*``
     - APB4 protocol at the port: setup then access, stable request in wait
       states, known request and response, no read strobes, ``pslverr`` only
       with ``pready``

Two-controller testbench
------------------------

``tk_xs_tb_top`` holds ``dut0`` (``ctrl_id`` 0) and ``dut1`` (``ctrl_id`` 1)
on one plant and one set of stages, and reuses the plant, stage, ADC, APB and
register model classes. Each controller has its own clock, host and ADC.
Controller 1 runs ``+ppm`` parts per million off controller 0 and starts at a
random phase, and the plant runs on a third, exact 80 MHz clock.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Job
   * - Pads and power
     - A controller's stage outputs reach the shared pins only while its
       ``drive_oe`` is high, and a pin driven by both with different values
       is unknown. ``drive_line`` is the OR of both claims. With
       ``+line_delay_ns`` each controller sees its own claim at once and
       the twin's claim that much later (0 by default). Power-off
       releases every output of a controller and holds it in reset.
   * - Link (``tk_xs_link.sv``)
     - One per direction. Delay, bit flips at a rate, dropped, cut,
       corrupted or held frames of a given type, and a stuck line, each on
       the sender's bit grid
   * - Receiver model (``tk_xs_frames.svh``)
     - The receiver of the redundancy part, written from its text, for what
       each controller sends and receives: sampling, framing, CRC-16-CCITT,
       heartbeats and the adoption of mirror sets
   * - Ownership model (``tk_xs_env.svh``)
     - Every claim after the listen time, the heartbeat timeout and the
       holdoff, or after an OFFER and ACCEPT for an armed standby, every drop
       after an OFFER for a host's ``CMD.handover``, arbitration pulses of
       10 and 4 cycles, and the roles ``XS_STATUS`` may show
   * - Shared-pin checker (``tk_xs_checker``)
     - Never both ``drive_oe`` high, measured in time, no pin driven by both,
       no enable without bias or ready or on a channel the driver reads
       RETIRED (``ROLES`` polled every 5 us, and the sticky mask at a
       takeover), no bias or enable on a channel whose role in the driving
       controller is RETIRED in the same cycle, and the minimum on and off
       times across the two clocks
   * - Per-cycle rules
     - No ``pgood`` without the drive for more than four cycles, a standby's
       ``adc_ref_code`` equal to its adopted ``ref_mv`` (512 mV without a
       set), every STATUS frame acknowledging the set received

``XS_STATUS`` is read over APB and compared with the models, and
``XS_ERRORS`` and ``XS_COUNTS`` are compared with the receiver model's
counts. ``tk_top_checker`` stays bound to both controllers.

Test plan
---------

Each table below covers one feature area. The Figure column gives the limit
that the test asserts, and where the test measures a target of the
requirements, the figure measured on this revision with the make target that
measured it. Rows without a measured figure assert their limits and print
their figures only. The top-level tests also run the port checker and the
model checker, and the two-controller tests the shared-pin checker, the
ownership model and the per-cycle rules, so those checks are not repeated in
the rows. A pattern such as ``dpwm_offsets*`` names the tests whose names it
matches.

Registers and APB
~~~~~~~~~~~~~~~~~

The configuration testbench (``dv/unit/cfg``) drives ``tk_cfg`` through
random APB traffic and compares its outputs cycle by cycle with a
scoreboard built from the register part: read data, ``PSLVERR``, wait states,
host commands, unit configurations, coefficient reads and scrub answers.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Reset values
     - ``cfg_reset_values``, ``cfg_reset_values_small``,
       ``cfg_reset_codes``, ``cfg_reset_codes_small``
     - Every register of both builds reads its reset value. The stored
       codewords after reset are clean, and their data half equals the reset
       value, undefined bits included.
     - exact
   * - Access, strobes and errors
     - ``cfg_access``, ``cfg_access_small``, ``cfg_slverr``,
       ``cfg_slverr_small``
     - Random traffic over the whole map with random strobes, then all
       words read back. Only telemetry and fault-log reads wait. Reads of
       ``COMMIT`` and ``CMD`` do nothing. Every error response (a write to a
       read-only register, an unmapped address, a log slot past the depth, a
       write to the active coefficient bank while the rail runs) leaves every
       register unchanged.
     - exact against the model
   * - Atomic commit
     - ``cfg_commit_atomic``, ``cfg_commit_busy``, ``top_commit_atomic``
     - ``COMMIT`` followed at once by shadow writes, with the loop idle and
       busy. A shadow write waits for the copy, and a commit waits for the
       loop to go idle and completes in the cycle after. At the top level, a
       shadow write right behind ``COMMIT`` with the rail off and eight times
       while it runs, and the active register keeps its old value.
     - at most 18 wait states (top level)
   * - Coefficient banks
     - ``cfg_bank_select``, ``top_bank_switch``, ``top_bank_switch_small``
     - Bank select committed against coefficient writes and reads, with the
       loop reading every cycle. At the top level the other bank committed at
       4 A per phase and back 200 us later, with ``STATUS.active_bank``
       following and ``pgood`` high.
     - ±1 % from 10 us before to 100 us after each switch
   * - Read ports
     - ``cfg_read_ports``, ``cfg_read_ports_small``
     - Telemetry window, every fault-log slot and ``LOG_STATUS`` through
       their read ports, and the telemetry clear of ``CMD``
     - exact
   * - Random traffic
     - ``cfg_random_1``, ``cfg_random_2``, ``cfg_random_small``
     - 2,500 random transfers from a random initial state, with single
       errors struck in the stores, scrub walking, loop reads and two resets
       in mid-transfer. At least 100 commits, 1,000 scrub steps and 10
       repairs must happen.
     - exact against the model
   * - Host traffic beside regulation
     - ``top_random_s*``, ``top_random_small_s4``
     - Shadow writes with random strobes, reads checked against the register
       model, writes to read-only registers, unmapped accesses and
       coefficient traffic in the inactive bank while the rail regulates
       (see the voltage loop table)
     - register model

SECDED and scrub
~~~~~~~~~~~~~~~~

The scrub testbench (``dv/unit/scrub``) runs ``tk_scrub`` against
behavioural configuration and log stores that hold a true value and an
injected fault of none, one or two flipped bits for each word.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Codec
     - ``lib_secded``
     - Every single and double flip of all-zero, all-one and random words
       at the three data widths of the design (18, 32 and 57 bits), each
       corrected or flagged as uncorrectable, and clean words passed
     - exact
   * - Register and coefficient stores
     - ``cfg_upset``, ``cfg_upset_small``, ``cfg_scrub_race``
     - Single errors in each store and at each bit position corrected on
       read, committed corrected, merged with a partial write and repaired by
       one scrub step. Double errors reported, and a commit with one
       abandoned. Host writes and commits against scrub steps on the same
       word, in the same and the next cycle.
     - exact against the model
   * - Scrub walk
     - ``scrub_walk``, ``scrub_walk_small``
     - CRC-16-CCITT against the check value 0x29B1 of "123456789" and
       against the active words after each pass. Single and double errors
       with 30 % of the steps dropped, every single error repaired within a
       pass and the corrected and uncorrectable counts exact. The counts
       clear, and a reset restarts the walk at the first word.
     - pass at most 4,096 cycles, gate enabled in at most 15 % of cycles
   * - Fault-log store
     - ``protect_log_ecc``, ``protect_log_ecc_small``,
       ``protect_log_scrub_write``, ``protect_log_scrub_write_small``,
       ``protect_log_scrub_empty``, ``protect_log_scrub_empty_small``,
       ``lib_ram_1p``
     - Single and double errors corrected on read, repaired by scrub,
       flagged in word 1 and cleared by a new entry. A scrub step dropped by a
       write or a host read is retried. Errors in empty slots are repaired
       without an event. The one-port RAM model against an array.
     - exact against the port model
   * - Double error in a store
     - ``protect_store_ded``
     - A double error outside the active bank is only logged, and one in the
       active bank, from configuration or from scrub, starts a hiccup
     - exact
   * - Stored words at the top level
     - ``top_upset_secded*``
     - See the upsets table
     - see there

Voltage loop and compensator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compensator testbench (``dv/unit/comp``) runs ``tk_vloop_comp`` against
the bit-exact model of the compensator (doc/reference_model.rst). The voltage
loop testbench (``dv/unit/vloop``) runs the whole ``tk_vloop`` with a
coefficient store whose read port carries a marker word outside a read, so a
capture in the wrong cycle shows as a mismatch. The open-loop vectors in
``dv/tests/cases`` come from a double-precision ``lfilter`` of the
coefficients.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Accuracy against double precision
     - ``comp_lfilter_bank0``, ``comp_lfilter_bank1``,
       ``vloop_open_loop_bank0``, ``vloop_open_loop_bank1``,
       ``vloop_avp_open_loop``
     - 100,000 or more open-loop samples per bank against the ``lfilter``
       reference, also under a constant AVP correction with period ticks. An
       unparsed vector line fails the test.
     - 99.9 % within 1 duty LSB, none above 2. Measured 100.000 % within 1,
       largest 0.781 (bank 0) and 0.883 (bank 1) duty LSB (``make test``)
   * - Bit-exact arithmetic
     - ``comp_random_1``, ``comp_random_2``, ``comp_random_3``,
       ``comp_rounding``, ``comp_clamp``, ``comp_ff_clamp``,
       ``comp_current_limit``, ``vloop_clamp``, ``vloop_sat_count``
     - Random segments with new coefficients, reference ramps, feed-forward
       steps, holds, preloads, bank switches, spikes and resets, each duty
       word against the model, and a failure if any feature is never
       reached. Rounding ties that tell round-half-up from truncation.
       Long drives into both clamps with no wrap and no windup, recovery
       within 5 samples, and the saturation count holding at 65,535. The
       feed-forward fold stopping at the clamp's duty, and the integrator
       holding while every ACTIVE channel is cut pulse by pulse.
     - exact
   * - Sample timing
     - ``comp_latency``, ``comp_offsets``, ``comp_early_sample``,
       ``vloop_latency``, ``vloop_hold``
     - ``err_s2`` in cycle 2 and the duty in cycle 6 after ``adc_valid``.
       Holds and preloads from each source at every offset of a sample, two
       and three sources in one cycle, sample spacings of 11 (taken) and 10
       or 8 (skipped), a hold in cycle 4 dropping the update, preload
       priority
     - exact cycle
   * - Spike filter and reseed
     - ``vloop_reseed``, ``vloop_reseed_stale``
     - A reference step discards three samples and takes a seed without a
       spike test, spikes are replaced twice and the new level then accepted.
       With ``settle_samples`` 0, samples delivered 1 and 15 cycles after the
       step are discarded and one delivered 16 cycles after it seeds
     - exact
   * - AVP
     - ``comp_avp``, ``vloop_avp``
     - Correction of 50 LSB at 5 A and gain 0.5, its update cycle, the
       product slot moved off multiplier B's busy cycle, rounding half up,
       drop under the phase manager's hold, saturation
     - exact
   * - Feed-forward
     - ``vloop_feed_forward``
     - Steps between zero-error samples move the duty by exactly their sum,
       rising and falling, also during a hold
     - exact
   * - Clock gate
     - ``comp_gating``
     - Enable high in no more cycles than the sample schedule needs, and low
       under the phase manager's hold except for preloads
     - nominal schedule
   * - Load step
     - ``top_load_step``, ``top_load_step_small``,
       ``top_load_step_at*``, ``top_load_step_small_at*``,
       ``top_load_ramp_0_to_48``
     - 12 A to 36 A in 1 us after regulation at 12 A and back. The same
       share per phase on three phases of the small build. The ``_at``
       cases delay the step by 0 to 180 cycles (``+step_delay_cycles``), so
       it falls at other points of the sample grid and the switching
       period. 0 A to 48 A at 10 A/us right after power-good, with
       regulation and no fault after it.
     - undershoot at most 35 mV, ±1 % within 25 us (large build). Measured
       11.1 to 13.6 mV and 4.7 to 7.2 us over 94 placements
       (``make test``, ``top_load_step``, ``top_load_step_at*``,
       ``top_sweep_step_*``)
   * - Load step, port sweep
     - ``top_sweep_step_*``
     - Written from the specification alone: the 12 A to 36 A step in 1 us
       in the large build, delayed by 0 to 574 cycles in steps of 7 cycles
       (``+step_delay``), so it falls at every point of three switching
       periods
     - undershoot at most 35 mV, within 792 to 808 mV from 25 us after the
       step
   * - Latency at the top
     - ``top_latency``
     - 24 single samples of ±12 LSB replace ADC codes in regulation, trim
       and transient path off. Cycles from ``adc_valid`` to every active
       channel's duty register moving by 50 duty LSB or more.
     - at most 8 cycles. Measured 7 (``make test``)
   * - Duty words at the top
     - model checker in every top-level test
     - Every duty-register word against the compensator model and the mixer
       rule, clamp(u + trim, 0, 4095) limited to ``join_duty`` while a
       channel joins, zero after a cycle with ``run`` low
     - exact
   * - Random configurations
     - ``top_random_s1``, ``top_random_s2``, ``top_random_s3``,
       ``top_random_small_s4``, ``top_random_uv_margin``, ``top_random_s5``,
       ``top_random_s6``, ``top_random_small_s7``
     - Random active and spare counts, period, dead time, minimum on and off
       times, target, ramp rate, trim, dither, ADC noise, and four random
       load levels and slews. The dead time and the minimum on and off times
       are drawn over their whole fields (0 to 15 and 0 to 63 counts), with
       the ends drawn more often. ``top_random_uv_margin`` fixes one such draw
       with OVUV at its reset values, whose UV threshold lies 31 mV under the
       target.
     - ±1 % at each load

DPWM
~~~~

The DPWM testbench (``dv/unit/dpwm``) measures the pulses at the pins and
computes the expected widths, offsets and pin levels from the DPWM part. The
tests and their measured figures are tabled in the DPWM part of the
specification (doc/interface/dpwm.rst), so this table gives the groups only.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Pulse width and dither
     - ``dpwm_width``, ``dpwm_width_no_dither``, ``dpwm_duty_phase``,
       ``dpwm_example``, ``dpwm_low_duty``
     - Each width against the dither model, 16-pulse means, dead time,
       limits at ``min_on`` and ``on_max``, duty updates at all 192 phases
       of the counter, the specification's worked example, duty words 0x001
       to 0x00F whose starts without a pulse move the accumulator
     - exact
   * - Interleave
     - ``dpwm_offsets``, ``dpwm_offsets_small``, ``top_interleave_n*``
     - Mean turn-on over 32 periods for every N at P = 192 and 200. At the
       top level N = 1 to 5, 7 and 8 at period 192 (N = 1 also small), N = 3
       on bank 1, and seven phases at period 160, with no runt. The start-up
       tests check the interleave of the full phase count.
     - within 1/16 count. Measured at most 0.035 count for five and seven
       phases (``make test``, ``top_interleave_n5``, ``top_interleave_n7``)
   * - Timing fields below reset
     - ``top_dpwm_bounds_low``, ``top_dpwm_bounds_zero``
     - A normal start with dead time 1 and minimum on and off times of 2
       counts, and with all three at 0, then 1 A and 4 and 8 A per phase.
       The port checker and the pulse monitor judge every pulse against the
       active fields.
     - ±1 %, no pulse violation
   * - Changes of N
     - ``dpwm_n_change``, ``dpwm_n_change_seed2``, ``dpwm_n_change_small``,
       ``dpwm_n_change_randcfg``, ``dpwm_n_change_randcfg_small``,
       ``top_n_change``, ``top_n_change_small``, ``dpwm_half_step``
     - 60 changes of N at random phases, with a period change, each width
       exact, table rewrite time and offsets after it. Offset changes of
       exactly half a period shorten the period. At the top level
       ``PHASE.n_max`` committed through eight values (six in the small build)
       while the rail runs, with the switching count and ``STATUS.n_active``
       checked 400 us after each.
     - table rewritten within 16 cycles, offsets within 1/16 count, ±1 %
   * - Roles and the drive gate
     - ``dpwm_roles``, ``dpwm_roles_small``, ``dpwm_gate_edges``,
       ``dpwm_gate_edges_small``, ``dpwm_cuts``
     - Join, shed, add, retire, ready and ownership loss. The pin levels
       around each gate edge. The exact pin timing of each cut
       (``neg_limit``, ``oc_fast``, blank, shutdown, OV hold, all-on,
       ``run``, ready, bias).
     - exact
   * - Overrides and skipping
     - ``dpwm_overrides``, ``dpwm_overrides_seed5``,
       ``dpwm_overrides_small``, ``dpwm_overrides_randcfg``,
       ``dpwm_overrides_randcfg_small``, ``dpwm_skip``
     - Random streams of every override against the pulse bounds and the
       override rules. A skip pulse in exactly the fired periods, with diode
       emulation.
     - no bound broken
   * - Sample correction
     - ``dpwm_equalize``, ``dpwm_equalize_small``
     - The duty registers against the correction rules, each correction
       against the rounded S / N - w_k, their sum, and the clearing of a
       shed channel
     - sum at most N / 2
   * - Starts and restarts
     - ``dpwm_first_start``, ``dpwm_first_start_small``,
       ``dpwm_restart``, ``dpwm_restart_small``, ``dpwm_first_wait``,
       ``dpwm_first_wait_small``, ``top_first_pulse_*``
     - First pulse of each channel at its offset. No wide word left in the
       registers at a restart, and no low side on before a channel's first
       pulse after a restart in CCM. At the top level the first high interval of
       each channel after each rise of ``run`` is no wider than the largest
       word its register held since that start (five starts in the short
       cases, two in the restart cases).
     - no excess
   * - First pulse of a start in CCM
     - ``top_ccm_restart_one``, ``top_ccm_restart_one_small``,
       ``top_ccm_restart_one_above``
     - Hiccup restarts on one phase after an overtemperature, the stage kept
       biased, with the phase's period start placed in the first five cycles
       after ``run`` rises (restarts from about 785 mV, and from about
       813 mV in the ``_above`` case). After each rise of ``run`` no channel
       may have its low side on before its first pulse, the phase current
       must stay at or above -``neg_limit``, and NEG_CURRENT must not be
       set.
     - no low-side cycle, -10 A
   * - Drive handover path
     - ``dpwm_xs``, ``dpwm_xs_small``, ``dpwm_stop_cancel``,
       ``dpwm_stop_cancel_small``
     - Exported count, ``stop`` with an all-on under it, ``align`` to
       random counts. At a cancel in the stop every channel whose start came
       during the stop takes its pulse when the stop falls, and its next
       pulse comes on its offset unless the off-time rule delays it.
     - rise at most D + 2 cycles after ``stop``
   * - Reset
     - ``dpwm_reset``
     - See the resets table
     - see there
   * - Upsets
     - ``dpwm_upset_*``
     - See the upsets table
     - see there

Phase manager
~~~~~~~~~~~~~

The phase-manager testbench (``dv/unit/phase_mgr``) runs directed scenarios
and checks in each cycle that the biases follow the roles, that ``N``
equals the count of ACTIVE and JOINING channels and that
``pm_seq_phases_ready`` follows the roles of the cycle before. The
reference-model testbench (``dv/unit/pm_ref``) compares all outputs with the
phase-manager model under random traffic, as doc/reference_model.rst
describes.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Initial roles
     - ``pm_init_large``, ``pm_init_small``
     - Roles from the configuration rule, all biases dropped at OFF, counts
       beyond the build clamped
     - exact
   * - Retirement and spare swap
     - ``pm_retire_running_*``, ``pm_retire_waking_joining_*``,
       ``pm_two_faults_*``, ``pm_rescue_*``, ``pm_timeout_*``,
       ``pm_clear_*``
     - A running channel retired in one cycle, the lowest spare woken, its
       join at a tick with the ramp from the pre-bias duty, then ACTIVE.
       Faults of a waking and of a joining spare, two faults in one cycle
       with their events in channel order, the pool running dry, a rescue by
       the lowest ready SHED channel, the ready timeout, and the host clear.
     - exact cycle
   * - Phase limit
     - ``pm_nmax_large``, ``pm_nmax_small``
     - Highest channels shed at the next tick when ``n_max`` falls, back
       lowest first one per tick, a limit of 0 keeps one phase
     - exact
   * - Shedding, adding and skipping
     - ``pm_shed_add_*``, ``pm_skip_large``, ``pm_skip_small``,
       ``pm_skip_threshold_*``, ``pm_skip_after_shed_*``,
       ``pm_add_during_join_*``, ``pm_allon_restore_*``
     - Shed after the dwell, highest first, nothing inside the hysteresis
       band, an add at once above N * ``i_add``, and every SHED channel up to
       the limit at the first decision after an all-on. Skip entry after the dwell,
       ``skip_fire`` from the error band, exit on consecutive fires or a
       transient event. The strict skip comparison, the shed to one phase not
       counting toward the skip dwell, and no SHED channel added in a join
       decision.
     - exact
   * - Join and decision timing
     - ``pm_join_prebias_*``, ``pm_join_latency_*``,
       ``pm_decision_timing_*``, ``pm_join_rate_zero_*``
     - Join ramp from the pre-bias duty for corner and random voltages and
       reciprocals, a sample used from its twelfth cycle, decision outputs
       two cycles after the tick, a join rate of 0 stepping by 1 to the end
       of the join
     - exact
   * - Random faults
     - ``pm_random_large``, ``pm_random_small``
     - Random faults, ready losses, limits and clears against the fault rules
     - exact
   * - Reference model
     - ``pm_ref_*``
     - All outputs, or the decisions without events and summaries, against
       the model on three seeds of each build, five runs with retire-mask
       draws, and two directed cases (exhausted spares with a host clear, an
       add during a join). A run fails if any of 23 listed behaviours is never
       reached.
     - exact
   * - Host retire mask
     - ``pm_retire_mask_*``, ``top_retire_mask_*``, ``top_verify_mask_*``
     - A mask written before the enable keeps the channel RETIRED, unbiased
       and its spares idle. A mask on an ACTIVE channel drops its bias within
       18 cycles of ``COMMIT`` with one RETIRE_MASK entry carrying the role,
       and the spare covers. A cleared bit keeps RETIRED until
       ``clear_retired``. An uncommitted mask changes nothing, and the
       read-back keeps bits above ``NUM_CH`` without effect. A masked spare,
       a SHED channel, the last ACTIVE channel and a spare during a swap. A
       mask with the last spare gone gives SPARE_EXHAUSTED. A mask written
       after a reset of a lone controller, also in the first cycle after a
       4 or 12 cycle reset with ``STATUS`` free of unknown bits.
       With ``JOIN.join_rate`` 0 and 12 mOhm phases, which put the common
       duty above the pre-bias duty, the spare woken by a mask must end its
       join (``top_fault_join_rate0*``).
     - 18 cycles, spare within 500 us, ±3 % during and ±1 % after
   * - Spare swap at the top
     - ``top_spare_swap``, ``top_spare_swap_half_load``,
       ``top_swap_share_*``
     - A stage loses ready at 24 to 48 A on each active channel of the large
       build and each of channels 0 to 2 of the small one. Bias off within
       8 cycles, the first spare switching, the rail band, and the shares of
       the switching phases over whole periods in the window ending 500 us
       after the fault.
     - spare within 500 us, ±3 %, shares within 10 % of their mean. Measured
       50.7 us (50.7 to 51.9 us over the share cases), 794.4 to 808.2 mV
       (786.0 to 811.6 mV), 1.8 % (1.1 to 6.3 %) (``make test``)
   * - Second fault during a swap
     - ``top_spare_swap_second_fault``, ``top_spare_swap_joining_fault``
     - At 24 A a second active channel, or the joining spare, loses ready.
       Its bias drops and the next spare covers.
     - 8 cycles, 500 us
   * - Phase fault in a load step
     - ``top_phase_fault_ready``, ``top_phase_fault_ot``,
       ``top_phase_fault_small``
     - A stage loses ready or overheats half-way through the 12 A to 36 A
       step. The channel is never biased again, and the rail recovers on the
       other phases.
     - bias off within 8 cycles (ready) or 960 cycles (temperature), ±1 %
       150 us later
   * - Ready timeout
     - ``top_ready_timeout``, ``top_ready_timeout_small``
     - A spare whose stage never raises ready is retired between
       ``ready_timeout_us`` - 1 and ``ready_timeout_us`` after its bias,
       with READY logged. The next spare covers, or SPARE_EXHAUSTED is logged
       in the small build.
     - ±3 % during, ±1 % after
   * - Light load
     - ``top_light_load``, ``top_light_load_aligned``
     - Shedding and skipping at 1 A, with staggered and with aligned current
       samples. One phase switching, Vout inside the power-good window.
     - one phase. Measured one phase switching (``make test``,
       ``top_light_load``)
   * - Step out of pulse skipping
     - ``top_skip_step_20a_4apus_d1`` to ``_d4``,
       ``top_skip_step_20a_24apus_d1`` to ``_d4``,
       ``top_skip_step_small_10a_4apus``, ``top_skip_step_small_10a_24apus``
     - Shedding and skipping on, 1 A. 100 us after ``STATUS.loop_mode``
       reads pulse skipping, the load steps to 20 A (10 A in the small
       build) at 4 or 24 A/us. The draws (``+seed``) move the ADC phase, the
       current-sample phase and the enable within the switching period.
     - no fault bit, ``pgood`` high, ±1 % (mean, minimum and maximum) over
       50 us from 100 us after the step
   * - Load sweep
     - ``top_load_sweep``, ``top_load_sweep_small``
     - 1 A to full load and back at 0.05 A/us. ``N`` steps through every
       value up and down with no chatter, adds and sheds at the configured
       currents, skip entry and exit between 1 A and 5 A, ``pgood`` high.
     - 2 A on each threshold, ±24 mV

Balance and detectors
~~~~~~~~~~~~~~~~~~~~~

The balance testbench (``dv/unit/balance``) holds a per-phase buck plant,
models of the averages, trims, limits and events, and a reference model of
the phase fault detectors that predicts their outputs of the next cycle. The
top-level detector tests make a phase fail in the plant or its sensor and
follow the whole chain at the ports: the decision, the retirement, the spare
and the fault log.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Averages
     - ``bal_average_large``, ``bal_average_small``,
       ``bal_average_exact_*``
     - Averages at ``avg_shift`` 0, 3 and 6 and across a step, a settled
       average equal to its input, temperatures following the latest
       sample. Bit for bit against the formula with 10 fraction bits.
     - within 1 LSB, exact
   * - Trims
     - ``bal_trim_open_*``, ``bal_trim_closed_large``,
       ``bal_trim_closed_small``, ``bal_trim_closed_reset_*``
     - Trim integrator against a double model, held during ramps, clamped
       at ``trim_max``, zero when disabled. In closed loop on the plant with
       ±24 LSB of mismatch, at ``trim_shift`` 13 and at the reset value.
     - spread within 10 % and halved
   * - Limits and full scale
     - ``bal_overcurrent_*``, ``bal_neg_current_*``,
       ``bal_full_scale_cut_*``, ``bal_full_scale_total_*``,
       ``bal_phase_limit_total_*``
     - Per-phase level flag and persistence count, ripple peaks that never
       fault, a sensor pinned at 511 retired with the stuck detector off.
       One NEG_CURRENT event per period. A full-scale sample cuts the channel
       and leaves the average and the total alone. An average over
       ``oc_phase_limit`` counts as the limit in the total unless every
       ACTIVE average is over it.
     - exact against the model
   * - Clock gate
     - ``bal_gate_large``, ``bal_gate_small``, ``bal_gate_shed_*``
     - One powered channel, or one ACTIVE and the rest SHED, at light load
     - gate enabled in at most 15 % of cycles
   * - Detectors in the unit
     - ``bal_detect_modes_*``, ``bal_detect_faults_*``,
       ``bal_detect_open_light_*``, ``bal_detect_pinned_*``,
       ``bal_detect_rail_*``, ``bal_detect_override_*``,
       ``bal_detect_takeover_*``, ``bal_detect_diode_frozen_*``,
       ``bal_detect_short_start_*``
     - Healthy phases through every mode of the detector table with no
       decision. A sensor frozen in diode emulation is not counted until
       the regular periods resume. Every fault kind on several channels and loads, with the
       exact cycle and value from the model. An open phase at the lightest
       load. Sensors pinned at either end. Rail faults that drive every phase
       into the limit and retire none. Counts held through an all-on and a
       blank. A shorted spare woken at a takeover. Shorted high sides placed
       at each of the 48 cycles before a channel's period start, at 8, 10
       and 14 A per phase.
     - exact, and the specification's bound for each kind
   * - Detectors at the top
     - ``top_detect_*_12a``, ``top_detect_*_48a``, ``top_detect_*_step``,
       ``top_detect_*_6a_small``, ``top_detect_*_24a_small``,
       ``top_detect_*_step_small``
     - Open phase, shorted high or low side, and sensor stuck at the share,
       at 0, at 400 or at full scale, at light and full load and in the
       12 A to 36 A step. Bias and drive low by the kind's bound (for a
       stuck sensor or an open phase the count, the periods that an
       override touches and two more) and never again, the spare
       switching, exactly one detector log entry with its code, channel,
       condition bits, value and timestamp, and no SPARE_EXHAUSTED.
     - spare within 500 us, ±3 %, shares within 10 %. Measured 32 to 1,962
       cycles from fault to retirement over 42 cases, two small-build cases
       failing (``make test``)
   * - Detectors with transient settings
     - ``top_step_*``
     - The step cases with ``TRANS.level_thr`` 4 and ``slope_thr`` 1
       written before the start, and with ``span_thr`` 2 as well
       (``*_span``)
     - as above
   * - Faults against the pins
     - ``top_fault_short_lead*_small``
     - A high side shorted a set number of cycles (12, 25 or 26) before
       the channel's period start, which is taken from its last turn-on
       less the dead time and one cycle, at 24 A with ``RAMP.ramp_div`` 10.
       The pulse of that period starts on top of the short. The same
       checks as the detector tests, and the current samples of the
       channel are printed until its release.
     - pulse + 75 cycles, plus the length of an all-on that holds the pins
       high, spare within 500 us, ±3 %, shares within 10 %
   * - Repeated faults on one rail
     - ``top_fault_short_lead15_repeat_small``
     - Thirty high-side shorts 15 cycles before the period start of a
       drawn ACTIVE channel at 24 A, with drawn phase resistances. Each
       retired channel is repaired and cleared back to SPARE with
       ``CMD.clear_retired`` 500 us after its fault, before the next one.
     - every spare ACTIVE within 500 us, ±3 % from the first fault to the
       end, shares within 10 % 500 us after each fault
   * - Phase faults, port sweep
     - ``top_sweep_fault_*``
     - Written from the specification alone: phase resistances drawn from 2
       to 4 mOhm, 350 us of regulation, then one fault on a random ACTIVE
       channel at full load, half-way through the load step, or as the
       step's all-on starts. Open phase, shorted low side, shorted high side,
       shorted high side 12 to 27 cycles before the channel's period start,
       and a frozen current sensor, in both builds.
     - spare ACTIVE within 500 us, 776 to 824 mV, shares within 10 %. The
       small-build misses are known issues
   * - Phase faults, port cases
     - ``top_case_fault_*``, ``top_case_short_repeat_*``
     - The port sweep's phase faults with 1 to 1.5 mV rms of noise on the
       ADC's input (``_noise``), and more draws without it. On one rail, 15
       high sides shorted 12 to 27 cycles before the period start of a random
       ACTIVE channel at full load, each judged as a single fault, after
       which the stage is mended and ``CMD.clear_retired`` returns the
       channel to SPARE before the next fault.
     - as the port sweep, for every fault. The failures are known issues
   * - Faults with drawn phase resistances
     - ``top_fault_*_r*``
     - Each phase's resistance drawn from 2 to 4 mOhm by ``+phase_mohm_seed``
       with a generator of the testbench's own. Open phase, pinned sensor
       and shorted low side at 24 A after 350 us of regulation, and a
       shorted low side in the 6 A to 18 A step (small build). A frozen
       sensor and a shorted high side in the 12 A to 36 A step, a shorted
       high side at the start of the step's all-on (``+place=allon``) and
       at 48 A (large build). ``top_fault_open_24a_noise_r*_small`` add
       1.5 mV rms of noise to the ADC's input (``+adc_noise_uv``) to an open
       phase at 24 A in the small build.
     - as the detector tests
   * - Count through an override
     - ``top_detect_stuck_override_24a``, ``top_detect_open_override_24a``,
       ``top_detect_stuck_override_small``
     - A load step a few periods into a stuck or open count starts an
       all-on. The retirement bound grows by the periods the override
       touches, at least one all-on cycle must be seen.
     - (count + touched periods + 2) periods, the pulse and 3 cycles
   * - Spares used up
     - ``top_detect_exhaust``, ``top_detect_exhaust_small``
     - Primaries fail one after the other until no spare is left. Each
       retired in its bound and logged, SPARE_EXHAUSTED after the last and
       not before, one phase fewer switching.
     - ±1 % over 50 us
   * - No false decision
     - ``top_detect_quiet_*``
     - Load step, pre-biased starts, light load, soft stop, shedding and
       adding, and a release with the transient path armed. No detector
       status bit, log entry or retirement.
     - none
   * - Per-phase persistence
     - ``top_oc_persist_pinned``, ``top_oc_persist_pinned_small``,
       ``top_oc_persist_pinned_48a``, ``top_oc_persist_pinned_24a_small``
     - With ``stuck_en`` clear a sensor pinned at 511 is retired by the
       overcurrent persistence alone, OC_PHASE logged with 0x01FF and no
       detector entry, then the swap checks of the detector tests
     - (``oc_persist`` + 1) periods + 3 cycles, 500 us, ±3 %, 10 %

Transient path
~~~~~~~~~~~~~~

The transient testbench (``dv/unit/transient``) feeds filtered samples and
compensator duties to ``tk_transient`` and checks the override, the preload
and the status against the transient part. The top-level cases are held to
the requirement's step figures, and the ``top_verify_trans_*`` tests run a
model of the arming and start rules beside the design. Every override start
of the design must match a start of the model, and the reverse.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Start rules
     - ``trans_drop``, ``trans_drop_zero_cross``, ``trans_rise``,
       ``trans_thresholds``, ``trans_span``, ``trans_sample_end``,
       ``trans_span_retired``, ``trans_follow``
     - All-on on a drop past the slope and level thresholds, ended by its
       time limit or by the first sample after its start.
       Blank on a rise. Each threshold one below, at and above, only the
       crossing sample starting, and the four-sample span, waived after an
       ACTIVE channel is retired with the error above the band's centre.
       A follow-up all-on in the rearm window at the level above the last
       start, its turn and span tests, the end of its window, and its
       handback from the first all-on, with and without a lost phase.
     - exact
   * - Arming
     - ``trans_rearm``, ``trans_seed``, ``trans_inactive``, ``trans_skip``,
       ``trans_skip_allon``, ``trans_pgood``, ``trans_join``
     - The rearm window of in-band samples, seed samples never tested, and
       disarming outside REGULATE, without ``pgood``, while a spare joins,
       while the reference moves and during a handover. In pulse skipping
       the levels from ``skip_band``, no start from the skip ripple or a
       rise, an all-on shown once ``skip_mode`` falls, and the window after
       a skip exit
     - exact
   * - Handback
     - ``trans_mean``, ``trans_load_shift``, ``trans_clamp``, ``trans_lost``
     - Preload from the mean of the last eight duties within its bounds of
       the eight before, every load shift with rising and falling load,
       clamping, and the handback after a drop of the phase count
     - exact
   * - Load step at the top
     - ``top_transient``, ``top_transient_small``
     - ``level_thr`` 4 and ``slope_thr`` 1. The 12 A to 36 A step starts an
       all-on and the release a blank, each handback preload equals
       clamp(D0 + floor((I1 - I0) / 2^7), 0, 4095).
     - exact handback, 35 mV and 25 us in the large build
   * - Other steps and releases
     - ``top_transient_6_to_30``, ``top_transient_24_to_48``,
       ``top_transient_12_to_36_2us``, ``top_transient_release_*``,
       ``top_transient_small_*``
     - Steps and releases other than the requirement's step, with the
       handback formula, no override at constant load, and ±1 % afterwards
     - 35 mV, ±1 % within 25 us
   * - Arming at the top
     - ``top_verify_trans_*``
     - Reset ``TRANS`` and ``TRANS_TIME``, the requirement's step and a
       release from 48 A, and steps during the soft start, a margin slew, a
       join and pulse skipping, a slow load ramp and a double step, each
       judged by the start-rule model
     - model, 35 mV and 25 us on the step

Sequencer
~~~~~~~~~

The sequencer testbench (``dv/unit/seq``) drives ``tk_seq`` with a
behavioural output, a window ADC and a loop sample stream, and checks each
cycle against a scoreboard of the state table, the pre-bias average, the
preload duty, the ramp, diode emulation, power-good, ``ref_step`` and the
feed-forward steps. The cases are tabled in the sequencer part of the
specification (doc/interface/seq.rst).

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Starts
     - ``seq_start_0v``, ``seq_prebias_400``, ``seq_prebias_860``,
       ``seq_prebias_round``, ``seq_prebias_refresh``, ``seq_reseed``,
       ``seq_prebias_timeout``, ``seq_prebias_inflight``
     - Up-ramp in diode emulation from 0 V, pre-biased starts below and
       above target, the average's rounding and refresh, two ``ref_step``
       pulses per start, the start time-out, a valid sample that is not the
       seed arriving in the pre-bias step's cycle
     - exact against the scoreboard
   * - Tracking and margining
     - ``seq_tracking``, ``seq_tracking_step``, ``seq_tracking_sink``,
       ``seq_margin``
     - Tracking ignored when off, holding and releasing the ramp, falling
       steps, sinking an overshoot. Margin slews and every 10-bit target with
       margin up and down against the exact rounding.
     - exact
   * - Power-good, stop, hiccup
     - ``seq_pgood``, ``seq_soft_stop``, ``seq_hiccup_latch``,
       ``seq_pin_low_time``
     - Power-good delay and 24 excursions against the timebase, soft stop to
       OFF, hiccup delay, latch-off, ``clear_latch``, the enable pin and its
       low time of eight cycles
     - exact
   * - Random actions
     - ``seq_random_1``, ``seq_random_2``, ``seq_random_3``
     - 400 random actions under the scoreboard and a model of the state table
     - exact
   * - Cold start at the top
     - ``top_startup_large``, ``top_startup_small``,
       ``top_startup_small_bank1``, ``top_startup_reset_ramp``
     - Start and then 2, 4 and 8 A per phase. Start peak, regulation,
       switching count, interleave, idle spares, no fault bit, no transient
       event. At 4 A per phase the compensator gate high in 10 of 16 cycles
       plus at most 2 a period, the scrub gate in one of eight.
     - ±1 %, peak 1 % above target, offsets within 1/16 count
   * - Start under load
     - ``seq_start_under_load``, ``seq_start_lag``, ``seq_backoff_lead``,
       ``seq_start_stall``, ``top_first_pulse_short``,
       ``top_startup_load_48a``, ``top_startup_load_36a_n4``,
       ``top_startup_load_48a_n4``, ``top_startup_small_bank1_8mv``,
       ``top_startup_small_bank1_5mv``
     - A start from 0 V into 36 or 48 A at 8 mV/us on six or four phases,
       and light starts at 5 and 8 mV/us on the small build's bank 1. The
       ramp backs off on the sum of the latest phase samples and is paced by
       the output from its first cycle (sequencer part, Ramp under load).
       Pacing and back-off give up after 256 ramp steps' time without a step,
       so a start into a short still ends in undervoltage.
       ``top_startup_load_48a_n4`` is a known issue.
     - no OC_TOTAL, UV or hiccup, start peak 1 % above target
   * - Start under load, timing draws
     - ``top_start_48a_knee_d1`` to ``_d8``
     - The six-phase start into 48 A with the load drawn in full from
       50 mV up (a resistor below), at ``ramp_div`` 10 and the other
       registers at reset, at eight draws of the ADC phase, the
       current-sample phase and the enable within the switching period
     - power-good within 1.5 ms, no fault bit, start peak 1 % above target
   * - Light starts of the small build
     - ``top_start_small_p255``, ``_p255_d2``, ``top_start_small_p192``,
       ``_p192_d2``, ``top_start_small_margin_down_701``
     - Bank 1 at ``ramp_div`` 10 into 2 A, at period 255 (``vin_recip``
       53477) and 192, and a start to a margined target of 701 mV (738 mV
       with margin down) at ``ramp_div`` 14 into 7.5 A with UV at 631 mV
     - power-good within 2 ms, no fault bit, start peak 1 % above target,
       ±1 % over 50 us from 50 us after power-good
   * - Enable pin glitch
     - ``top_pin_glitch_rail_en``, ``top_pin_glitch_rail_en_small``
     - ``CTRL.en_pin_sel`` 1 and ``rail_en`` high in regulation at 2 A per
       phase, then ``rail_en`` low for one rising edge. Over the next 100 us
       ``pgood`` stays high, the reference stays at the target and the
       sequencer in REGULATE.
     - 0 cycles, no fault bit, ±1 %
   * - Pre-biased start with ``settle_samples`` 0
     - ``top_settle_zero_prebias_790``, ``_800``, ``_809``
     - ``LOOP.settle_samples`` 0, the other registers at reset, pre-bias of
       790, 800 and 809 mV at 0.1 A
     - power-good within 2 ms, no fault bit, start peak 1 % above target
       (below it) or 2 mV above the pre-bias (at or above it)
   * - Pre-biased start near the target
     - ``top_prebias_near_*``, ``seq_prebias_near``
     - ``RAMP.ramp_div`` 10 at 0.1 A per channel, pre-bias of 740 to 809 mV
       in the large build and 770 to 809 mV in the small one, with
       ``settle_samples`` 3 (reset), 1 and 0 (``_settle0``, ``_settle1``).
       The unit test checks the CCM decision at 24 mV below the goal, the
       two preloads without the dead time, and the hold of the loop and the
       ramp through the first period.
     - as above. ``_740``, ``_770`` and ``_770_small`` are known issues
   * - Light start at the reset ramp rate
     - ``top_light_start_div100``, ``_div100_small``, ``_div100_400``,
       ``_div100_400_small``, ``top_prebias_near_700_div100``, ``_small``
     - ``ramp_div`` 100 at 0.1 A from 0, 400 and 700 mV. In the large
       build the drawn starts trip UV if CCM starts on the x0 that diode
       emulation leaves (sequencer part, End of diode emulation).
     - power-good within 2 ms, no fault bit, start peak 1 % above target
   * - Start and hiccup restarts on one phase
     - ``top_one_phase_start_783``, ``_790``, ``_779_small``,
       ``_785_small``, ``top_one_phase_start_0v``, ``_0v_small``,
       ``top_one_phase_restarts``, ``_small``
     - ``PHASE.active_count`` 1 and ``spare_count`` 0. The starts from a
       pre-bias run at ``ramp_div`` 10 with 0.8 A (large build) or 0.4 A
       (small build), and the starts from 0 V at ``ramp_div`` 40 with 1 A.
       The restarts run at ``ramp_div`` 40 and 1 A, with ``retry_limit`` 15 and
       six overtemperature hiccups at hiccup delays drawn from 20 to 79 us,
       the stage kept biased and back at 40 once HICCUP is entered. The peak
       of each restart is taken from the end of HICCUP until power-good.
     - as above. ``top_one_phase_start_0v`` and the second restart of
       ``top_one_phase_restarts`` run in diode emulation and are known
       issues
   * - Pre-biased start near the target, port sweep
     - ``top_sweep_prebias_*``
     - Written from the specification alone: pre-bias of 790 to 809 mV in
       both builds with the reset configuration and ``ramp_div`` 10, the
       peak taken from the commit of ``sw_en`` until power-good
     - as above
   * - Pre-biased starts and restarts, port cases
     - ``top_case_prebias_de_*``, ``top_case_prebias_one_*``,
       ``top_case_hiccup_*``
     - Written from the specification alone, in both builds. Diode-emulation
       starts from a pre-bias drawn in 680 to 775 mV with the stages
       unbiased, and starts on one phase (``active_count`` 1, no spare) from
       776 to 799 mV, both at ``ramp_div`` 10 and 0.1 A per channel. One
       phase at 1 A, ``ramp_div`` 40 and ``retry_limit`` 15, restarted six
       times (14 in ``_neg_``) by an overtemperature of its stage while
       regulating, with ``hiccup_delay_us`` drawn in 20 to 79 or fixed at
       50. Each restart is taken from the first STATUS read outside HICCUP
       until power-good. The ``_neg_`` tests fix the ADC sample phase at 3
       to 6.
     - start peak 1 % above target, no phase current below
       ``-neg_limit`` and no NEG_CURRENT in a restart. The failures are
       known issues
   * - Pre-biased start
     - ``top_prebias_low``, ``top_prebias_high``, ``top_prebias_high_heavy``,
       ``top_prebias_above``, ``top_prebias_above_heavy``,
       ``top_prebias_above_small``
     - Starts into 0.4 V or 0.86 V at 0.1 A or 20 A. The output is never
       pulled down more than 10 mV below a pre-bias under target, never lifted
       more than 2 mV above one over target, and no phase current passes the
       negative limit by more than one sample interval of slew.
     - 10 mV, 2 mV, ``OCP.neg_limit``
   * - Margining at the top
     - ``top_margin``, ``top_margin_small``
     - ``CTRL.margin`` up, down and back at 2 A per phase. The reference
       moves 1 mV at a time, never early, and stops at the margined target.
     - exactly 840, 760 and 800 mV. Measured exactly 840 and 760 mV
       (``make test``, ``top_margin``)
   * - Tracking at the top
     - ``top_tracking``, ``top_tracking_small``
     - Hold at 400 mV in RAMP, rise to 700 mV, release, a falling step with
       the loop reseeded within 4 cycles and no transient event
     - exact reference, ±1 %
   * - Tracking rise, timing draws
     - ``top_tracking_small_div10_d1`` to ``_d4``,
       ``top_tracking_small_div40_d1`` to ``_d4``
     - Small build at 3 A with ``trk_code`` at 400 mV from before the
       enable. Once Vout has stayed within 1 % of 400 mV for 20 us,
       ``trk_code`` rises by 1 mV every 2 ``ramp_div`` cycles (``ramp_div``
       10 and 40) to 700 mV and holds.
     - ±1 % of 700 mV (mean, minimum and maximum) over 50 us from 20 us
       after the last step
   * - Tracking falls in RAMP
     - ``top_tracking_falls_*``, ``top_tracking_fall50_small``,
       ``top_tracking_fall150*``, ``top_tracking_fall300*``,
       ``top_sweep_track_falls_*``
     - 3 A with ``trk_code`` at 400 mV from before the enable. Once Vout has
       held 400 mV for 70 us, six falls of 2 to 21 mV 5 us apart drawn by
       the seed, or one fall of 50, 150 or 300 mV, then 5 us later the rise
       of 1 mV every 20 cycles to 700 mV. The sweep is written from the
       specification alone.
     - ±1 % of 700 mV over 20 to 70 us after the input stops, no fault bit.
       The NEG_CURRENT events are known issues
   * - Soft stop at the top
     - ``top_soft_stop``, ``top_soft_stop_small``
     - ``pgood`` falls, the reference steps down to 0, OFF, no stage biased
       for 50 us, the negative limit held, NEG_CURRENT logged
     - ``pgood`` within 20 cycles, 800 ``ramp_div`` ± ``ramp_div`` cycles
   * - Restart after a hiccup
     - ``top_restart_zero``, ``top_restart_prebias``
     - A UV hiccup with the restart from 0 V or about 0.5 V. Power-good with
       no fault bit, no transient event and no second hiccup, phase currents
       inside both limits, pre-bias not pulled down by more than 10 mV.
     - ±1 %

Protection and fault log
~~~~~~~~~~~~~~~~~~~~~~~~

The protection testbench (``dv/unit/protect``) runs ``tk_protect`` with a
sequencer model that follows its hiccup and latch pulses, and compares the
event path entry by entry with a model written from the protection part. The
log storage has its own testbench (``tb_tk_protect_log``) with a cycle model
of the port rules. The cases are tabled in the protection part of the
specification (doc/interface/protect.rst).

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Fault detection
     - ``protect_ov``, ``protect_ov_start_fail``, ``protect_ov_discharge``,
       ``protect_start_timeout``, ``protect_uv``, ``protect_oc_total``,
       ``protect_ot``, ``protect_small_ot``
     - OV hold ended below target or by its time limit, OV at a start with
       nothing switching, the discharge of a parked output, start time-outs,
       UV masked while ramping and detected on the 8th sample, total current
       on the 4th sample above the limit, overtemperature after 8 ticks and a
       hiccup at the last phase
     - exact
   * - Retries and latch
     - ``protect_retry_latch``, ``protect_retry_clear``
     - Three hiccups, a latch on the fourth request, host clear, retry count
       kept after 0.9 ms of power-good and cleared after 1 ms
     - exact
   * - Event path
     - ``protect_events_all``, ``protect_small_events_all``,
       ``protect_events_lost``, ``protect_small_events_lost``,
       ``protect_events_random_*``, ``protect_small_events_random``,
       ``protect_sticky_irq``
     - Events from every source drained in order one a cycle, lost counts
       per source saturating at 7, 8,000 random cycles entry by entry against
       the model, sticky bits and the interrupt rule
     - exact
   * - Log storage
     - ``protect_log``, ``protect_small_log``, ``protect_log_wrap*``,
       ``protect_log_read_wait*``, ``protect_log_read_stream``,
       ``protect_small_log_read_stream``, ``protect_log_random_*``,
       ``lib_timebase``
     - Entries read back with their timestamps, wrap-around with overflow
       counts, read answer latency behind writes, host reads during a stream
       that writes every cycle, 20,000 random cycles against the port model,
       and the timebase tick and timestamp
     - exact against the port model, stream reads answered within 3 cycles
   * - Overvoltage at the top
     - ``top_ov_ccm``, ``top_ov_ccm_hold_timeout``, ``top_ov_ccm_small``,
       ``top_ov_skip``, ``top_ov_prebias``, ``top_ov_discharge_885``,
       ``top_ov_discharge_950``
     - A negative load pushes the output over ``OVUV.ov_mv`` in CCM and in
       pulse skipping, or the rail starts into 885 or 950 mV. No high-side
       turn-on in the hold, phase currents above the negative limit less one
       sample interval of slew, OV and HICCUP logged with one retry, and the
       rail back.
     - ``ov_hold_us`` plus the poll interval, ``OCP.neg_limit``, ±1 %
   * - Overcurrent at the top
     - ``top_oc_total``, ``top_oc_total_small``, ``top_oc_phase``,
       ``top_oc_fast``, ``top_neg_limit``
     - Total limit exceeded by a load step, a shorted high-side FET, a
       low-resistance phase held by the fast limit, and a negative load
       against ``neg_limit``. Shutdown or retirement in its bound, the right
       entries logged, and the rail back.
     - count * 16 + 4 cycles, 2 periods + 20 cycles, limit + 19 cycles of
       slew, ±1 %
   * - Undervoltage and latch at the top
     - ``top_uv_short``, ``top_uv_short_small``, ``top_hiccup_latch``
     - An output short or a forced OV reading at every start. Three hiccups
       of 200 to 201 us counting retries 1 to 3, latch on the fourth with
       ``irq``, nothing driven for 400 us, regulation after the host clear.
     - ±1 % after the clear
   * - Overtemperature of the last phase
     - ``top_ot_last_phase``, ``top_ot_last_phase_small``
     - One phase overheats, protection answers with a hiccup, the channel
       is kept and the rail restarts
     - (``ot_count`` + 1) us + 84 cycles
   * - Fault log at the top
     - ``top_log_telem``, ``top_log_telem_small``
     - An overtemperature and a lost ready read back oldest first with
       timestamps in order. A single error in a stored entry repaired within
       one scrub pass, a double error flagged and logged as STORE_DED.
     - timestamps in order

Telemetry and clock gating
~~~~~~~~~~~~~~~~~~~~~~~~~~

The telemetry testbench (``dv/unit/telemetry``) compares each read with a
model of the telemetry part and checks the gate enable cycle by cycle. The
cases are tabled in doc/interface/telemetry.rst.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Averages, extremes, sums
     - ``telem_average``, ``telem_average_small``, ``telem_extremes``,
       ``telem_extremes_small``, ``telem_limits``
     - 600 samples with random reads and ``avg_shift`` changed on the fly,
       extremes and the 64-bit energy against the testbench's sums, a clear
       with a sample in its cycle, full-scale and negative inputs
     - exact
   * - Gated sampling
     - ``telem_gate``, ``telem_gate_small``, ``lib_clk_gate``
     - One gated cycle per sample over 2,000 samples. The clock-gate model
       gives whole pulses only, with the enable moving in both phases.
     - exact
   * - Against the plant
     - ``top_log_telem``, ``top_log_telem_small``, ``top_telem_phases``,
       ``top_telem_phases_small``
     - A 200 us window with a load step against the plant's own
       measurement, and the sample count. With every channel ACTIVE and no
       spare, the ``PHASE`` word of every channel.
     - charge and energy 3 %, 3 samples, ``VOUT_AVG`` 5 mV, extremes 4 mV,
       ``IOUT_AVG`` 5 % + 0.5 A, per phase 10 % + 0.5 A, 1.5 degC
   * - Gate enables at 1 A
     - ``top_light_load``, ``top_light_load_aligned``
     - Share of cycles with each gated group's enable high
     - at most 15 %. Measured compensator 0 %, balance 8.3 %, scrub 12.5 %,
       telemetry 6.25 % (``make test``, ``top_light_load``)

Cross-strap redundancy
~~~~~~~~~~~~~~~~~~~~~~

The link testbench (``dv/unit/xs_link``) runs a transmitter and a receiver
on their own clocks through a channel with flips, glitches and forced levels.
The mirror testbench (``dv/unit/xs_mirror``) runs an owner's and a standby's
mirror with a lossy link and a model of the adoption and retirement rules.
The core testbench (``dv/unit/xs_core``) cross-connects two ``tk_redund``
units on their own clocks. The two-controller tests then run the whole
protocol on the shared rail.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Link layer
     - ``xs_link_crc``, ``xs_link_phy*``, ``xs_link_clean*``,
       ``xs_link_errors*``, ``xs_link_messy*``, ``xs_link_gap``
     - CRC bytes, and the byte layer with glitches on the idle line. 500 to
       1,000 clean frames at clock offsets up to ±2 %. Random frames with
       flipped bits, drops, cuts, stuck lines, glitches and bad headers, and
       flipped framing bits, with the receiver's counts compared with the
       model at checkpoints. Idle gaps inside a frame.
     - every frame delivered or counted as the model says
   * - State mirror
     - ``xs_mirror_clean``, ``xs_mirror_link``, ``xs_mirror_roles``,
       ``xs_mirror_keep``, ``xs_mirror_age``, ``xs_mirror_random_*``,
       ``xs_mirror_retire_*``
     - Snapshots and parts on a clean and a lossy link, a standby ignoring
       frames while it sends, the kept fields at the release, ageing out,
       and frequent retirements with the sticky mask and discarded sets
       against the model cycle by cycle
     - exact against the model
   * - Ownership
     - ``xs_core_powerup_*``, ``xs_core_claim_race_sweep``,
       ``xs_core_owner_death``, ``xs_core_holdoff``, ``xs_core_link_cut``,
       ``xs_core_crc_zero``
     - Claim timing after the listen time, a race at every offset of the two
       resets, takeover after a death and the holdoff, no claim on a cut link
       with the owner alive
     - exact cycle
   * - Planned handover in the unit
     - ``xs_core_handover*``, ``xs_core_offer_lost``,
       ``xs_core_release_without_accept``, ``xs_core_accept_late``,
       ``xs_core_release_needs_armed_status``,
       ``xs_core_armed_image_invalid``, ``xs_core_period_change_*``,
       ``xs_core_cancel_*``, ``xs_core_handover_rule_refused``,
       ``xs_core_stale_ack_wrap``, ``xs_core_armed_line_glitch``,
       ``xs_core_reclaim``, ``xs_core_drop_limit_*``,
       ``xs_core_standby_*``, ``xs_core_owner_commit_stop``
     - Handover at ±500 and 1,000 ppm, every fall-back (lost OFFER or
       ACCEPT, late ACCEPT, reset or invalid image at the standby, period
       change, state change at or after the release, refusal), a channel high
       up to cycle L - 1 of the drop limit (drop) and at L (cancel), commits
       on either side, and the reclaim L + 77 cycles after the drop
     - exact cycle
   * - Retirements on the link
     - ``xs_core_retire*``
     - A retirement reaches the standby's mask and roles within the bounds
       of the redundancy part, with frames lost, resets and deaths on either
       side, two retirements a set apart, and a handover followed by a death
     - 26.4 us, 40.6 us with one frame lost
   * - Unit state at a takeover
     - ``bal_xs_trim_*``, ``pm_xs_*``, ``seq_xs_*``, ``protect_xs_retry``,
       ``dpwm_xs``, ``dpwm_xs_small``, ``vloop_xs_mirror``,
       ``vloop_xs_mark``
     - Each unit's exported state, and what it loads at a planned and an
       unplanned takeover, with and without a valid image: trims, roles and
       the sticky retired mask, a phase fault in the takeover cycle itself
       (``pm_xs_fault_*``), the sequencer's resume or restart, the retry
       count, the master count, the loop states and x0 marks
     - exact
   * - Planned handover
     - ``top_xs_handover_1a``, ``top_xs_handover_12a``,
       ``top_xs_handover_36a``, ``top_xs_handover_48a``,
       ``top_xs_handover_small``
     - ``CMD.handover`` to the owner. Image, OFFER and ACCEPT contents, the
       drop within a period after the release instant, lost pulses per
       channel, the new owner's first duty word against the old owner's
       last, results 1 and 2 and no arbitration pulse.
     - ±1 %, at most one pulse lost, no extra pulse, duty step 24 LSB.
       Measured within band
       and no pulse lost at 12 to 48 A and in the small build, duty step 0 to
       1 LSB there and 35 to 39 LSB at 1 A and in two other cases
       (``make test``)
   * - Handover at the timing limits
     - ``top_xs_handover_dead15_48a``, ``top_xs_handover_period_long``,
       ``top_xs_handover_period_short``,
       ``top_xs_handover_clamp``, ``top_xs_handover_step_release``,
       ``top_xs_handover_min_off_standby``,
       ``top_xs_handover_fault_in_stop``, ``top_xs_drop_limit_*``,
       ``top_xs_verify_drop_*``
     - Dead time 15, periods 255 and 96, the duty clamp, a load step at the
       release, ``min_off`` changed on the standby, a fault in the stop. The
       last two cancel, and the owner keeps the drive with result 5 and misses
       no pulse from 20 us before to 40 us after the release instant. A
       drop must fall in cycles 20 to L + 1 after the release instant, L
       being the drop limit of the owner's fields. The ``top_xs_verify_drop_*``
       tests also require no pin high in the drop's cycle and an OWNER entry
       3, or for a cancel a pin high in every cycle of the window and an
       OWNER entry 4. The duty step is printed only. A first pulse of the
       new owner within half a period of the old owner's last counts as an
       extra pulse.
     - drop window ±2 cycles, gap at most 10 cycles, at most one pulse lost,
       no extra pulse, ±1 % (35 mV and 25 us for the step)
   * - Handover in other states
     - ``top_xs_handover_after_swap``, ``top_xs_handover_n8_drift``,
       ``top_xs_handover_load_step``, ``top_xs_handover_skip``,
       ``top_xs_handover_pgood``, ``top_xs_handover_load_step_after_offer``
     - After a spare swap, with eight phases at 1,000 ppm, with a load step
       140 us after the command or 20 us after the OFFER (loop words of both
       controllers compared before the release), in pulse skipping, and the
       ``pgood`` hand-off
     - ±1 % (±3 % in skipping), 24 LSB, ``pgood`` gap under 100 us
   * - Handover refused or cancelled
     - ``top_xs_handover_refused_*``, ``top_xs_lost_offer``,
       ``top_xs_lost_accept``, ``top_xs_late_accept``,
       ``top_xs_handover_standby_reset``,
       ``top_xs_handover_period_change``,
       ``top_xs_handover_fault_at_release``,
       ``top_xs_retire_before_release``, ``top_xs_verify_mask_differs``,
       ``top_xs_armed_silent``
     - No twin, a configuration mismatch, a lost or late token, no ARMED
       STATUS from the standby after its ACCEPT, a reset standby, a period
       change, a fault at or before the release and different retire masks. The owner keeps the drive with result 3, 4
       or 5 and the standby never claims.
     - ±1 % (±3 % with a fault)
   * - Unplanned takeover
     - ``top_xs_death_*``, ``top_xs_takeover_*``, ``xs_image_age``,
       ``top_xs_verify_reclaim_dead_standby``,
       ``top_xs_verify_mask_takeover``, ``top_xs_trim_mirror``,
       ``top_xs_trim_mirror_small``
     - The owner loses power at 1 to 48 A, armed, with bias lost, during a
       swap, with a stopped rail or a latched image, or with an image near
       its age limit after corrupted MIRROR frames. With every phase
       switching, the trims of each adopted image and the new owner's first
       trims against the owner's.
       Claim time, ``pgood`` timing, roles and result 6, the retired and
       masked channels never driven, and the old owner's reclaim when the
       armed standby dies.
     - claim 6 to 19.2 us after the death, ``pgood`` within 1.5 ms, ±1 %
       at the end. Measured claim 14.7 to 14.8 us (9.8 us in the small
       build), dip 8.9 mV (1 A), 109.4 mV (12 A) and 406.0 mV (48 A), back
       within ±1 % in 38, 52 and 160 us (``make test``, ``top_xs_death_*``)
   * - Arbitration and power-up
     - ``top_xs_race_*``, ``top_xs_cold_twin_hiccup``,
       ``top_xs_cfg_power_up*``
     - Both leave reset on the same edge, three edges apart, four edges
       apart with a late sample of ID 0's claim (ID 0 must win), or powered
       at once on clocks 300 ppm apart. Exactly one ``drive_oe`` ever rises,
       and ``XS`` reads its reset value. A twin powered in a hiccup stays
       standby. Equal configurations raise no ``cfg_mismatch``.
     - one winner
   * - Race over a delayed line
     - ``top_xs_line_race_*``
     - The twins leave reset 0 to 11 edges apart (ID 1 first, or ID 0
       first in ``*_id0_*``) with the line delayed by ``+line_delay_ns``
       one way, on clocks in phase or 6.25 ns apart, at 68.75 ns, 75 ns
       and the 100 ns bound. Both ``drive_oe`` are
       sampled every plant cycle.
     - never both, an owner within the listen time plus one holdoff and
       1 us (37 us)
   * - Link around a planned handover
     - ``top_xs_offer_link``
     - Handover from controller 0 to 1 and back at 12 A with no frame
       lost. ``XS_STATUS.peer_alive`` polled every 2 us while the standby
       waits, and ``FAULT_STATUS`` of both after each handover.
     - no XS_LINK, ``peer_alive`` high whenever a valid frame arrived
       within the last 14 us
   * - Link faults at the top
     - ``top_xs_link_ber``, ``top_xs_link_ber_small``,
       ``top_xs_link_cut``, ``top_xs_link_stuck``, ``top_xs_link_model*``
     - 1,000 flips per million bit times, cut frames and a stuck line.
       ``XS_COUNTS`` and ``XS_ERRORS`` against the receiver model, nobody
       claims. The link and receiver models themselves checked on known
       frames.
     - exact counts, ±1 %
   * - Retirements carried to the twin
     - ``top_xs_retire_twin_*``
     - Short, open or stuck phase at 12 or 48 A, the owner lost 2, 10 or
       50 us after the retirement, one RETIRE frame lost (``*_lost``) or a
       standby without an image (``*_fresh``), in both builds. The failed
       channel never driven after the bound, or retired again: a short
       within 43 cycles of its first pulse, a stuck or open phase within the
       re-detection bound of the redundancy part (Reset), counted from the
       latest event that starts its count. The spare switching and RETIRED
       on the new owner.
     - 26.4 us (40.6 us lost), 43 cycles (short), 1,336 cycles (stuck) or
       2,104 cycles (open) after the count's start, 500 us, ±3 %, ±1 %
   * - Lone controller restart
     - ``top_xs_lone_reset_*``
     - A lone owner with a retired phase is reset. With ``RETIRE`` written
       the channel is never biased, without it the phase is retired again.
       A 4 or 12 cycle reset with the mask written in the first cycle after
       it.
     - 58 cycles (short), 1,336 cycles (stuck) or 2,104 cycles (open)
       after the count's start
   * - Random event sequences
     - ``top_xs_random_*``
     - 4 to 10 events drawn from the seed (load, handover, power, reset,
       bit errors, dropped frames, stuck link, phase fault), or a fixed lone
       restart (``top_xs_random_lone_restart_*``). Every invariant is checked
       throughout, and the rail is judged where the specification gives a
       figure.
     - as the single-event tests

Resets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Reset at the top
     - ``top_reset_ramp``, ``top_reset_regulate``, ``top_reset_apb``
     - Reset part-way into a cycle during the ramp, in regulation at 24 A
       and in the access phase of a write. A read in the first cycle after
       it completes, the rail stays off for 50 us, every register reads its
       reset value, and a restart regulates.
     - ±1 %
   * - Reset in mid-traffic
     - ``top_reset_apb_burst``, ``top_reset_apb_burst_held``,
       ``top_reset_log_read``, ``top_reset_swap``, ``top_reset_swap_small``
     - Reset during a burst of writes and reads, a log read and a spare
       swap. No ``pready`` in reset, the read after it set up in its first
       cycle or held across it, the log empty.
     - ±1 % after the restart
   * - Random start state
     - ``top_startup_random_init``
     - The cold start from a random two-state initial state
     - ±1 %
   * - Reset in the units
     - ``cfg_reset_mid``, ``cfg_reset_mid_small``, ``bal_reset_*``,
       ``pm_reset_*``, ``dpwm_reset``, ``trans_reset``, ``telem_reset*``,
       ``protect_log_reset*``, ``xs_link_reset*``, ``lib_sync``
     - A reset in mid-traffic clears all outputs at once and the first
       access or sample after it is taken. A held APB write lands after the
       reset. The reset synchronizer asserts at once and releases after two
       edges (also ``lib_rst_sync``).
     - exact
   * - Reset of one of two controllers
     - ``top_xs_reset_owner``, ``top_xs_reset_standby``,
       ``top_xs_reset_claim_*``, ``xs_core_reset_*``
     - A reset of the owner, the standby, and a claimer in its drain or as
       it claims after the release. The read after it, LISTEN 3 us later,
       the takeover or the old owner's reclaim within its bound.
     - ±1 %

Upsets
~~~~~~

At the top level an upset is injected by the upset helper, and where the
test builds the lockstep reference (``TK_LOCKSTEP``) the upset controller's
outputs must equal the reference's in each cycle. Such a test also
reads the whole fault log through the port, so an entry that an upset drops,
adds or changes shows as a difference. The top-level upset tests check the
rail band and the pulse bounds, and the unit's ``TMR_STATUS`` nibble or
``STORE_STATUS.corrected`` where the test names them. In the unit
testbenches most upset tests compare all outputs with an undisturbed run of
the same stimulus.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Voted register and synchronizer
     - ``lib_tmr_reg``, ``lib_sync``, ``lib_timebase``
     - Random loads and single-copy upsets with the enable low and high,
       each gone one cycle later, two-cycle latency of the voted
       synchronizers, prescaler upsets that move no tick
     - 1 cycle
   * - Voted registers in the units
     - ``cfg_tmr``, ``bal_upset_*``, ``bal_detect_upset_*``,
       ``pm_upset_*``, ``seq_upset``, ``protect_upset``,
       ``protect_small_upset``, ``protect_upset_events``,
       ``protect_small_upset_events``, ``trans_upset``,
       ``dpwm_upset_counter``, ``dpwm_upset_mixer*``, ``xs_core_upsets``,
       ``xs_link_upset``, ``xs_link_frame_upset``, ``xs_mirror_upset``,
       ``scrub_walk``, ``scrub_walk_small``
     - One copy of every voted register of the unit upset at chosen points
       (counts, timers, strobes, pending events, frame bytes between store
       and strobe). The outputs, logged entries, lost counts and delivered
       frames equal the undisturbed run or the model, and every upset is
       flagged.
     - no output change
   * - Unvoted state in the units
     - ``dpwm_upset_table``, ``dpwm_upset_place*``, ``xs_mirror_parity``,
       ``bal_detect_upset_*``
     - Offset table entries, offset accumulators and walk state repaired by
       the table rewrite with the pin bounds kept. A snapshot upset is
       reported and its set skipped, a set with a bad staged byte is replaced
       by a later set, and a bad adopted image clears ``set_valid`` until the
       next adoption. Plain detector registers on a healthy rail.
     - table entry repaired within 2,027 cycles (``dpwm_upset_table``),
       after a placement upset within one 4,096-cycle pass
   * - Voted registers in regulation
     - ``top_upset_voted``, ``top_upset_voted_seq_protect``,
       ``top_upset_voted_dpwm_balance``, ``top_upset_voted_vloop_cfg``,
       ``top_upset_voted_transient_scrub``, ``top_upset_voted_events``,
       ``top_upset_voted_dpwm_pipe``, ``top_upset_voted_dpwm_mixer``,
       ``top_upset_voted_dpwm_mixer_small``, ``top_upset_voted_pins``,
       ``top_upset_voted_transient``
     - One copy of every voted register that the specification lists, at
       24 A: the phase manager's, the sequencer's, protection's, the DPWM's
       channel, pipeline, mixer and pin registers, balance's, the voltage
       loop's, configuration's, the transient path's, the scrub engine's and
       the event registers. All but ``top_upset_voted_transient`` run with
       the lockstep reference. The scrub engine has no ``TMR_STATUS``
       nibble, so its upsets are checked for repair and outputs only.
     - repaired in 1 cycle (8 behind the scrub engine's clock gate, within
       the 4-cycle watch in ``top_upset_voted_transient``), no output change.
       Measured 1 cycle (``make test``, ``top_upset_*``)
   * - Voted registers in a swap or hiccup
     - ``top_upset_voted_swap``, ``top_upset_voted_swap_lockstep``,
       ``top_upset_voted_swap_small``, ``top_upset_voted_hiccup``,
       ``top_upset_voted_event_path_swap``,
       ``top_upset_voted_event_path_hiccup``
     - The waking spare's ready timer and role, the demand, ``N``, the
       flags, the bias registers and the event path while a spare covers a
       lost stage, and the sequencer's and protection's timers and counts
       during a hiccup. The spare covers, and the hiccup counts one
       retry and lasts through the upsets. ``top_upset_voted_swap`` runs
       without the lockstep reference.
     - repaired in 1 cycle (within the 4-cycle watch without the
       reference), no output change, spare within 500 us, ±3 %
   * - Stored words
     - ``top_upset_secded``, ``top_upset_secded_swap``,
       ``top_upset_secded_hiccup``, ``top_upset_secded_small``
     - One data or check bit in shadow, active and coefficient words of both
       banks, in regulation, a swap, a hiccup and the small build. Each word
       reads back corrected, is repaired by the scrub engine and raises
       ``STORE_STATUS.corrected`` by one.
     - within one 4,096-cycle pass, no output change. Measured at most 1,896
       cycles, no pulse outside its bounds, log unchanged (``make test``)
   * - Synchronizers
     - ``top_upset_sync``, ``top_upset_sync_swap``,
       ``top_upset_sync_rail_en``, ``top_upset_rst_sync``, ``lib_rst_sync``
     - One flop of one copy of the ready, drive-line and ``rail_en``
       synchronizers, in regulation and on the waking and idle spares in a
       swap. Each of the six flops of the reset synchronizer cleared for one
       cycle in regulation, with the lockstep reference. In the unit, random
       single clears with the output watched for any change, a copy that
       releases a cycle late and a copy set during reset
     - 2 cycles, no output change
   * - Unvoted DPWM state
     - ``top_upset_offset_table``, ``top_upset_offset_table_hiccup``,
       ``top_upset_dpwm_single``
     - Offset table entries in a low, middle and top bit, in regulation and
       a hiccup, without the lockstep reference because a turn-on may move
       until the rewrite. Rounded sample corrections, an offset start value
       and the layout select with the lockstep reference.
     - 4,096 cycles (table), 16 cycles (corrections), ±1 %
   * - Cross-strap unit at the top
     - ``top_xs_upset_*``, ``top_xs_armed_sync_upset``,
       ``top_xs_handover_image_upset``
     - One copy of the ownership, claim, ``drive_oe``, schedule, alignment,
       framing and mirror registers in steady regulation, right after a set,
       while armed, in a handover, in a claim, in a claim race, around the
       takeover strobe and on the planned-claim path. Each repaired by the
       next edge of its own clock, ``tmr_count`` up by the number of upsets,
       no claim beside an owner, no second driver. An upset of the armed
       standby's image clears ``set_valid`` and cancels the handover.
     - 1 cycle (2 for controller 1), ±1 %

Gate level
~~~~~~~~~~

``make gate`` needs the routed large build from ``make pnr`` and is not run
by ``make test`` or CI.

.. list-table::
   :header-rows: 1
   :widths: 18 27 37 18

   * - Feature
     - Tests
     - What is checked
     - Figure
   * - Reset from unknown state
     - ``tk_gate_reset_tb`` (``make gate``)
     - The netlist from unknown register values through reset. Every
       control output is known after reset.
     - every output known. Measured every control output known
       (``make gate``)
   * - Load step on the netlist
     - ``load_step`` on ``tk_tb_top`` with ``TK_GATE`` (``make gate``)
     - The 12 A to 36 A step of ``top_load_step`` on the routed netlist with
       the port checker bound (``dv/gate/tk_gate_checker_bind.sv``)
     - the figures of the RTL. Measured 11.07 mV and 12.4 us, equal to the
       RTL run, 25 checks pass (``make gate``)

Closed-loop prediction
~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/cases/closed_loop_prediction.txt`` holds the undershoot, overshoot
and settling time of the 12 A to 36 A step that ``dv/model/closed_loop.py``
predicts with a double-precision model of the loop and an averaged plant
(doc/reference_model.rst). The tolerance of each figure comes from the model
alone. The quantization that the model leaves out is put back one piece at a
time, and the largest move of the figure from the nominal run is its
tolerance, with no floor:

* the duty word rounded to one duty LSB,
* whole DPWM counts per period from a 4-bit sigma-delta accumulator per
  phase, latched at each turn-on,
* the 18-bit coefficient words of the reset bank,
* all three together,

each with the load step at eight places in the period. The state and operand
rounding (2^-10 and 2^-4 duty LSB) is left out, because it lies far below the
duty LSB. No test reads the file, so ``make test`` does not compare
``top_load_step`` with the prediction.

Mutants
-------

Mutants are deliberate test bugs. Each row of ``dv/mutants/mutants.tsv``
changes one line of the RTL with one operator (a compare inverted, ``<`` to
``<=``, ``+`` to ``-``, AND to OR, a constant or width off by one, a negation
dropped, multiplexer arms swapped, an enable stuck at 1) and names the test
that must fail on it. ``scripts/mutants.py`` applies a row to a copy of
``rtl/`` under ``build/``, never to the design. A row counts as killed when
its test fails on the copy, the cycle watchdog included, and a build error or
a wall-clock time-out is no kill. A row that no test can kill is either
proved equivalent with eqy (its ``.eqy`` file in ``dv/mutants/``, re-run by
``make mutants-eqy``) or listed with its reason in ``dv/known_issues.txt``.
An eqy proof compares the smallest module that holds the line at its ports,
and may leave a register unmatched so that one partition holds the original
and the mutant state (M163 leaves the sample correction's step and
``tick_d[4]`` unmatched).
At most two rows may be waived in ``dv/mutants/waivers.txt``, each with its
reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Rule
   * - Draw
     - ``scripts/mutants.py draw`` pools every line under ``rtl/`` that takes
       an operator, so each file gets rows in proportion to its mutable
       lines. The pool is permuted from ``scripts/mutants.seed``, so a draw
       can be repeated. The table is committed before it is run, and a row
       leaves it only if its copy does not build or its line is gone.
   * - Hunt
     - ``scripts/mutants.py hunt`` runs each row against its unit's tests
       and a fixed top-level set, cheapest first, then against a second set
       of longer tests (``EXTRA_SET``), and ``record`` writes the killing
       test into the table.
   * - Run
     - ``make mutants`` runs every row against its named test. A proved row
       and a listed survivor are reported without failing, and any other row
       that is not killed fails the target.

Result of ``make mutants`` on this revision: 169 rows, 153 killed, 14 proved
equivalent with eqy, 1 waived and 1 survivor listed in
``dv/known_issues.txt``. The table's header lists the rows that left it
when their lines were rewritten.

Rows that the hunt left alive are killed by tests written for them, each of
which passes on the design:

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Row
     - Test
     - What it reaches
   * - M066
     - ``top_xs_handover_step_release``
     - A load step just before the release, which moves the standby's
       re-alignment on the frames after the OFFER
   * - M076
     - ``top_xs_handover_load_step_after_offer``
     - A load step after the OFFER, so the standby's x0 mark decides its
       loop word at the release
   * - M086
     - ``top_xs_armed_silent``
     - No ARMED STATUS reaches the owner, which must cancel
   * - M111
     - ``seq_xs_resume_full_scale``
     - A total current near both ends of its range during a ramp from the
       measured output
   * - M131
     - ``seq_prebias_inflight``
     - A valid sample that is not the seed arrives in the pre-bias step's
       cycle
   * - M169
     - ``top_telem_phases``, ``_small``
     - The ``PHASE`` word of every channel with all phases switching
   * - M189
     - ``top_xs_trim_mirror``, ``_small``
     - The trims of every channel in each adopted image and on the new
       owner
   * - M204
     - ``bal_detect_diode_frozen_large``, ``_small``
     - A sensor frozen in diode emulation, not counted until it ends

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rows
     - Proof with eqy
   * - M087, M114, M123, M208
     - Each sets an undefined bit of a reset word, which ``cfg_reset_value``
       masks with the register's write mask. ``dv/mutants/tk_reset_words.sv``
       gives every reset word of both builds at its ports.
   * - M173, M184, M190
     - Each changes only a comment of ``rtl/pkg/tk_coef_pkg.sv``.
       ``dv/mutants/tk_coef_words.sv`` gives both reset coefficient banks.
   * - M078
     - ``tk_cfg_apb``, as one partition, because cut at the matched nets the
       shadow decode would be a free input
   * - M120
     - ``tk_protect_log``, with the SRAM macro as a black box
       (``dv/mutants/tk_sram_stub.sv``) and the host-read registers and the
       busy flag unmatched
   * - M135
     - ``tk_vloop``, the smallest module that holds the scheduler's preload
       register and its readers, because the scheduler's own ports show the
       register while its valid bit is low
   * - M093
     - ``tk_seq`` through ``dv/mutants/tk_seq_ff_view.sv``, which passes
       every port through and shows the feed-forward step only with its
       valid bit, as the sequencer part defines ``seq_vloop_ff``
   * - M105, M136
     - ``tk_secded_enc`` at the three data widths of the design (18, 32 and
       57 bits, ``dv/mutants/tk_secded_widths.sv``), because each changes
       only the encoder's capacity guard
   * - M163
     - ``tk_dpwm_mixer`` of the large build, with the sample correction's
       step and ``tick_d[4]`` unmatched

M100, the survivor, counts a backward wrap of the armed standby's release
count the wrong way. By the alignment rule the MIRROR parts that a
handing-over owner sends never re-align the count just under the period end
at any period from 96 to 255 counts, and only a RETIRE during the handover
or an owner STATUS without a part would. Planned handovers at 162, 182, 226
and 242 counts with ±1,000 ppm all completed on the copy.

Proofs
------

The proofs are described with their harnesses and results in
doc/formal.rst. ``make formal`` fails on any task that fails, stays undecided
or cannot run, unless ``dv/formal/known_failures.txt`` lists it.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Proof
     - Property
     - Method
   * - ``tmr_reg``
     - A flipped bit of any copy never changes the voted word and is flagged
       in its cycle
     - full
   * - ``dpwm_channel``
     - Tri-state while the gate is closed, ``min_on``, ``min_off``, dead
       time
     - full
   * - ``drive_gate``
     - A pin is high only while role, bias, ready and ownership allow it.
       The ``fault`` task proves that a phase fault, one in the takeover
       cycle included, leaves the pins low from the next cycle.
     - full
   * - ``vloop_comp``
     - Every product, sum, state and the duty equal their 64-bit
       expression saturated
     - full
   * - ``protect``
     - A followed event is logged once, unchanged, in order, or counted as
       lost
     - bounded, 24 cycles
   * - ``protect_log``, ``cfg_apb``
     - Read answer latency of the log, APB completion by the third cycle
     - full
   * - ``redund_own``
     - Never two owners, never both ``drive_oe`` high, takeover strobe one
       cycle before every ``drive_oe`` rise
     - bounded, 40 cycles
   * - ``long/redund_own_handover``
     - The same through a planned handover, its drop and the reclaim
       (``make formal-long``), and a cover of every ownership state
     - bounded to 170 cycles and PDR, both undecided at 40 minutes (no
       counterexample through cycle 120), late samples to 100 cycles
   * - Murphi models (``make model``)
     - Ownership and retirement protocols
     - model checking

Measured (``make formal``): drive gate and compensator proved in full,
ownership pair to 40 cycles, event path to 24 cycles, every task passes.

Coverage
--------

Line and branch coverage of ``rtl/`` is measured in Verilator over the whole
test list by ``make coverage``, with exclusions and cover points as
doc/coverage.rst gives them. It is not part of CI, because no full run has
passed since its run on this revision found tests that pass in the
simulator and fail in Verilator (``dv/known_issues_verilator.txt``).

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Figure
     - Target
     - Measured
   * - Line coverage
     - 90 %
     - 98.9 % (``make coverage``)
   * - Branch coverage
     - 90 %
     - 97.7 % (``make coverage``)
   * - Cover properties of ``dv/sva``
     - every one hit
     - every one hit (``make coverage``)

Limits of the plan
------------------

These are the gaps of the checking itself. Design weaknesses and failing
tests are in doc/known_issues.rst.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Weakness
     - Cause
     - Test, or why there is none
   * - Trims, handback duty and sample correction are not predicted at the
       top level
     - The model checker reads them from the design, since balance, the
       transient path and the DPWM mixer have no top-level model
     - ``bal_trim_*``, ``top_transient`` (handback formula), ``dpwm_equalize``
   * - Phase-manager comparison ends at the first difference
     - The model's state departs from the design's after it
     - ``pm_ref_*`` compare all outputs in the unit
   * - Offset table upsets run without the lockstep reference
     - The table is not voted, and a turn-on may move until the rewrite
     - ``top_upset_offset_table*`` check repair, pulse bounds and the rail
       band instead
   * - Scrub engine upsets have no count to check
     - The specification gives the scrub engine no ``TMR_STATUS`` nibble
     - ``top_upset_voted_transient_scrub`` checks repair and outputs only
   * - Figures without a limit in the specification
     - A switching bump of a bank switch, ``pgood`` drops during a margin
       slew, and steps and releases other than the requirement's step have
       no figure of their own
     - ``top_bank_switch*`` and the ``top_transient_*`` cases use the
       requirement's band and step figures, ``top_margin`` prints the drops
   * - Receiver counts where the specification is open
     - It does not say whether a frame with a bad header is dropped at byte
       2 or at its end
     - The counter checks of ``top_xs_link_*`` accept both readings
   * - Random two-controller draws
     - The rail is judged only where the specification gives a figure, and
       the draws depend on the testbench's process order and simulator
     - ``top_xs_random_*`` check the invariants throughout
   * - Offsets while N changes
     - The offsets are measured after N has settled
     - None, no test measures the two periods in which a channel adopts a
       new offset
   * - Closed-loop prediction
     - ``dv/tests/cases/closed_loop_prediction.txt`` is not read by any test
     - None, the load-step figures are judged against the requirement
   * - Gate level
     - Only the large build, reset and one load step, outside CI
     - ``make gate``
   * - Bounded proofs
     - The ownership proof reaches 40 cycles in ``make formal``. The long
       set's check through a complete planned handover and its reclaim
       (170 cycles) and its PDR run are undecided, and the event path
       reaches 24 cycles
     - doc/formal.rst

Known failures
--------------

Tests, proofs and mutants that fail on this revision are listed with their
causes in ``dv/known_issues.txt`` (``dv/known_issues_verilator.txt`` and
``dv/formal/known_failures.txt`` for Verilator and the proofs) and described
in doc/known_issues.rst.
