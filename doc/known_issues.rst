Known issues
============

This is the detail behind the short list in the README. Failing tests are
listed one a line with their reason in ``dv/known_issues.txt``, which
``make test`` reads, so they are reported without failing the target.
Verilator-only failures are in ``dv/known_issues_verilator.txt``, failing
proofs in ``dv/formal/known_failures.txt`` and surviving mutants in
``dv/known_issues.txt`` too. Each item below gives the cause as far as it is
known and the test that shows it, or the reason why there is none.

Failing tests and missed figures
--------------------------------

Planned handover, first duty of the new owner
  The handover keeps the rail inside ±1 % and loses no pulse, and at 12 to
  48 A and in the small build the new owner's first duty word is within 1
  duty LSB of the old owner's last. At 1 A (``top_xs_handover_1a``, 36 LSB),
  after a swap (``top_xs_handover_after_swap``, 35 LSB) and with eight phases
  at 1,000 ppm (``top_xs_handover_n8_drift``, 39 LSB) it misses the 24 LSB
  that the tests allow. The standby's compensator word equals the owner's at
  the release, and the step is the loop's answer to the rail's move in the
  drive gap. ``top_xs_handover_load_step`` misses the same limit by 34 LSB,
  because the longer mirror sets now place its load step just before the
  OFFER.

Start on four phases into a heavy load
  Four phases at the reset ``oc_phase_limit`` cannot carry 36 A and the
  24 A of charging current at 8 mV/us, and their filtered total stays below
  the 63 A back-off threshold, so the ramp is never paced
  (``top_startup_load_36a_n4``). In a probe of the sequencer it reached the
  target with the output at 683 mV, and UV and hiccups followed for the whole
  test. ``top_startup_load_48a_n4`` does the same from 586 mV, at 12 A per
  phase against the 9 A stage rating. Pacing the ramp from the first sample
  of a switching phase above ``oc_phase_limit`` brought the 36 A start up,
  but these flags are set by single samples, and a no-load start on the
  small build's three phases set them at about 100 mV with the total at
  14 A, most likely on the peaks of the discontinuous currents in diode
  emulation. That paced no-load starts, moved
  ``top_detect_short_step_small`` and ``top_detect_stuck_zero_24a_small``
  out of their band, and was taken back. A per-phase signal from the
  averages would avoid the single samples, and no rule has been chosen yet.

Small-build cases moved by the start-up timing
  The heartbeat timeout's reset value is 16 us, which the 14-byte mirror
  frames need, and a lone controller listens 26 us before it claims. That
  moves every later event to another point of the switching period than
  with 15 us, and two small-build tests that passed with 15 us fail.

  ``top_detect_stuck_6a_small`` misses the 10 % share spread by 0.7 points.
  At 2 A per phase one duty LSB of trim moves a phase by about 0.5 A, and
  the testbench's phases need trims near half an LSB, so the trim rounded
  to a whole LSB leaves the shares up to about 12 % apart, depending on
  where each integrator stands. With the fault moved to five points of the
  switching period, the stuck case misses at one point and
  ``top_detect_open_6a_small`` at another. A trim output whose mean over the
  periods equals the integrator closes them, but it moves small-build 24 A
  fault cases across their limits, so it was not kept.

  ``top_detect_short_low_24a_small`` peaks at 828.3 mV against 824 mV. The
  creep of the failing phase (errors 1, 1, 1, 1, 2, 2, 2, 3, 3, 3, 4) starts
  an all-on about 1 us before the phase is retired, so no phase is lost yet
  at the handback, and it loads the recent mean of 570 over an integrator of
  513. That answer to the missing phase stays in the integrator, and the
  output overshoots when the spare joins. The lost-phase rule of the
  handback (transient part) covers only a loss before the handback. After
  the retirement the two remaining phases also run into ``oc_phase_limit``,
  and the compensator's conditional integration acts only on the duty
  clamps, so the integrator winds up meanwhile. The other small-build fault
  cases at 24 A sit within a few millivolts of their limits for these
  reasons (``top_detect_short_24a_small`` and ``top_detect_short_step_small``
  miss at one and two of five fault points in a probe).

