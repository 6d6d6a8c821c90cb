Known issues
============

This is the detail behind the short list in the README. Each failing check
of a test is listed in ``dv/known_issues.txt`` with its limit, how far the
failure is excused and the reason. ``make test`` excuses a failed test only
when every check that failed in it is listed and within its bound, and any
other failed check, assertion, time-out or build error still fails the
target.
Verilator-only failures are in ``dv/known_issues_verilator.txt``, failing
proofs in ``dv/formal/known_failures.txt`` and surviving mutants in
``dv/known_issues.txt`` too. Each item below gives the cause as far as it is
known and the test that shows it, or the reason why there is none.

Failing tests and missed figures
--------------------------------

Planned handover, first duty of the new owner
  The handover keeps the rail inside ±1 % and loses no pulse, and at 12 to
  48 A and in the small build the new owner's first duty word is within 1
  duty LSB of the old owner's last. At 1 A (``top_xs_handover_1a``, 36 LSB)
  and with eight phases at 1,000 ppm (``top_xs_handover_n8_drift``, 39 LSB)
  it misses the 24 LSB that the tests allow. The standby's compensator word
  equals the owner's at the release, and the step is the loop's answer to
  the rail's move in the drive gap. Whether the rail crosses an ADC code
  there depends on small differences in the phases' state:
  ``top_xs_handover_after_swap`` passes at 19 LSB, and gave 1 to 40 LSB in
  probes whose only change was the balance trims' path after the swap
  450 us before the handover. ``top_xs_handover_load_step`` misses the same limit by 34 LSB,
  because the longer mirror sets now place its load step just before the
  OFFER.

Start on four phases into 48 A
  ``top_startup_load_48a_n4`` starts four phases into 48 A, 12 A per phase
  against the 9 A stage rating that ``oc_total_limit`` sums. Every phase
  runs into ``oc_phase_limit`` pulse by pulse, so the integrator holds
  (voltage loop part, Compensator) and the four phases cannot carry the
  load and the ramp's charging current. The paced ramp stalls with the
  output near 764 mV, the stall limit ends RAMP, and UV trips in REGULATE
  and starts a hiccup. The restarts at the test's later loads of 2, 16 and
  32 A regulate. The same start into 36 A (``top_startup_load_36a_n4``)
  passes.

Shares after a spare joins
  The share spread 500 us after a retirement misses 10 % in
  ``top_fault_open_24a_r13_small`` (10.41 %), ``top_detect_stuck_6a_small``
  (10.66 %), ``top_xs_retire_twin_open_12a_50us_lost`` (11.2 %) and, with
  1 to 1.5 mV rms of ADC noise, ``top_fault_open_24a_noise_r1_small``,
  ``_r9_small`` and ``_r11_small`` (15.53, 16.56 and 10.66 %) and the port
  cases ``top_case_fault_short_full_noise_small_s465`` and
  ``_short_lead_noise_small_s470`` (10.04 and 10.30 %). The spare joins near
  0 A and reaches its share with the phase's L/R time constant, about
  75 us. The trim integrators learn from that rise, so the spare's trim runs
  up to about +3.5 duty LSB within 120 us while the others go negative, the
  spare then overshoots its share, and the trims are still unwinding when
  the window is taken. ADC noise only moves where the join lands. At 2 A
  per phase one duty LSB of trim also moves a phase by about a quarter of
  its share, so the trims' whole-LSB output leaves those cases up to about
  12 % apart depending on where each integrator stands.

  Holding every trim for 64 periods after a join (about 150 us, two time
  constants) brought all of these inside 10 % except
  ``top_fault_open_24a_noise_r1_small`` (12.47 %), but it moved
  ``top_xs_handover_after_swap`` from 19 to 40 duty LSB against its 24, and
  holds of 32, 48 and 96 periods gave 1, 35 and 35 LSB there, while 32
  periods let three share cases fail. It is not in the design, because a
  passing test would fail with it. A fourfold trim gain after the hold
  moved five passing fault cases to 10.2 to 11.7 %, and a trim output that
  carries its cut-off fraction into the next period moved small-build 24 A
  dips across 776 mV.

