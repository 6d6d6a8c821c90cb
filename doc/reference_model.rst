Reference model
===============

The project has one transaction-level reference model. It was written from
the interface specification alone, without reading the RTL of any unit, and
every expected value in the compensator's own testbench comes from it or from
SciPy's lfilter. It has four parts, and the two-controller testbench has
its own model of the cross-strap (see Cross-strap ownership model).

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - File
     - Contents
   * - ``dv/env/ref/tk_ref_comp.sv``
     - Bit-exact voltage loop: spike filter and reseed, AVP correction,
       e[n], d * e[n], branch updates, saturation, clamp, rounding,
       anti-windup, preload, status clamp flags and ``sat_count``
   * - ``dv/env/ref/tk_ref_pm.sv``
     - Phase manager, cycle by cycle: roles at start and stop, retirement,
       ready timers, spare demand, the rescue from a SHED channel, host
       clear, the period decisions (limit, wake, join, add, shed, skip
       entry) with their dwell counters, the join ramp from the pre-bias
       duty, pulse skipping and its exit preload, events and summary outputs
   * - ``dv/model/closed_loop.py``
     - Double-precision closed loop of controller and averaged buck, which
       predicts the 12 A to 36 A load step
   * - ``dv/model/lfilter_vectors.py``
     - Our own bilinear-transform design of both banks, used to recompute the
       lfilter reference of the open-loop vectors and to read back the reset
       coefficient words

Bit-exact compensator
---------------------

``tk_ref_comp`` is a plain class with no notion of cycles. One call of
``sample()`` takes an ADC code, the configuration and four control bits (a
reference step in the sample's cycle 1, and a hold or preload seen in cycles
1 to 2, 1 to 5 and 1 to 10) and returns the filtered sample, whether the
sample was admitted, emitted and committed, the duty word and its clamp
flags. The same steps can be called one at a time where the caller needs the
timing in between.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Method
     - Step of the specification
   * - ``filter()``
     - Spike filter rules in cycle 1, including a reference step in that cycle
   * - ``step_reference()``
     - A reference step in a cycle with no sample in its cycle 1
   * - ``avp_update()``
     - ``avp_corr = sat10(rnd({0, avp_gain[17:1]} * itotal, 15))``
   * - ``error_of()``
     - e[n] from the filtered sample and the current ``avp_corr``
   * - ``compensate()``
     - One sample through the parallel form. States move only on a commit.
       The caller passes the feed-forward's integrator hold of the sample's
       cycle 6, the pending sum F of its commit cycle, which the commit
       folds into x0, and the duty limits of its cycle 9, where the fold
       stops on a clamp, and the current limit L of cycle 6.
   * - ``preload()``
     - x0 = duty * 2^10, x1 = x2 = 0, and the clamped duty update
   * - ``ff_edge()``
     - One clock edge of the reference feed-forward: a step applied at the
       edge, and a restart of F by a commit or a preload at the same edge.
       It returns F as it was before the edge and moves the hold timer.
   * - ``ff_holding()``
     - Whether the hold timer is not 0 in the current cycle
   * - ``limit_edge()``
     - One clock edge of the current limit's cut masks, from the period
       tick, ``bal_vloop_oc_fast`` and the ACTIVE channels of that cycle
   * - ``current_limited()``
     - L in the current cycle

Every arithmetic step uses the specification's ``rnd``, ``satN`` and
``add`` on 64-bit integers, so nothing in the model can wrap. A saturation
anywhere in a committed sample's computation, the state sum included, raises
the model's ``sat_count``. The blocked integrator add is not evaluated, so a
clip there is not counted (see the last section).