Random test at a low target
  ``top_random_uv_margin`` keeps Verilator's seed-3 draw (3 phases, 751 mV,
  a first step to 19 A) with the reset OV and UV thresholds, which the host
  rule of 90 % of the target does not allow. It trips UV in Verilator and in
  the simulator with seed 5. With seed 3 in the simulator the output reaches
  763.7 mV, against the 758.5 mV edge of the ±1 % band, in the window 150
  to 180 us after the first step, at a constant load. The loop answers the step alone,
  because the detector is still in its rearm window, and the output then
  sits 1 to 3 ADC LSB low for tens of microseconds while the integrator
  catches up. With 1.5 mV of ADC noise on that standing error the samples
  2, 2, 3, 3, 4 start an all-on that no load change called for. The
  handback loads 493 into an integrator that held 478, because the duty
  mean before the event holds the loop's answer to the standing error, and
  the branches restart from zero with the error still at 2 to 3 LSB, so
  branch 2 answers before branch 1 and the duty word rises to 591 for a few
  samples. The total current then overshoots the 19 A load by about 8 A.
  Without ADC noise no override starts and the test passes. The balance
  trims are not the cause: with them off the draw still starts all-ons at
  the constant load and reaches 761.4 mV. The detector's turn rule removes
  the false starts whose errors fall on the way to the level, but noise on a
  standing error also gives runs without a fall (2, 2, 2, 2, 4 with the
  trims off). ``top_random_s3`` in Verilator draws the same configuration
  with other noise and reaches 762.7 mV after the first step. Neither the
  standing error after a step that the linear loop answers alone nor the
  handback of an all-on that found no load change has been fixed.

Short pulse after an unplanned takeover
  In Verilator, ``top_xs_trim_mirror`` (all eight phases switching at 48 A,
  then the owner dies) shows a high pulse of 2 cycles on channel 3 at
  1,918.3 us, below ``min_on``, which ``tk_xs_checker`` reports. A trace of
  the new owner shows the cause. The new owner starts its ramp at 1,879 us
  from a sensed output of about 440 mV, and 39 us into the ramp (51 us
  after its claim) the total current reaches 1,455 LSB against
  ``oc_total_limit`` of 1,440 (72 A) for ``oc_total_count`` samples in a
  row. Protection raises OC_TOTAL and ``shutdown``, which cuts the pulse
  that channel 3 had started a cycle earlier and starts a hiccup. The guard
  lists ``shutdown`` as a cut cause (DPWM part, Output guard), so the design
  keeps its specification, but ``tk_xs_checker`` counts only a released pad,
  lost bias or lost ready as a cut and reports a runt. In the simulator the
  same run peaks at 1,443 LSB for two samples and does not trip. The
  weakness is therefore the small margin between the recovery ramp after an
  unplanned takeover at 48 A and the total current limit, for which the
  specification gives no figure.

Mutants without a killing test
  One row of ``dv/mutants/mutants.tsv`` survives and is listed with its
  reason: M100, whose backward wrap of the armed standby's release count no
  planned handover reaches at the specified clock difference. Fourteen rows
  are proved equivalent with eqy, and M039 is waived as equivalent by
  reasoning. Rows M001 to M007 were drawn from a biased random source and
  stay by the table's rule.

Features not finished
---------------------

* Line and branch coverage (``make coverage``) is not in CI. Its run on
  this revision measured 98.9 % of the lines and 97.7 % of the branches with
  every cover point hit, but 11 tests that pass in the simulator failed in
  Verilator (doc/coverage.rst). Seven were testbench or checker faults and
  pass now. The other four are listed in ``dv/known_issues_verilator.txt``:
  three miss the 10 % share spread after a retirement by 1.4 to 2.1 points
  with Verilator's noise draws, and in one a lone restart with two retired
  phases into 34.5 A gives no power-good in 1,500 us, likely the start under
  load on fewer phases (``top_startup_load_36a_n4``). None is traced in
  full.