Phase failures in the small build
  Of the 156 small-build fault and detector tests (``make test``), 18 miss
  a limit on the reset bank 1, and 146 of the 147 large-build cases pass.
  The rail reaches 824.57 mV in one small-build case and falls to 773.23 to
  775.90 mV in seven at 24 A. Seven miss the share spread (see Shares after
  a spare joins), and three dip further with ADC noise in the step (see
  Phase faults in the step with ADC noise). The faults are an open phase, a
  shorted low or high side and a frozen or pinned sensor at 24 A or in the
  6 A to 18 A step, with 2 to 4 mOhm per phase drawn per channel.

  The overshoot comes from an all-on that the failing phase's own dip
  starts before the retirement. In ``top_detect_open_24a_small_ch0`` the
  handback loads x0 with 569 where it held 512, because the transient path
  cannot tell the dip from a load step. The open phase stays ACTIVE for
  1,944 cycles until it is retired, and since it is never cut, the
  integrator's current-limit hold (voltage loop part, Compensator) does not
  apply and x0 rises to 582. It holds there while the two remaining phases
  are cut, and once the spare takes its share bank 1 removes the surplus
  at about 0.25 duty LSB per sample, so the output peaks at 824.57 mV.
  A follow-up all-on (transient part, Detection) hands such an answer back
  when the phase is lost after the handback and the error climbs to the
  follow-up level, which took ``top_detect_short_low_24a_small`` from
  824.11 to 815.78 mV. Here the error reaches the level of 8 only before
  the retirement, with a span of 1, and falls after it, so no follow-up
  starts.

  The dips come before the spare's current arrives, and the pulse-by-pulse
  limit takes part in them. At 24 A two phases carry 12 A each with about
  7.6 A of ripple, so their peaks pass the reset ``oc_phase_limit`` of
  14 A and the DPWM cuts their pulses. In
  ``top_fault_short_low_24a_r11_small`` and
  ``top_fault_open_24a_noise_r3_small`` (774.31 mV) both remaining phases
  are cut in every period from about 2 us after the retirement until the
  spare's current arrives, and together they carry about 22.5 A against
  the 24 A load, so the rail falls for the 13 us that the spare's stage
  needs (ready 10 us after bias) whatever the loop does. With
  ``oc_phase_limit`` forced to 400 in probes, the dips of
  ``top_fault_short_lead25_small``, ``_lead26_small``,
  ``top_fault_short_low_24a_r11_small``, ``_r78_small``,
  ``top_fault_short_low_step_r13_small`` and
  ``top_sweep_fault_short_lead_small_s300`` reached 775.87 to 786.28 mV,
  but ``_r11_small`` and the noisy open phase then overshot to 832.1 and
  825.4 mV, because the integrator's hold at the limit no longer applied.
  The rest of each dip is the loop's answer. A shorted low side sinks
  current until its retirement, so the rail is already 14 mV low then. A
  shorted high side leaves the rail about 8 mV high, and after the
  transient path's handback the loop cuts the duty to about 350, so the
  two remaining phases fall to 9 A together before bank 1 brings them
  back. Raising x0 at the retirement by the retired phase's share of the
  duty (about 11 duty LSB) moved ``_lead25_small`` only to 773.89 mV and
  ``_r11_small`` to 775.02 mV, and clearing the branch states with it gave
  773.06 mV. The spare cannot switch earlier, because spares are unbiased
  until the retirement (cold spares).

  Bank 0 and faster bank 1 designs were tried before the hold existed. With
  ``CTRL.bank_sel`` 0 thirteen runs of 62 failed as well (peaks up to
  827.98 mV and dips to 773.31 mV), and bank 1 designs with the double
  zero at 10 or 12 kHz and the same 30 kHz crossover failed in eight each,
  among them cases that passed, and the 12 kHz design raised the first duty
  step of ``top_xs_handover_small`` from 0 to 38 LSB. Bank 1 is therefore
  unchanged.