The compensator testbench turns the cycle rules of the specification into
calls. Its scoreboard keeps a history of every port for 64 cycles and works
as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - What the scoreboard does
   * - Sample in cycle 1
     - Runs the spike filter and expects ``vloop_all_err_s2`` in cycle 2
       (its payload is checked only when ``valid`` is 1)
   * - Sample in cycle 2
     - Takes e[n] with the ``avp_corr`` of that cycle
   * - Sample in cycle 12
     - Decides admission, emission and commit from the holds and preloads of
       cycles 1 to 10 and calls ``compensate()``. The duty update is expected
       in cycle 6, the seven coefficient reads in cycles 1 to 7, idle low in
       cycles 1 to 10, the gate enable high in cycles 2 to 11 and
       ``sat_count`` in cycle 13.
   * - Committed sample in cycle 14
     - When no sample, period tick, hold or preload came from its cycle 8 to
       13, ``vloop_cfg_idle`` must be high in its cycle 13
   * - Preload request in cycle t
     - Picks the source by priority (sequencer, transient, phase manager) and
       applies it after every sample whose cycle 0 came before t. The update
       is expected in cycle t + 2 and the gate enable in t + 1 and t + 2.
   * - Feed-forward step in cycle t
     - Calls ``ff_edge()`` at the end of t + 1, with a restart when a sample
       commits or a preload is applied at that edge, and keeps the hold and
       the pending sum of every cycle for ``compensate()``. The gate enable
       must be high in t + 1.
   * - Period tick in cycle t
     - Takes the AVP product in t + 2, or t + 3 when an admitted sample not
       yet dropped uses multiplier B (its cycle 7 or 9) in t + 2. The update
       lands at the end of the cycle after the product unless
       ``pm_vloop_hold`` was high from t + 1 on.
   * - Every cycle
     - ``busy`` is the inverse of ``vloop_cfg_idle``, ``bank_active``
       follows ``bank_sel``, no voted-register disagreement, no read of the
       SPARE word, and the status duty and clamp flags equal the last update

The coefficient read port is answered by a behavioural store that holds both
banks and returns the word one cycle after the read and a random word in any
other cycle, so a word used without its read shows up as a wrong duty. A
configuration change is copied only in a cycle with ``vloop_cfg_idle`` high,
as a commit would be, and the testbench fails if it waits more than 32
cycles. The host's coefficient writes go to the inactive bank only.

Phase-manager decisions
-----------------------

``tk_ref_pm`` follows the phase-manager part of the specification one clock
cycle at a time. ``step()`` takes the inputs of one cycle and computes the
registered outputs of the next, so a testbench can compare them with the
design in every cycle. Inside a step the model works on the roles at the
start of the cycle and calls one method per kind of decision:
``start()`` and ``stop()`` for the sequencer, ``faults()`` for the retirement
causes, ``decide()`` for a period decision in the cycle after a due tick,
``serve_demand()``, ``retire_and_rescue()``, ``clear_retired()`` and
``skip_exits()`` for the immediate ends of pulse skipping. It also keeps the
registers whose timing the specification states: the load comparisons and
join done taken in the tick cycle, the local copies of ``n_max`` and
``ready_timeout_us``, the skip-fire comparison, the common duty, the pre-bias
product that is done 11 cycles after its sample, the pending events, the
event taken in each cycle and the exit preload. The event taken in a cycle
waits one more register before it is shown, so it appears one cycle after
the role change. The summary outputs are formed from the state at the start
of the cycle, so they follow the roles one cycle later.

Where the specification gives no order, the model takes the readings below.
The testbench keeps the combinations marked "not driven" out of its stimulus,
because a difference there would say nothing about the design.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Reading of the model
   * - A fault in the decision cycle
     - The decision is formed as if there were no fault, and the retirement
       then replaces its result for that channel only. Ranks and the add and
       shed choices do not skip a faulting channel.
   * - The rescue
     - Runs when the roles after the decision and the retirements of the
       cycle have ``N`` = 0, and takes the lowest SHED channel with ready
       that is not retiring
   * - Skip entry and an immediate exit in one cycle
     - An immediate exit needs the mode to be SKIP at the start of the cycle,
       so it does not cancel an entry made in that cycle
   * - ``skip_on`` in SKIP
     - The configured value of the cycle before the output, like every other
       registered output
   * - Ready lost or timeout together with a phase fault on one channel
     - Not driven
   * - A phase fault on a SPARE channel while the demand is not zero
     - Not driven
   * - A fault, a ready timeout or a host clear in the cycle in which the
       sequencer enters or leaves OFF
     - Not driven (the testbench holds the stop back by one cycle)
   * - The sequencer going from REGULATE straight to OFF in SKIP
     - Not driven (the stop always passes through STOP)

