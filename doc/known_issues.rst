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
  The heartbeat timeout's reset value went from 15 to 16 us, which the
  14-byte mirror frames need, and a lone controller now listens 1 us longer
  before it claims. That moves every later event to another point of the
  switching period, and five small-build tests that passed before fail.
  ``top_detect_stuck_high_24a_small`` shows a gap in the specification: a
  sensor stuck at 400 (above ``oc_phase_limit``, below full scale) adds a
  phantom 20 A to the total, which reaches the total overcurrent limit and
  starts a hiccup in the one whole period whose minimum-duty verdict would
  retire the phase. That period is left to protection, so the phase is
  retired only by the overcurrent persistence after 1,710 cycles and the
  1 ms hiccup outlasts the test. The balance part's promise that one bad
  sensor cannot start a hiccup before its retirement holds only for
  full-scale samples. Holding a channel's average on samples over the limit
  closes this case but breaks the reset and full-scale unit cases, so no
  rule has been chosen yet. ``top_detect_stuck_6a_small`` and
  ``top_detect_short_low_6a_small`` miss the 10 % share spread by 0.7 and
  0.2 points, ``top_detect_short_low_24a_small`` peaks at 830.2 mV against
  824 mV and ``top_transient_small_6_to_18`` settles in 33.2 us against
  25 us, with a deeper undershoot from another loop state before the step.
  These four were not traced further.

Re-detection time after a takeover or a lone restart
  An open phase or a stuck sensor that a new or restarted owner wakes is
  retired again 3,490 to 8,100 cycles after its first pulse
  (``top_xs_retire_twin_open_12a_2us``, ``_12a_10us``, ``_48a_10us``,
  ``top_xs_lone_reset_forget_stuck``, ``_forget_open_small``,
  ``top_xs_random_7``, ``top_xs_random_forget_1``). These tests check the
  1,850 cycles that an earlier text of the redundancy part gave. The
  specification now gives no figure for a phase that a new owner wakes,
  because the counts start only in regular periods after the join ramp. The
  two random tests went from 5,988 to 8,100 cycles when their restart into
  42 A became paced by the output (sequencer part, Ramp under load).

Small-build swap dip with the longer heartbeat timeout
  ``top_retire_mask_last_spare_small`` reaches 775.9 mV against the 776 mV
  edge of the ±3 % band. The heartbeat timeout's reset value of 16 us, which
  the 14-byte mirror frames need, moves the fault to another point of the
  switching period, and the same dip follows from that value alone.

Random test at a low target
  ``top_random_uv_margin`` keeps Verilator's seed-3 draw (3 phases, 751 mV,
  a first step to 19 A) with the reset OV and UV thresholds, which the host
  rule of 90 % of the target does not allow. It trips UV in Verilator and in
  the simulator with seed 5. With the thresholds from the rule
  (``top_random_s3``) it passes in the simulator and leaves the ±1 % band by
  1.1 mV in Verilator. With ADC noise or the balance trims off the draw stays
  inside the band, and the cause in the loop has not been found.

DPWM dither after a short shed
  ``dpwm_n_change_randcfg_small`` shows a channel shed for less than a period
  and back to ACTIVE whose later pulse widths fit a dither accumulator that
  did not move at its first period start, against `On-time and dither` of the
  DPWM part. The widths differ by one count. The testbench model follows the
  specification, so the DPWM is wrong, and the cause has not been found.

Mutants without a killing test
  19 rows of ``dv/mutants/mutants.tsv`` survive and are listed with their
  reasons: undefined bits of reset words and data registers loaded in every
  cycle (likely equivalent, not proved), three rows that change only a
  comment, cross-strap re-alignment rows that no passing test reaches, and
  five rows not analysed. M039 is waived as equivalent by reasoning. Rows
  M001 to M007 were drawn from a biased random source and stay by the
  table's rule.

Features not finished
---------------------

* Line and branch coverage (``make coverage``) is not in CI and was not run
  on this revision. Its last run, on an earlier revision, measured 98.9 % of
  the lines and 97.7 % of the branches (doc/coverage.rst).
* The ownership proof is bounded to 40 cycles in ``make formal`` and to 100
  cycles in ``make formal-long``, which reaches a planned handover and its
  drop but not the reclaim, and the long set was run only on the RTL before
  the stop-span drop limit. Neither converged as a full proof. The fault
  event path proof is bounded to 24 cycles (doc/formal.rst).
  ``drive_gate_fault`` finds that a phase fault in the takeover cycle is
  replaced by the mirrored role, so the channel can switch in the next
  cycle, and a one-cycle fault there is never retired.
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

Transient path and loop
  * The transient detector is disarmed while ``pgood`` is low and for the
    64-sample rearm window after it, so a load release about 120 us after a
    load-on of 48 A started no blank and overshot by 37.7 mV
    (``top_verify_trans_release_48``, no limit).
  * The start-up tests turn the transient path off after power-good, because
    it cannot tell their slower load steps from the 12 A to 36 A step, so an
    override during their interleave and clock-enable windows is not
    covered.
  * ``span_thr`` 2, the level-crossing start and the handback limits (64 duty
    LSB above and 48 below the earlier mean) were chosen on the cases they
    fix, and the balance trims' doubled gain for the first 128 regulated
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

Voting and pins
  * The pin flops decide ready from the synchronizers' first flops, so the
    path from the first synchronizer stage through the gate to the pin flop
    has one cycle less that logic's delay to resolve a metastable sample.
    The layout must keep that path short.
  * ``pm_all_role`` is a plain register copy of the voted roles. An upset
    in it closes the channel's internal gate, and the guard cuts the pulse a
    cycle later.
  * The DPWM's offset table, rounded sample corrections and offset fraction
    accumulators are not voted, so single period starts can differ by one
    count until the next scrub pass.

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