* The ownership proof is bounded to 40 cycles in ``make formal``. In
  ``make formal-long`` the 170-cycle check that holds a complete planned
  handover with its reclaim stopped at its 40-minute limit after cycle 120
  without a counterexample, and PDR found no invariant, so both are
  undecided. The late-sample task passes to 100 cycles. The fault event
  path proof is bounded to 24 cycles (doc/formal.rst).
* A phase fault in the takeover cycle is taken only on a channel whose own
  role in that cycle is neither OFF nor RETIRED. A fault on a channel that
  is OFF in the standby but powered in the image is not taken at the
  takeover, and no test or proof covers that case.
* RETIRED roles are lost on a reset of a controller that has no twin to take
  them from, and the fault log with them. The host must write the failed
  phases into ``RETIRE`` before it enables the rail again, otherwise the
  phase is driven until its detector retires it again.

Weaknesses with no failing test
-------------------------------

Cross-strap
  * A retirement decided in the cycle in which the owner decides to drop in
    a planned handover is lost with the pending RETIRE frame.
  * If the armed standby dies right after its claim, the stages are undriven
    until the old owner's reclaim, 3.5 us with the reset fields and up to 352
    cycles at the longest drop limit.
  * At a cancel after a long stop several channels can start in the same
    cycle, and a channel whose duty stays at ``on_max`` stays late in every
    later period. The input-current effect was not examined.
  * A standby that withdraws too late to stop the drop takes over with its
    newly committed settings, off the old owner's schedule if the period
    changed.
  * The owner disarms its transient path from the OFFER to the drop or the
    cancel, so a 12 A to 36 A step in that window gets the linear loop alone
    (774.8 mV in a traced case). The standby's tracked loop follows no
    override of the owner, so a handback just before the OFFER leaves the
    two loop words apart by the handback's step until a later set.
  * A standby carries its own ADC offset into its x0 over one set time
    (about 14 duty LSB per LSB of offset at bank 0), which the testbench's
    identical ADCs never show.
  * In a planned handover the channel whose start falls into the drive gap
    takes its delayed pulse from the standby's last loop update and trim.
  * The random two-controller tests judge the rail against a figure only
    where the specification gives one, and their event draws depend on the
    order of the testbench's processes. The specification states no bit
    error rate for the link, and the tests use 1,000 flips per million bit
    times.
  * A stuck or open phase that a new or restarted owner wakes meets the
    bound of the redundancy part (Reset) after the event that starts its
    count, but for an open phase the specification gives no figure for how
    late that event can come after the first pulse. In ``make test`` the
    open phase lost its bias 3,681 to 3,870 cycles after its first pulse at
    12 A after a takeover (``top_xs_retire_twin_open_12a_2us``,
    ``_12a_10us``), because the loop's recovery from the ramp took the other
    phases below ``open_current`` for several periods, and 5,783 cycles at
    48 A (``_48a_10us``), because the channel's duty word fell below
    ``open_duty`` while the ramp from the measured output backed off near
    the overcurrent limit. A lone restart adds the diode emulation of its
    up-ramp, and there the phase lost its bias 3,681 to 8,098 cycles after
    its first pulse (``top_xs_lone_reset_forget_stuck``,
    ``_forget_open_small``, ``top_xs_random_7``, ``top_xs_random_forget_1``).
    The longest is a restart into 42 A whose ramp is paced by the output
    (sequencer part, Ramp under load), where the count started 6,466 cycles
    after the first pulse.