Phase-manager testbench
-----------------------

The testbench in ``dv/unit/pm_ref`` drives ``tk_phase_mgr`` alone, with its
bound checker, and steps ``tk_ref_pm`` once a cycle with the same inputs.
The traffic comes from the testbench's own xorshift generator on the test's
seed, so the simulator and Verilator see the same cycles. A run has sixteen
episodes from OFF to OFF and a reset in mid-traffic. Each episode commits a
random configuration (counts, ``n_max`` from 0 to 15, dwell, ready timeout,
thresholds, skip and join settings, ``vin_recip``), starts through PREBIAS and
RAMP, and then runs 6 to 16 load segments in REGULATE before STOP and OFF.
The first episode starts a slow join from a low pre-bias duty so that ready
channels queue behind it, and the second wakes more channels than the limit
takes.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Stimulus
     - How it is drawn
   * - Load
     - Per segment, relative to ``N`` and the thresholds: above the add
       threshold, inside the hysteresis band, light, below ``skip_thr``, or
       anywhere in the 13-bit range, with noise
   * - Ready
     - At each bias rise a stage draws normal (inside the timeout), late
       (within 1 us of the timeout), missing or early (already high).
       Ready can drop while powered (ready lost) and can be high on an
       unpowered channel.
   * - Faults
     - Pulses on balance or protection on any channel, more often in
       decision cycles, and on the ACTIVE channel when ``N`` is 1, so the
       rescue is reached
   * - Commands
     - Host clears of retired channels while running and while OFF, commits
       of ``n_max`` below ``N``, of thresholds and of the enables, half of
       them in a decision cycle, and ``skip_en`` dropped in SKIP. With
       ``+mask_draws=1`` a tenth of the drawn configurations carry one
       retire mask bit, and one commit in eight toggles a bit, with at most
       two set (one in the small build). These draws come from a second
       generator, so the other traffic of a seed is the same without them.
   * - Sequencer
     - Margin ramps in REGULATE and in SKIP, visits to HICCUP, LATCHED and
       STANDBY with ``run`` high or low, short PREBIAS so that channels
       become ready into a running rail
   * - Loop
     - Samples every 16 cycles and now and then 6 to 30 cycles apart, so the
       pre-bias product restarts, errors centred on and above ``skip_band``,
       the common duty 5 cycles after each sample, transient events with a
       hold of up to 40 cycles, period ticks 48 to 192 cycles apart with an
       occasional short period

Every cycle the roles, bias, ``N``, ``skip_mode``, ``join_valid``,
``pm_vloop_hold``, ``pm_vloop_preload``, the event, ``pm_prot_last_phase``,
``pm_seq_phases_ready``, ``pm_cfg_status`` and ``pm_scrub_tmr_err`` (low) are
compared. ``skip_fire`` and ``skip_on`` are compared while ``skip_mode`` is
expected high and ``join_duty`` while ``join_valid`` is. A difference in the
roles or the loop outputs ends the run, because the two no longer share a
state. Differences in the events and summary outputs do not feed back, so
they are counted by output and the run goes on. Each run prints its counts of
decisions, sheds, adds, swaps (joins done), skip entries and exits by cause,
rescues, timeouts, lost readies, exhausted spares and host clears, and it
fails if any of 23 listed behaviours was never reached.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Compares
   * - ``pm_ref_large_1`` to ``_3``, ``pm_ref_small_1`` to ``_3``
     - Every output, seeds 1 to 3 on each build
   * - ``pm_ref_decisions_large_1`` to ``_3``,
       ``pm_ref_decisions_small_1`` to ``_3``
     - The same traffic with the events and summary outputs left out
   * - ``pm_ref_mask_large_1``, ``_2``, ``pm_ref_mask_small_3``, ``_5``,
       ``pm_ref_mask_decisions_large_1``
     - The random traffic with retire mask draws
   * - ``pm_ref_exhaust_clear``
     - Directed: three channels wake with no spare, channel 0 never gets
       ready, channel 2 joins slowly, channel 0 times out during the join
       and the host clears it before the join ends
   * - ``pm_ref_add_during_join``
     - Directed, every output: four phases shed to two at 150 LSB
       (``i_add`` = 200, ``i_shed`` = 100), channel 1 is retired so spare 4
       wakes, and a few cycles after a tick the load steps to 700 LSB and
       spare 4 gets ready. The decision after the next tick must make
       channel 4 JOINING and leave channels 2 and 3 SHED, and a later
       decision must add a SHED channel.