Repeated high-side shorts
  ``top_fault_short_lead15_repeat_small`` shorts a high side 15 cycles
  before its period start thirty times on one rail. It peaks at 822.56 mV,
  and in eighteen draws of the same case (``+seed`` and
  ``+phase_mohm_seed`` 1 to 18) the peaks were 812.6 to 822.6 mV, the
  lowest output 771.0 to 774.8 mV, and two draws (14 and 15) left the
  shares 10.06 and 10.13 % apart after one of their faults. A peak
  over 824 mV about 49 us after a SHORT retirement, as the ports have shown
  on another draw, was not reproduced. The traced peaks come from the creep
  on the two remaining phases after the retirement. It crosses
  ``level_thr`` about 7 us later and starts an all-on, and although the
  handback after a lost phase keeps no answer above the earlier mean, that
  mean already holds the loop's answer to the creep (574 over an integrator
  of 513 in fault 4 of seed 7). The surplus stays in the integrator until
  the spare has joined. Two changes of the transient path were tried on
  four draws. A handback after a lost phase from the earlier mean taken
  when the phase was lost brought the peaks to 812.4 to 813.2 mV, but the
  lowest output fell from 771.0 to 774.2 mV to 769.8 to 774.8 mV. A span
  test one higher after a lost phase brought the peaks to 812.4 to 813.3
  mV, but ``top_detect_short_step_small`` then fell to 766.38 mV, because
  its retirement in the step comes at a settled error. Neither is in the
  design.

  The port cases ``top_case_short_repeat_*`` short 15 high sides 12 to 27
  cycles before a period start on one rail, each channel cleared back to
  SPARE before the next. In the large build the fifteenth fault of
  ``top_case_short_repeat_s482`` (channel 5, 23 cycles) dips to 775.81 mV
  after its retirement, while the other fourteen stay in the band. Not
  traced.

Phase faults in the step with ADC noise, small build
  With 1.0 to 1.4 mV rms of noise on the ADC's input, an open phase, a
  shorted low side and a shorted high side half-way through the 6 A to
  18 A step dip to 765.77, 762.81 and 766.71 mV against 776 mV
  (``top_case_fault_open_step_noise_small_s462``,
  ``_short_low_step_noise_small_s464`` and ``_short_step_noise_small_s466``).
  The same draws without the fault dipped to 776.5 to 777.4 mV in a probe,
  and with the fault but without the noise to 780.5 to 785.9 mV, so the
  noise takes about 9 mV of the step's margin. Noise also breaks the turn
  test of the follow-up all-on (transient part, Detection), so it does not
  start in these cases. With noise, every large-build fault, every
  small-build fault at 24 A other than the share cases above, and a frozen
  sensor in the small build's step stay in the band. Not traced further.

Slow starts in diode emulation
  A start in diode emulation preloads half the pre-bias duty (sequencer
  part, Pre-bias start). At 8 mV per microsecond and 0.1 A every start from
  680 to 775 mV peaks at or below 800.1 mV in both builds
  (``top_prebias_near_680`` to ``_775`` and their ``_small`` twins), and at
  2 mV per microsecond (``ramp_div`` 40) the start from 740 mV peaks at
  799.5 mV (``top_prebias_near_740_div40``) and 797.9 mV in the small build.
  At the reset rate of 0.8 mV per microsecond one weakness remains in the
  large build.

  ``top_prebias_near_770_div100`` peaks at 810.15 mV. Half the pre-bias duty
  still gives each of the six phases about a quarter of its ripple, about
  5 A in all, against the 2.4 A that this ramp charges into 3 mF, so the
  output runs ahead of the reference and diode emulation cannot pull it
  back. In probes on one draw, starts from 760 to 775 mV peaked at 810.1 to
  811.1 mV. A quarter of the pre-bias duty kept them at 800.9 mV, but the
  starts at 8 mV per microsecond from 740 to 775 mV then tripped UV after
  REGULATE turned CCM on. Those probes ran before the end of diode emulation
  took the CCM word (sequencer part, End of diode emulation) and were not
  repeated. The small build's three phases stay behind the ramp (799.1 mV).