Transient path and loop
  * The transient detector is disarmed while ``pgood`` is low and for the
    64-sample rearm window after it, so a load release about 120 us after a
    load-on of 48 A started no blank and overshot by 37.7 mV
    (``top_verify_trans_release_48``, no limit).
  * The start-up tests turn the transient path off after power-good, because
    it cannot tell their slower load steps from the 12 A to 36 A step, so an
    override during their interleave and clock-enable windows is not
    covered.
  * ``span_thr`` 2, the level-crossing start, the turn rule and the handback
    limits (64 duty LSB above and 48 below the earlier mean) were chosen on
    the cases they fix, and the balance trims' doubled gain for the first 128 regulated
    periods likewise. Several figures sit within 1 to 2 mV or a few percent
    of their limits.
  * The share spread after an open phase or a pinned sensor at 2 A per phase
    depends on a blank that the tests' set-up release starts earlier.
  * The reference feed-forward runs only in CCM, so a ramp ends with its
    charging current on the proportional path (846.2 and 737.7 mV at the ends
    of the margin slews, 811.4 mV after tracking is released, in traced runs
    with no limit). A pre-biased start at 860 mV under 20 A dips to 765 mV.
  * The ramp backs off on the filtered total current, which lags the phase
    currents. In probes of the sequencer the filtered total peaked in RAMP at
    64.8 A in ``top_startup_load_48a``, 66.1 A in
    ``top_xs_retire_twin_short_48a_50us_fresh`` and 69.2 A in the takeover
    ramp of ``top_xs_death_48a``, against the 72 A limit. The takeover ramp
    was paced from its start before this revision too and peaks at the same
    value, 46 us into the ramp, and its margin was not traced further.
  * The OV discharge of an output parked above the threshold runs down to
    512 mV or to its time limit, and the lowest phase current in it was
    -10.87 A against the -11.03 A bound.

Detectors
  * A sensor is judged from its own samples, so one stuck near zero reports
    OPEN and one stuck above the per-phase limit reports SHORT. Frozen-sensor
    and open-phase detection need another ACTIVE phase. With ``stuck_en``
    cleared a sensor pinned at -512 is cut every period and never retired.
  * The detector override tests cover all-ons of one period only.
  * The total takes an average over ``oc_phase_limit`` at the limit while
    any ACTIVE average is under it. In a short of the output with one
    sensor stuck low or open, the other phases then count at most
    ``oc_phase_limit`` each, which with the reset fields stays under
    ``oc_total_limit`` (5 x 280 = 1,400 against 1,440 in the large build,
    2 x 280 = 560 against 720 in the small build), so undervoltage rather
    than OC_TOTAL starts the hiccup. No test runs this double fault.

Voting and pins
  * The pin flops decide ready from the synchronizers' first flops, so the
    path from the first synchronizer stage through the gate to the pin flop
    has one cycle less that logic's delay to resolve a metastable sample.
    The layout must keep that path short.
  * The DPWM's offset table and walk, each channel's offset accumulator and
    start value, and the rounded sample corrections are not voted. An upset
    there can move one channel's period starts by up to 128 counts for at
    most 3,051 cycles (``dpwm_upset_table``, ``dpwm_upset_place``), or set
    one duty register up to 64 LSB off until the next update, at most 16
    cycles later (``dpwm_upset_mixer``). A flipped offset accumulator bit also leaves the
    offset fraction's carry pattern in another phase for good, so single
    period starts then differ by one count from those of a controller
    without the upset, with the same mean.

Testbench
  * The top-level model checker reads the balance trims and the DPWM sample
    correction from the design. The correction is predicted only in the DPWM
    testbench (``dpwm_equalize``).
  * Verilator counts no hit on a function arm that ends in ``return``.
  * The testbench tops force the reset synchronizer's flop high until
    ``rst_n`` falls, so that Verilator sees a reset edge.
  * A commit in the first cycles after a short reset of a lone controller
    read ``commit_error`` as X in two random two-controller draws on an
    earlier revision. On this revision the same seeds draw other events, and
    the cause was not found.