.. list-table:: Results (``scripts/run_tests.py``, which ``make test`` runs)
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Result
   * - ``pm_ref_large_1`` to ``_3``, ``pm_ref_small_1`` to ``_3``
     - Passed, every output compared, with every listed behaviour reached
       (large seed 1: 790,414 cycles, 22 swaps, 25 sheds, 18 adds, 85 skip
       entries, 16 rescues)
   * - ``pm_ref_decisions_large_1`` to ``_3``,
       ``pm_ref_decisions_small_1`` to ``_3``
     - Passed, on the same cycles as the full comparison
   * - ``pm_ref_mask_large_1``, ``_2``, ``pm_ref_mask_small_3``, ``_5``,
       ``pm_ref_mask_decisions_large_1``
     - Passed, with every listed behaviour reached. With mask draws, small
       build seeds 1, 2, 4, 6 and 7 compare without a difference but each
       misses one listed behaviour (a lost ready during an add, a wake-up
       that waits, or a skip exit cause), because a masked channel leaves
       three or fewer phases, so they are not in the list.
   * - ``pm_ref_exhaust_clear``
     - Passed. Channel 0 times out in cycle 480, the host clears it in cycle
       820, the join ends in cycle 9,361 and the kept demand wakes channel
       0 in cycle 9,362. It times out again in cycle 9,840 and the spares
       are exhausted in cycle 9,841.
   * - ``pm_ref_add_during_join``
     - Passed. Channel 4 starts joining in cycle 1,409 with 700 LSB on one
       phase, channels 2 and 3 stay SHED, and they are added at the next two
       decisions (cycles 1,473 and 1,537).

The cycle numbers are those of the testbench's trace, each the cycle in which
the change is decided, so the roles show it one cycle later.

``pm_ref_large_1`` (790,414 cycles), ``pm_ref_small_1`` and
``pm_ref_decisions_small_1`` (853,716 cycles each) and
``pm_ref_add_during_join`` also build and pass under Verilator 5
(``--binary --timing --assert``), with the same cycle counts as in the
simulator. Only ``pm_ref_large_1`` and ``pm_retire_mask_large`` have
been run in Verilator on a design with the retire mask and the skip-entry
rule. The other three were run in Verilator only without them, and the
remaining tests not at all.

The specification settles the following cases explicitly, and the model
follows it.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Rule in the specification
   * - Fault events of the unit (READY, SPARE_EXHAUSTED)
     - The event appears one cycle after the role change or the exhaustion,
       not with it.
   * - ``pm_prot_last_phase`` while the loop mode is OFF
     - Low, so also in the first cycle after a start
   * - A decision over the limit after light decisions
     - The limit step's shed does not clear the shed dwell counter, which
       keeps counting by its own rules, so a load-based shed can follow
       sooner
   * - Demand left with no SPARE while a channel is WAKING or JOINING
     - SPARE_EXHAUSTED only once no channel is WAKING or JOINING. The demand
       is kept until then, so a channel that the host clears from RETIRED
       in the meantime is woken when the join ends.
   * - A spare wake-up due in the cycle in which the lowest SPARE retires
     - The retiring spare is passed over and the next SPARE wakes. A retire
       mask commit can reach this case.
   * - A skip entry decided in a cycle with a retirement
     - A retirement in the decision cycle keeps the mode LINEAR and clears
       the skip dwell counter, so SKIP is never entered with ``N`` at 0
       when the last phase retires.

All fourteen tests pass with no difference. The events are compared cycle
by cycle with their code, channel and value.

To show that the comparison can fail, we planted deliberate test bugs in
copies of the model, outside the project, and ran each against the RTL with
the traffic of ``pm_ref_decisions_large_1`` (or ``pm_ref_large_1`` for the
summary outputs). Every row except the add in a join decision was run on a
model without the rules of the table above and has not been repeated on the
present model.

