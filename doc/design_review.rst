Design review
=============

The plan was reviewed against the requirements before design work, by
working concrete cases through it (R1 to R12). A second reading of the plan
added six more cases (S1 to S6). Each row gives the failing case, its
severity, the fix now in the design, and the test or run that covers it.
Tests are named as in the ``tests.txt`` files and run by ``make test``, and
the models by ``make model``.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A planned handover releases the line in mid-pulse and the standby's
       free-running counters wait up to a period, so the rail dips 29 to 37 mV
     - high
     - The token offer carries the owner's counter phase and release instant,
       the owner releases after its running pulses and the armed standby
       resumes on the owner's schedule
     - ``model/ownership.m`` checks the protocol. No test yet, because the
       cross-strap unit is not built (known issue)
   * - R2
     - Heartbeats 26 us apart force a timeout longer than the 3 mF output can
       hold 48 A, and resuming a collapsed rail from the mirror saturates the
       loop
     - high
     - Any valid OWNER frame is a heartbeat, mirror frames carry at most eight
       payload bytes, and the standby resumes from the mirror only inside the
       power-good window
     - ``model/ownership.m``. No test yet, because the cross-strap unit is not
       built (known issue)
   * - R3
     - At a cold start the step from the 512 mV pre-bias reference to 2 mV
       passes the spike filter as a 510 mV error, and every restart trips
       overcurrent
     - high
     - A reference step larger than a ramp step makes the loop discard the
       settling samples and reseed its filters from the first sample against
       the new reference
     - ``vloop_reseed``, ``seq_reseed``, ``seq_start_0v``,
       ``top_startup_large``, ``top_restart_zero``, ``top_restart_prebias``
   * - R4
     - A pre-bias above target decays only through the load in diode
       emulation, and the late switch to CCM sinks hard
     - medium
     - Up-ramps stay in diode emulation, down-ramps run in CCM from the start
       with the negative current limit on every phase
     - ``seq_prebias_400``, ``seq_prebias_860``, ``top_prebias_low``,
       ``top_prebias_high``, ``top_prebias_high_heavy``
   * - R5
     - A 4-bit reciprocal of N puts six phases at 36-count steps, and rounded
       offsets leave five and seven phases up to 0.43 count off
     - high
     - 1/N with 16 fractional bits, four fractional offset bits placed through
       the sigma-delta carry
     - ``dpwm_offsets``, ``dpwm_offsets_small``, ``top_interleave_n1`` to
       ``top_interleave_n8``, ``top_interleave_n7_p160``, ``top_n_change``
   * - R6
     - A delayed commit also takes shadow writes made after it
     - medium
     - Shadow writes wait while a commit is pending, and a status bit shows
       the pending commit
     - ``cfg_commit_atomic``, ``cfg_commit_busy``, ``top_commit_atomic``
   * - R7
     - Direct form I with 18-bit coefficients misses the integral gain near
       z = 1 by up to 2 %
     - high
     - Parallel form with an exact integrator and per-branch shifts
     - ``comp_lfilter_bank0``, ``comp_lfilter_bank1``,
       ``vloop_open_loop_bank0``, and the direct-form row of the sizing table
       (``make sweep``)
   * - R8
     - Integrator history held as the rounded duty makes a 12 mV dead zone
     - high
     - States keep ten fractional bits below the duty LSB and only the mixer's
       copy is rounded, with conditional integration
     - ``comp_rounding``, ``comp_clamp``, ``vloop_clamp``
   * - R9
     - Ready rising late in a joining spare's on-interval lets a 25 ns runt
       through the gate, and shedding and handover cut pulses the same way
     - high
     - Role changes that start or stop switching take effect at the channel's
       period start, ahead of the guard
     - ``dpwm_roles``, ``dpwm_cuts``, ``dpwm_n_change``, ``top_n_change``,
       ``top_spare_swap``. The handover part waits for the cross-strap unit
   * - R10
     - A second phase fault during a swap waits behind it while the shorted
       phase keeps switching
     - high
     - Every faulted channel is retired at once, waking and joining ones
       included, and only spare wake-ups queue
     - ``pm_retire_waking_joining_large``, ``pm_two_faults_large``,
       ``top_spare_swap_second_fault``, ``top_spare_swap_joining_fault``,
       ``top_ready_timeout``
   * - R11
     - The OV low-side hold has no current or time bound, and OV in PREBIAS
       never ends
     - high
     - A per-phase negative current limit, an OV hold time that ends in a
       counted hiccup, and OV with nothing switching counted as a failed
       start
     - ``protect_ov``, ``protect_ov_start_fail``, ``dpwm_overrides``,
       ``top_ov_ccm``, ``top_ov_ccm_hold_timeout``, ``top_ov_skip``,
       ``top_ov_prebias``
   * - R12
     - An upset in an unvoted timer retires a healthy spare
     - high
     - Every counter, timer and queue that decides a transition is voted with
       its state, and so are the DPWM counters and guard state
     - ``pm_upset_large``, ``seq_upset``, ``protect_upset``,
       ``dpwm_upset_counter``, ``trans_upset``, ``cfg_tmr``,
       ``top_upset_voted``, ``top_upset_voted_swap_small`` (the failing case
       itself), ``top_upset_voted_hiccup``. The heartbeat and holdoff timers
       wait for the cross-strap unit

Cases of the second reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An upset in an unprotected shadow register is committed later as
       valid configuration with fresh check bits
     - high
     - Shadow registers are SECDED words in the scrub walk, and the commit
       corrects each word as it copies it
     - ``cfg_upset``, ``cfg_scrub_race``, ``scrub_walk``,
       ``top_upset_secded``
   * - S2
     - One upset in the drive-line or a ready synchronizer lets an armed
       standby claim while the owner drives, or cuts a pulse behind the guard
     - high
     - Stage ready and the drive line pass through voted synchronizers, and an
       armed standby needs several consecutive released samples before it
       claims
     - ``lib_sync``, ``top_upset_sync``, ``top_upset_sync_swap``. The
       armed-standby rule is in ``model/ownership.m``, and its RTL test waits
       for the cross-strap unit
   * - S3
     - After the owner dies the stages lose bias, the standby retires every
       mirrored phase on ready loss and loses the rail
     - high
     - Ready faults are ignored while not owner, and after an unplanned claim
       every mirrored switching channel passes through WAKING
     - Rule in the specification. Not built yet (cross-strap unit)
   * - S4
     - A phase retired just before a planned handover is driven again by the
       new owner from a stale mirror
     - high
     - The owner cancels the handover when roles, sequencer state or faults
       differ from what the standby last acknowledged, and an OWNER frame
       disarms the standby
     - Rule in the specification and in ``model/ownership.m``. Not built yet
       (cross-strap unit)
   * - S5
     - Losing the only active phase at light load leaves N at 0 while healthy
       phases are shed, and no phase is ever added back
     - high
     - A retirement that would leave N at 0 makes the lowest ready SHED
       channel ACTIVE in the same decision
     - ``pm_rescue_large``, ``pm_rescue_small``
   * - S6
     - An upset in the interleave offset table is never repaired at constant
       load
     - medium
     - The offset table is recomputed on every change of N or PERIOD and at
       least once every 4,096 cycles, by a voted sequencer
     - ``dpwm_upset_table``, ``top_upset_offset_table``