Starts in diode emulation on one phase
  A start from 0 V on one phase at 1 A and ``ramp_div`` 40 peaks at
  811.85 mV in the large build (``top_one_phase_start_0v``) and 804.37 mV in
  the small build. The port cases ``top_case_hiccup_restart_*``,
  ``top_case_hiccup_neg_p4`` and ``_p6`` show the same start at 809.7 to
  813.2 mV, and their restarts from 773.5 to 775.6 mV at 809.1 to
  810.4 mV. Hiccup restarts on one phase
  whose output has decayed below 776 mV start the same way. In
  ``top_one_phase_restarts`` the second of six restarts starts from 774 mV
  and peaks at 808.18 mV, while the five from 781 to 791 mV run in CCM and
  stay at or below 805.1 mV. One-phase starts from a pre-bias of 776 mV,
  whose sensed output falls below 776 mV before RAMP, peaked at 814.16 mV
  (large build, 0.8 A) and 812.34 mV (small build, 0.4 A) in probes, and a
  start on three phases at 2.4 A from 780 mV at the enable at 814.17 mV.
  These probes were not repeated with the current design.

  In a probe of ``top_one_phase_start_0v`` the phase conducted continuously
  for most of the up-ramp and carried about 7.6 A at its end, the load and
  the charging current. The integrator, which carries the up-ramp in diode
  emulation, ended the ramp with x0 at 480 duty LSB, and in regulation it
  settled at 453 to 465. It unwinds the difference, the duty of one phase's
  charging current, only with the output above the target. On six phases
  each carries a sixth of that current and the same rule leaves a sixth of
  the excess. Sending feed-forward steps in diode emulation while no phase
  reached zero current in the last period made the start worse in a probe
  (826.5 mV), because x0 already held the excess when the steps began, and
  the steps held the integrator. A second probe also preloaded the CCM word
  once a whole period of diode emulation had passed without zero current,
  and sent steps from then on. It brought this start to 805.8 mV and the
  restarts of ``top_one_phase_restarts`` to 805.2 mV or below, but it
  lifted ``top_startup_large`` to 812.0 mV, ``top_prebias_low`` to
  811.2 mV, ``top_start_small_p255`` to 821.0 mV and the small build's
  one-phase start to 810.0 mV, and ``top_light_start_div100`` ran into
  overvoltage at 880 mV. No mend is in the design.

Tracking fall near the negative current limit
  In ``top_tracking_falls_small_d12`` (3 A, six tracking falls of 8 to 19 mV
  in RAMP, 5 us apart) the fall of 19 mV pulls a phase to -10.23 A, past the
  10 A of the reset ``neg_limit``. Balance raises NEG_CURRENT and cuts the
  phase for the rest of its period, as it is meant to, and the test's check
  for fault events fails. The design without the feed-forward of falls
  reaches -10.19 A on the same draw, so the proportional path's answer to the
  error step is the likely cause. It was not traced further, and the
  specification gives no limit on the size of a tracking fall.
  The port sweep ``top_sweep_track_falls_small_s1`` (falls of 14, 16, 21,
  13, 21 and 9 mV) reaches -10.17 A the same way.

  Single falls of 150 and 300 mV in RAMP at 3 A (``top_tracking_fall150``,
  ``_fall300`` and their ``_small`` twins) meet the band after the rise to
  700 mV (696.95 to 701.76 mV), but all four raise NEG_CURRENT. The output
  is still discharging toward the lower reference when the rise starts, the
  loop sits on its low clamp, and a phase reaches -10.20 A (fall of 150 mV,
  large build) or -10.27 A (the other three) in a probe that logged the
  lowest phase current. Without the fold of the feed-forward at the clamp,
  the fall of 150 mV in the large build reached -9.38 A and raised no event,
  while the other three raised it as well (-10.06 to -10.27 A).

Long dead time on two phases
  ``top_random_small_s7`` draws two phases at period 223 with dead time 15
  and the trims off. Once the 12 A step turns the valley current positive,
  both dead times run at the diode drop and the rail needs D x (Vin + 1.4
  V) / Vin, about 19 more counts of on-time. The loop supplies them only at
  its integrator's rate, the error peaks at 40 LSB, the output crosses the
  707 mV UV threshold at 705 mV, and the 1 ms hiccup outlasts the test.
  Dead times up to 14 pass the same draw. The specification gives no limit
  on the dead time for this.

Random test at a low target
  ``top_random_uv_margin`` passes in the simulator (753.2 mV at most after
  the first step). The weakness it showed is not fixed. ADC noise on a
  standing error of 1 to 3 LSB after a step that the linear loop answered
  alone can start an all-on at a constant load, and its handback, which
  restarts the fast branches from zero, drives the total current over the
  load. ``top_random_s3`` showed it in Verilator on a draw that the random
  test no longer makes.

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

* Line and branch coverage (``make coverage``) is not in CI and was not run
  on this revision, nor was ``dv/known_issues_verilator.txt`` checked
  against it. Its last run measured 98.9 % of the lines and 97.7 % of the branches with
  every cover point hit, but 11 tests that pass in the simulator failed in
  Verilator (doc/coverage.rst). Seven were testbench or checker faults and
  pass now. The other four are listed in ``dv/known_issues_verilator.txt``:
  three miss the 10 % share spread after a retirement by 1.4 to 2.1 points
  with Verilator's noise draws, and in one a lone restart with two retired
  phases into 34.5 A gives no power-good in 1,500 us, likely the start under
  load on fewer phases (``top_startup_load_36a_n4``). None is traced in
  full.