.. list-table:: Deliberate test bugs in copies of the model
   :header-rows: 1
   :widths: 60 40

   * - Fault
     - Seen as a difference in
   * - The join ramp also rises at the decision that starts it
     - ``join_duty``
   * - The pre-bias product used one cycle early
     - ``join_duty``
   * - No rescue from SHED
     - roles and ``N``
   * - Ready timeout on ``>`` instead of ``>=``
     - roles and bias
   * - A SHED channel added in the decision in which a spare starts joining
     - Missed by ``pm_ref_decisions_large_1`` and
       ``pm_ref_decisions_small_1`` to ``_3``, also with the present model.
       Caught by ``pm_ref_add_during_join`` in the roles and ``N`` (cycle
       1,410), and
       by the test's own check of the model's roles.
   * - ``n_max`` used without its one-cycle copy
     - roles and ``N``
   * - The decision that sheds from two phases to one counted toward the
       skip dwell
     - ``skip_mode`` and ``pm_vloop_hold``
   * - The exit decision left out of the preload's fired count
     - ``pm_vloop_preload``
   * - ``pm_seq_phases_ready`` without its one-cycle lag
     - ``pm_seq_phases_ready``

The add in a join decision needs a SHED channel with ready and the add
condition true in the very decision in which a spare starts joining. The
random traffic does not build that state, so ``pm_ref_add_during_join``
builds it. Besides comparing with the model, the test checks the rule itself
on the design's roles and on the model's. A decision that makes a channel
JOINING must not move a SHED channel to ACTIVE, the join must have come with
the add comparison true and a SHED channel ready, and a later decision must
add a SHED channel. The copy of the model that adds makes the test fail. We
did not plant the fault in a copy of the design, so the design side of the
check was not shown to fail.

Closed-loop model
-----------------

The closed-loop model integrates the plant at the 12.5 ns clock step. It has
six phases of 220 nH with the testbench plant's per-phase resistance (2.6 to
3.5 mOhm), 3 mF, 5 V in and the body-diode drop during the two dead times of
each period. The window ADC converts every 16 cycles with 2 mV quantization
and delivers one conversion later, and the duty reaches the channel registers
7 cycles after the sample. Each phase adopts the duty at its own turn-on,
with offsets of 32 counts. The compensator is bank 0 from our own bilinear
transform of the design figures in the compensator sizing document, split
into the integrator and the rest so that conditional integration works as
in the fixed-point loop. The clamps are 0 and 1536.

The model represents the DPWM as an averaged duty, which spreads the
volt-seconds over the whole period. Trailing-edge switching delivers them
right after turn-on, about half a period earlier, so the model can also run
with the high interval placed right after turn-on (the interval modulator).
The prediction is the averaged run. Its tolerance is the largest move of each
figure when the quantization that the model leaves out is put back (the duty
word, whole DPWM counts with dither, the coefficient words), as described in
the closed-loop prediction section of the verification document.

.. list-table:: Prediction (``python3 dv/model/closed_loop.py``)
   :header-rows: 1

   * - Figure
     - Averaged
     - Tolerance
     - Interval modulator (sensitivity)
     - Limit
   * - Undershoot
     - 29.23 mV
     - 1.89 mV
     - 24.91 mV
     - 35 mV
   * - Overshoot after the dip
     - 11.84 mV
     - 0.89 mV
     - 5.05 mV
     -
   * - Settling to 800 mV +-1 %
     - 19.42 us
     - 0.41 us
     - 10.92 us
     - 25 us

The file ``dv/tests/cases/closed_loop_prediction.txt`` holds these figures.
The settling time is ill-conditioned, because the averaged run overshoots to
811.8 mV, just above the 808 mV band edge, and a few millivolts less
overshoot cut the settling time in half (the interval run). The overshoot
figure is given so that a comparison does not rest on the settling time
alone.

The tolerance leaves the interval modulator out, because its run is a
sensitivity and not a quantization. The top-level ``top_load_step``
measures 25.49 mV and 15.23 us, outside the tolerance and close to the
interval run, so the averaged model's modulator timing is the larger error.
Both the model and the RTL meet the requirements' limits.

lfilter check
-------------

The sweep script already writes the open-loop vectors of the specification
with their lfilter reference, so we reuse its files instead of writing a
second set. ``dv/model/lfilter_vectors.py`` checks them independently. It
designs both banks by its own bilinear transform from the design figures,
runs lfilter on the errors of every vector and compares with the stored
reference. It also rebuilds the transfer function of the reset words in the
generated coefficient package from their shifts and cascade bit, and compares
its step response with the design. It exits non-zero when a reference
differs by more than the file's rounding (2^-16 duty LSB) or the step
responses by 0.01 duty LSB per ADC LSB.

.. list-table:: ``python3 dv/model/lfilter_vectors.py``
   :header-rows: 1

   * - Bank
     - Samples
     - Largest difference to the stored reference
     - Step response of the reset words against the design
   * - 0
     - 100,000
     - 7.6e-6 duty LSB (the file's 2^-16 rounding)
     - 3.4e-4 duty LSB per ADC LSB over 4,000 samples
   * - 1
     - 100,000
     - 7.6e-6 duty LSB
     - 3.9e-4 duty LSB per ADC LSB over 4,000 samples

Compensator testbench
---------------------

The testbench in ``dv/unit/comp`` drives ``tk_vloop`` alone. Every test runs
the scoreboard above in every cycle and fails on any difference.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus
   * - ``comp_latency``
     - 40 samples. ``vloop_all_err_s2`` must be valid in cycle 2 and
       ``vloop_dpwm_duty_s6`` in cycle 6 of each. The mixer's cycle 7 is
       outside this unit and is measured by the top-level ``top_latency``.
   * - ``comp_offsets``
     - Holds of one and three cycles from each source at offsets -1 to 12,
       preloads from each source at offsets -1 to 13, two and three sources in
       one cycle, requests 1 to 3 cycles apart, a preload under the phase
       manager's hold, samples 11 and 8 cycles apart, and a reference step at
       offsets -2 to 2
   * - ``comp_rounding``
     - Banks built so that d * e, ki * e, r1 * e, r2 * e, both pole products,
       both pole operands and the cascade drive land exactly on a rounding
       tie, for shifts 1 to 7 and both signs
   * - ``comp_clamp``
     - 3,000 samples on each rail with clamps [200, 1400] and [0, 4095].
       Every duty must sit on the rail, the loop must leave the rail within
       5 samples of the error reversing, and ``sat_count`` must stop at 65535
       after a further 54,000 saturating samples.
   * - ``comp_ff_clamp``
     - Feed-forward steps of 1000 in every cycle while the samples sit on a
       rail, with clamps [200, 1400]. x0 must take a fall on the low rail
       and a rise on the high rail whole while far from the rail, stop
       exactly at 200 * 2^10 and 1400 * 2^10 on longer ones, stay at 100 *
       2^10 and 1500 * 2^10 when a preload put it beyond the rail, and take
       a fall on the high rail whole.
   * - ``comp_avp``
     - A period tick at every offset from -4 to 14 of a sample, with
       ``bal_all_itotal`` changed between the request's cycles t + 2 and
       t + 3 so that the product slot shows in e[n], a second tick 1 to 6
       cycles into a request, a one-cycle ``pm_vloop_hold`` in each cycle of a
       request, and corrections that saturate
   * - ``comp_gating``
     - The gate enable at the nominal rate (at most 10 cycles a sample and 2
       a period) and under the phase manager's hold (low except the two
       cycles of a preload)
   * - ``comp_random_1`` to ``_3``
     - Constrained-random traffic on three seeds: levels, noise and spikes,
       runs on both rails, random and reset banks with bank switches, spike
       and settle settings, AVP with random gains and currents, holds and
       preloads from each source, reference steps, sample gaps of 11 to 24,
       reference ramps of feed-forward steps (up to 1024, one every 1 to 40
       cycles, in about two segments of three) and a reset in mid-traffic
       followed by a sample in the first cycle after it. The test fails if
       any of these features was never reached, a feed-forward sum that is
       folded, one stopped at a clamp and an integrator hold included.
   * - ``comp_lfilter_bank0``, ``_bank1``
     - The 100,000 open-loop samples of each bank against lfilter, with the
       spike filter off (``spike_max`` = 0)
   * - ``comp_early_sample``
     - A sample 8 cycles after one that was not admitted (hold in its cycle
       1), and 8 cycles after one dropped by a hold in its cycle 4
   * - ``comp_current_limit``
     - 300 samples of +10 with every ACTIVE channel cut once a period, then
       with one ACTIVE channel never cut, with only a channel that is not
       ACTIVE cut, and with every ACTIVE channel cut and -10. From sample
       100 to 299 the duty must not move in the first case and must move by
       at least 60 LSB in the others. Then 4,000 samples with random cuts,
       ACTIVE masks and periods of 96 or 192 cycles, in which at least 100
       positive and 100 negative errors must meet the limit