* The ownership proof is bounded in ``make formal``, to 40 cycles without
  line delay and to 64 cycles with a delayed line. The long set in ``make
  formal-long`` no longer reaches the reclaim's confirm (cycle 180 against a
  depth of 170) or STOP (cycle 44 against a cover depth of 40) with the
  claim lengths for the delayed line, and was not run on this revision. The late-sample task passes to 100 cycles. The fault event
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
  * The claim holds for a shared-line delay of up to 100 ns only where a
    release never reaches a pad earlier than an assertion on the same path.
    The claim model checks every common lag from 0 to 7 cycles and the two
    extremes apart, not all 64 pairs, and its coarse clock phase needs an
    ID 0 pulse of 20 cycles where the one-clock rule gives 18. The rail's
    move over a handover drive gap of up to 18 cycles at 100 ns was not
    measured.
  * The heartbeat timeout of 19 us that a handing-over owner's frames need
    lengthens an unplanned takeover: the claim comes 14.7 to 14.8 us after
    the owner's death, and the dip at 48 A is 406.0 mV
    (``top_xs_death_48a``).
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
  * In pulse skipping any rising sample at ``skip_band`` plus the level
    starts an all-on, so about 3 LSB of ADC noise above the skip ripple could
    start a false one, which also brings every SHED phase back until the
    dwell sheds them again. The light-load tests run without ADC noise.
  * ``a_skip_event_starts_override`` could fire falsely if the detector is
    disarmed in the two cycles between an event in pulse skipping and its
    all-on showing (reasoning only).
  * The span waiver after a retirement depends on the sign of one sample
    (the last error above the band's centre), so ADC noise at a steady load
    could grant it and start an all-on on the creep after a lost phase,
    which raised the peaks of steady-load retirements by up to 17 mV when
    the waiver took every retirement (reasoning and a probe, not tested
    with noise).
  * A follow-up all-on starts in the rearm window when the error reaches
    the start of the last all-on plus ``level_thr``, a level chosen on the
    traced fault cases. The step alone peaks two LSB below it
    (``top_load_step``), and with a phase lost the span size is waived.
    ADC noise ends the window at its first fall, but a noisy run that
    never falls could still start a false follow-up. Only the random tests
    run it with ADC noise (reasoning and ``top_random_s5``).
  * After a low side shorted in the large build's step, the current that
    the follow-up all-on adds to answer the sinking phase shows as an
    overshoot once the phase is retired and its sink ends. The ten
    ``top_sweep_fault_short_low_step_*`` draws peak at 810.8 to 820.6 mV,
    where the four of them that ran before the follow-up peaked at 802.9 to
    807.8 mV.
  * The integrator holds at the current limit only while every ACTIVE phase
    is cut. A failing phase that stays ACTIVE and is never cut (an open
    phase before its retirement) keeps it free, which is why
    ``top_detect_open_24a_small_ch0`` still winds up to 582.

Sequencer
  * The back-off's phase total is built from averages rounded to the
    current LSB and can be off by up to 2^avg_shift + 1 LSB per phase. Only
    ``avg_shift`` 3 was tested.
  * The back-off's window count, window total and comparison are not voted,
    so an upset there can falsify the back-off for up to two windows.
  * A start whose output rises slower than the stall limit allows loses its
    pacing and back-off and may end in UV or OC_TOTAL (reasoning only).
  * Only lows of ``rail_en`` are filtered. A one-cycle high on an OFF,
    pin-enabled rail enters PREBIAS for a cycle and pulses ``ref_step``.
    ``top_upset_sync_rail_en`` runs with ``sw_en``, so it shows the
    synchronizer masking its upsets but not a pin-enabled rail riding
    through them.
  * The design does not enforce the host's limit on ``min_on`` (DPWM part,
    Configuration limits). Random draws above it left the ±1 % band and one
    reached 969 mV.
  * The OV discharge of an output parked above the threshold runs down to
    512 mV or to its time limit, and the lowest phase current in it was
    -10.87 A against the -11.03 A bound.
  * The CCM start leaves the dead time out of its preloads, which assumes
    the negative valley current of a light load. Above about 3.7 A per
    phase it errs low by 16 x ``dead_time`` duty LSB, which gives a dip
    rather than a rise. ``top_prebias_above_heavy`` passes, but starts near
    the target under load, other targets, margined targets and ramp rates
    other than ``ramp_div`` 10 and 100 were not probed.
  * Starts at or just above the target peak 1.40 to 1.46 mV above the
    output at the enable in the large build, against the 2 mV limit.
  * A start in diode emulation under load begins with half the duty that
    holds the output in CCM. In probes from 600 mV at 8 mV per microsecond
    with 5, 20 and 40 A the lowest output after the enable, sampled every
    0.5 us, was within 2.4 mV of that with the whole duty, but no test
    covers such a start.
  * Feed-forward steps of a tracking fall that are still being sent when a
    preload or a mirror load writes the loop are added after it or dropped
    (reasoning only).
  * A channel whose start value comes up in the first five cycles after
    ``run`` rises lets it pass and has its first pulse one period later,
    after the loop and the ramp of a start in CCM are released. On one phase
    that is the only phase, and the catch-up hold of the integrator then
    carries the start. A channel whose first period starts in the sixth
    cycle and whose offset fraction shortens its next period by a count
    would read the half preload twice (reasoning only, not seen in the
    tests).
  * The catch-up hold ends after four hold times in a row (1,024 cycles)
    without a new lowest error. The count of four was set on one-phase
    probes, where a phase still building its current left the output flat
    for about 6 us. No start in CCM under a heavy load, where the
    proportional path alone stops short of the reference, was run, so the
    extra 12.8 us of integrator hold there is untested. A load step that
    comes while the hold is on is answered without the integrator until
    the output reaches the reference or stops gaining (reasoning only).
  * The end of diode emulation takes the CCM word only when x0 is below half
    of it. The half has a physical reason (a phase then carries less than a
    quarter of its boundary current) but is not a measured boundary, and an
    end of diode emulation with x0 between half and the whole CCM word keeps
    the loop's own word. No case that trips there was searched for, and no
    test starts under a heavy load at the reset ramp rate. The flop that
    holds the compare of x0 with the half is refreshed every cycle but not
    voted, so an upset in the cycle that ends diode emulation could give or
    withhold the preload once (reasoning only).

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
  * A short whose current has already clipped at 511 by its first counting
    sample is retired as STUCK by the pinned rule, which the samples cannot
    tell from a pinned sensor. It was not seen in the unit sweeps at 6 to
    16 A.
  * The short count holds through a pulse and a clipped sample continues
    it, so one upset in the last off sample before a pulse during an output
    short can complete the count of a healthy phase (reasoning only).
  * A short that overlaps an all-on is decided after the all-on ends, up to
    130 cycles after the short in the unit probes.
  * Coefficient bank 0 keeps 15.5 degrees of phase margin on one phase and
    29.9 on two, and in the closed-loop model it settles 119 to 128 us after
    a step on one phase. In a probe an open phase on channel 2 in the small
    build's 6 A to 18 A step was retired 2,027 cycles after the fault
    against the 1,966-cycle bound.

Voting and pins
  * The microsecond tick comes from a single flop behind the voted
    prescaler, so an upset of that flop adds or drops one tick in every
    microsecond timer.
  * Every register's asynchronous clear comes from the voter of the reset
    synchronizer's three copies. The voter cannot pulse, but synthesis
    warns on every register and the equivalence check runs with its control
    rule off (tools/README.rst).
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
  * The handback model of the transient tests (``top_transient*``) does not
    model a follow-up all-on. None of these fault-free steps starts one, and
    the follow-up's handback is checked only in ``trans_follow``.
  * The top-level model checker reads the balance trims and the DPWM sample
    correction from the design. The correction is predicted only in the DPWM
    testbench (``dpwm_equalize``).
  * Verilator counts no hit on a function arm that ends in ``return``.
  * The testbench tops force the output flops of the reset synchronizer's
    three copies high until ``rst_n`` falls, so that Verilator sees a reset
    edge.
  * A commit in the first cycles after a short reset of a lone controller
    read ``commit_error`` as X in two random two-controller draws on an
    earlier revision. On this revision the same seeds draw other events, and
    the cause was not found.