.. list-table:: Results (``make test``)
   :header-rows: 1

   * - Test
     - Result
   * - ``comp_lfilter_bank0``
     - 100.000 % within 1 duty LSB, largest deviation 0.781 (target 99.9 %, 2)
   * - ``comp_lfilter_bank1``
     - 100.000 % within 1 duty LSB, largest deviation 0.883
   * - ``comp_early_sample``
     - Passed
   * - Every other ``comp_`` test
     - Passed, with no difference between the RTL and the model

The testbench also builds and passes under Verilator 5 (``--binary
--timing --assert``). Further random runs on 24 seeds of 20,000 samples each
passed as well but are not in the test list.

To show that the checks can fail, we planted deliberate test bugs in copies
of the model and of the scoreboard, outside the project, and ran them
against the RTL. Each was caught by the test named.

.. list-table:: Deliberate test bugs in copies of the model and the scoreboard
   :header-rows: 1

   * - Fault
     - Caught by
   * - Truncation instead of round half up in d * e, ki * e, r2 * e, a pole
       product, a pole operand or the duty word
     - ``comp_rounding``
   * - No anti-windup
     - ``comp_clamp``
   * - Transient preload ahead of the sequencer's
     - ``comp_offsets``
   * - AVP product always in t + 2, a second tick taken during a request,
       the hold in the update cycle ignored
     - ``comp_avp``
   * - Full ``avp_gain`` used, shift of 16 instead of 15, no ``sat10`` on
       e[n]
     - ``comp_random_1``
   * - Spike test with ``>=``, no seed, one settle sample too many
     - ``comp_random_1``, ``comp_offsets``
   * - State sum without saturation, pole operand without ``sat18``, preload
       that keeps x1 and x2, ``clamp_lo`` on equality
     - ``comp_random_1``
   * - Gate enable expected from cycle 1
     - ``comp_latency``
   * - ``sat_count`` not held at 65535
     - ``comp_clamp``

Two faults pass ``comp_random_1`` and are caught only by a directed test.
Truncation in d * e moves u_full by one state LSB and shows only when u_full
sits on a rounding tie, which no random run on two seeds hit, so
``comp_rounding`` was written for it. The AVP product slot shows only when a
period tick falls exactly two cycles before a sample's cycle 7 or 9, which
the random traffic of seed 1 does not hit, so ``comp_avp`` places the tick
at every offset.

Cross-strap ownership model
---------------------------

The two-controller testbench (``dv/xs``) predicts the link and the drive
ownership from what it sees at the pins, without reading either controller.
Two parts do the work.

``tk_xs_decoder`` (``dv/xs/tk_xs_frames.svh``) is a receiver that follows the
link rules of the redundancy part. One decoder listens at each controller's
receive pin and one at each transmit pin. It checks every frame's CRC and
length, stages the five mirror parts of a set, adopts a complete set and
ages it out after 350 us, and applies RETIRE frames by their number. It also
keeps the standby's sticky retired mask by the rules of Retirements on the
link: every valid frame of an owner ORs its mask in, an adoption sets it to
the image's RETIRED channels and the masks since part 0, and a reset clears
it. Every STATUS frame a controller sends must acknowledge the set that its
own received frames give (``status_frames_wrong_set``), a standby's
reference must follow the image's (``standby_reference_mismatch``), and the
tests compare a new owner's roles and reference with the image it expected,
sticky mask applied.

``tk_xs_model`` (``dv/xs/tk_xs_env.svh``) checks ownership and its timing on
every cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - ``oe_with_claim``
     - ``drive_oe`` rises only with the controller's claim and the line
       asserted
   * - ``claim_listen``, ``claim_heartbeat``, ``claim_holdoff``
     - An unplanned claim comes no earlier than ``hb_timeout_us`` +
       ``holdoff_us`` after reset, ``hb_timeout_us`` after the last owner
       frame and ``holdoff_us`` after the line was released, each less 1 us
       for the synchronizers
   * - ``armed_claim``, ``armed_claim_token``
     - An armed claim needs an OFFER received and an ACCEPT sent after it,
       and the line released for at least two cycles
   * - ``claim_pulse``
     - The arbitration pulse is 20 cycles for ID 0 and 4 for ID 1
   * - ``release_command``, ``release_instant``, ``release_limit``
     - A running owner gives up the drive only after ``CMD.handover`` and an
       OFFER, no earlier than 1 us before the release instant and no later
       than the drop limit L of the owner's fields plus 5 cycles after it
   * - ``reclaim``
     - The old owner claims again when the line stayed released through its
       decision at L + 77 cycles after the drop, and only then
   * - ``line_claimed``
     - A running controller never leaves the line released for longer than
       ``hb_timeout_us`` + ``holdoff_us`` + 2 us
   * - Roles in ``XS_STATUS``
     - The roles that the pins and frames allow (LISTEN, STANDBY or ARMED,
       OWNER or HANDING_OVER), checked away from the 2 us around any change

The bound checker of the testbench top takes the RETIRED channels of each
controller from ``ROLES``, polled every 5 us. At a takeover it uses the
decoder's sticky mask and, with a valid image, the image's RETIRED
channels until the next poll, and at a drop the controller's own retired
channels become its sticky mask. No channel in that set may be biased or
driven by the controller (``retired_channel_driven``).

What the model leaves out
-------------------------

* The class has no cycles. The cycle rules (admission, gate enable, idle,
  coefficient reads, AVP product slot) live in the compensator scoreboard,
  so another testbench that uses ``tk_ref_comp`` must supply them itself.
* The open-loop vectors of the specification do not mention the spike
  filter. White noise of up to 39 LSB steps by up to 78 LSB, past the reset
  threshold of 60, so the lfilter tests turn the filter off with
  ``spike_max`` = 0.
* The payload of a discarded sample on ``vloop_all_err_s2`` is not checked,
  because the specification does not give it.
* A sample that is dropped in its cycle k frees the schedule from cycle
  k + 1, and one that is not admitted in cycle 2 frees it from cycle 3
  (voltage-loop part, Schedule). The scoreboard, not the class, applies
  this rule, and ``comp_early_sample`` checks it with a sample 8 cycles
  after such a one. The random tests never send a sample less than 11
  cycles after another.
* ``sat_count`` is modelled with the blocked integrator add not evaluated.
  No test drives x0 near a rail while it is blocked, so this reading is
  untested.
* The status fields are checked in the cycle after an update, not in the
  update's own cycle, and ``sat_count`` in cycle 13 of the sample.
* The closed-loop model has no transient path, no current-balance trims, no
  sigma-delta dither, no ripple in the averaged run, no capacitor ESR and no
  minimum on- or off-time. The transient path would act only above a 40 mV
  error with the reset configuration, and the predicted dip stays below it.
* The cross-strap model does not predict the ownership of the drive from
  the frames alone. It checks each claim and release against the rules
  when it happens, so a controller that never claims is caught only by
  ``line_claimed``. A host clear of a retired channel less than 5 us
  before a drop is not in the polled mask.
* The phase-manager model does not model the voted registers. No upset is
  injected, so ``pm_scrub_tmr_err`` is only checked to stay low.
* The phase-manager model gives no value for ``skip_fire`` and ``skip_on``
  outside SKIP or for ``join_duty`` without ``join_valid``, because the
  specification does not, and the cases marked "not driven" above are never
  exercised.
