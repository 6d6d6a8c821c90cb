Design review
=============

The findings below come from working concrete cases through the plan (R1
to R12, S1 to S6), the cross-strap design (X1 to X17), the RTL (R13 to R16)
and the fixes for retirements on the link and the drop limit (T1 to T6, D1
to D5). Each row gives the failing case, its severity, the fix in the
design, and the test or run that covers it.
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
     - ``model/ownership.m`` checks the protocol, ``xs_core_handover`` and
       ``xs_core_handover_m500`` the release instants of both controllers.
       ``top_xs_handover_1a``, ``_12a``, ``_36a``, ``_48a`` and ``_small``
       lose no pulse and keep the rail inside ±1 %. ``top_xs_handover_1a``
       fails (known issue) because the new owner's first duty is 36 duty LSB
       off against 24
   * - R2
     - Heartbeats 26 us apart force a timeout longer than the 3 mF output can
       hold 48 A, and resuming a collapsed rail from the mirror saturates the
       loop
     - high
     - Any valid OWNER frame is a heartbeat, mirror frames carry at most eight
       payload bytes, and the standby resumes from the mirror only inside the
       power-good window
     - ``model/ownership.m``, ``xs_core_owner_death``, ``top_xs_death_1a``,
       ``top_xs_death_12a``, ``top_xs_death_48a``, ``top_xs_death_small``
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
     - Up-ramps stay in diode emulation until they end or until tracking
       holds the reference at or above the pre-bias (see the sequencer part,
       ramp), and down-ramps run in CCM from the start with the negative
       current limit on every phase
     - ``seq_prebias_400``, ``seq_prebias_860``, ``seq_tracking_sink``,
       ``top_prebias_low``, ``top_prebias_high``, ``top_prebias_high_heavy``,
       ``top_tracking``, ``dpwm_first_start``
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
       ``top_spare_swap``. The handover part is checked by the pulse-width
       checker of every ``top_xs_*`` test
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
       itself), ``top_upset_voted_hiccup``. The heartbeat and holdoff timers are
       upset in ``xs_core_upsets``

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
       armed-standby rule is in ``model/ownership.m`` and is tested in RTL by
       ``xs_core_armed_line_glitch`` and ``top_xs_armed_sync_upset``
   * - S3
     - After the owner dies the stages lose bias, the standby retires every
       mirrored phase on ready loss and loses the rail
     - high
     - Ready faults are ignored while not owner, and after an unplanned claim
       every mirrored switching channel passes through WAKING
     - ``top_xs_death_bias_lost``, ``seq_xs_unplanned``, ``pm_xs_takeover_large``
       and the other ``pm_xs_*`` unit tests
   * - S4
     - A phase retired just before a planned handover is driven again by the
       new owner from a stale mirror
     - high
     - The owner cancels the handover when roles, sequencer state or faults
       differ from what the standby last acknowledged, and an OWNER frame
       disarms the standby
     - Rule in the specification and in ``model/ownership.m``, tested in RTL by
       ``xs_core_cancel_at_release``, ``xs_core_cancel_after_release``,
       ``xs_core_release_without_accept`` and ``top_xs_retire_before_release``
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
       least once every 2,016 cycles, by a voted sequencer
     - ``dpwm_upset_table``, ``top_upset_offset_table``

Cases of the cross-strap review
-------------------------------

The fixes are in the specification, and each row names the unit and
top-level tests that cover it. The ownership and claim models of ``make
model`` count the heartbeat timeout and the holdoff at the same time. The
ownership model only checks that some controller drives eventually, so it
cannot show X2.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - A planned takeover goes STANDBY to PREBIAS, because the sequencer has no
       resume path, the loop cannot load x1 and x2, and the DPWM and phase
       manager have no stop, align or role-load inputs. Nothing switches for at
       least 20 samples (4 us), so the output falls 64 mV at 48 A and then
       ramps back for 80 us
     - high
     - A sequencer transition from STANDBY to REGULATE on a takeover with a
       valid image, a state-load input of the loop, a role-load input of the
       phase manager with the WAKING rule, and stop and align inputs of the
       DPWM with their rank among the overrides
     - ``top_xs_handover_1a``, ``_12a``, ``_36a`` and ``_48a`` (lost pulses
       and the ±1 % band through the handover)
   * - X2
     - The standby is reset, loses power or has its image invalidated by an
       upset after its ACCEPT. The owner still releases at the release instant,
       nobody is armed, and the old owner claims again only after its 10 us
       holdoff, with the bias lost and its sequencer in STOP, which ramps the
       rail down for up to 1 ms
     - high
     - Release only after a STATUS frame with role ARMED and a valid image
       within the last 10 us, otherwise cancel. An armed standby with an
       invalid image disarms and reports it. A controller that has just
       released claims again with a short holdoff, and the ownership model gets
       this rule
     - ``xs_core_release_needs_armed_status``, ``xs_core_armed_image_invalid``,
       ``xs_core_reclaim``, ``top_xs_handover_standby_reset``,
       ``top_xs_handover_image_upset``
   * - X3
     - A period change committed between the OFFER and the release. With P
       raised from 192 to 255 one period after the OFFER, the owner releases at
       8,097 cycles, but the standby counts 6,144 and disarms at 6,528, so the
       release finds nobody armed
     - medium
     - The owner cancels when its period or configuration CRC changes before
       the release. An armed standby whose period changes withdraws, so its
       STATUS frames make the owner cancel, and it counts the release instant
       at the period of the ACCEPT (D1)
     - ``xs_core_period_change_owner``, ``xs_core_period_change_standby``;
       ``top_xs_handover_period_change``
   * - X4
     - At eight phases two pulses are lost. The 2-cycle alignment plus 5.4
       cycles of drift over 32 periods at 1,000 ppm put the standby 7 cycles
       ahead, so channel 1 decides its period at count 17 while drive_oe rises
       at 18 to 19. Without drift an on-time of 37 counts does the same, and
       the standby's offset table follows its own roles until the claim
     - medium
     - Re-align the standby on every HANDING_OVER frame, started at an owner
       period start, let the first-period decision use the pending planned
       claim, let the armed standby's offset table follow the mirrored roles,
       and state the bound for eight phases
     - The re-alignment in ``xs_core_handover_m500`` and
       ``xs_core_handover_p1000``, ``top_xs_handover_n8_drift`` and
       ``top_xs_handover_after_swap``
   * - X5
     - One upset in the owner's drive_claim or drive_oe output flop. The owner
       reads its own line released for a cycle, or its pads float for a cycle,
       and every running pulse is cut below min_on
     - high
     - Drive both pins from voted registers with the voter on the pad, drop
       own_all_drive only after two consecutive released samples, and list both
       as upset injection points
     - ``xs_core_upsets``, ``xs_core_armed_line_glitch``;
       ``top_xs_upset_drive_outputs``
   * - X6
     - The image has no spare demand, join ramp or loop mode. A takeover during
       a swap with a second fault pending leaves a healthy spare unused and the
       rail on 5 of 6 phases, a JOINING channel restarts its ramp from 0 (64
       decisions instead of 3), and a takeover in pulse skipping resumes the
       linear loop from states frozen at skip entry
     - medium
     - Demand and join duty in the reserved bytes 33 and 34, the loop mode in
       bit 7 of byte 9, a skip exit through the phase manager's preload, and
       demand and mode in the release check
     - ``top_xs_takeover_during_swap``, ``top_xs_handover_skip``
   * - X7
     - A phase fault between the release-instant check (count 0) and the line
       drop (count 11, up to 185 cycles at high duty). The new owner gets the
       phase as ACTIVE from the image, its ready still high for the 5 us hold-
       up, and drives it at its next period start
     - medium
     - Repeat the check in every cycle up to the drop and on a difference keep
       the line and return to OWNER
     - ``xs_core_cancel_at_release``, ``xs_core_cancel_after_release``;
       ``top_xs_handover_fault_at_release``
   * - X8
     - The register part gives XS a reset of 0x0A1E0000, so hb_timeout_us is 30
       and release_periods and offer_timeout_us are 0. Nothing enforces the
       release rule, 32 periods at P = 96 give 38.4 us against 44 us, and the
       owner may release before an ACCEPT
     - medium
     - One XS table with all four fields and reset 0x0A101420, a handover
       refused when the rule fails (a product and a compare), and a release
       only after an ACCEPT
     - ``cfg_reset_values``, ``xs_core_handover_rule_refused``,
       ``xs_core_release_without_accept``
   * - X9
     - The OFFER goes as the next frame in step 2 but between two sets in the
       transmit schedule. Between sets the standby has already adopted the next
       set, the OFFER names the old one and every handover ends without an
       ACCEPT
     - medium
     - Send the OFFER as the next frame, between parts if need be, let a
       partial set continue across it, and let the standby accept the set it
       last acknowledged
     - ``xs_core_handover`` (the frames around the OFFER)
   * - X10
     - pgood drops for at least pg_delay_us (100 us) at every planned handover
       and at a resuming takeover, because the old owner leaves REGULATE and
       the new one starts its timer from zero, and no rule says who drives the
       pin
     - medium
     - Only the owner drives pgood, behind drive_oe, and a new owner that
       resumes inside the window starts with the mirrored pgood
     - ``top_xs_handover_pgood``, ``top_xs_takeover_light_pgood``
   * - X11
     - The 4-bit set number wraps. A standby stuck on set 5 for 16 sets (1.056
       ms) acknowledges the owner's fresh set 5, and the new owner takes roles
       and a reference 1 ms old
     - low
     - The standby clears set_valid after two set times without an adoption,
       and the owner takes only an acknowledgement sent after the set ended
     - ``xs_core_stale_ack_wrap`` (the owner's rule), ``xs_mirror_age``
   * - X12
     - One lost MIRROR frame ages the image to 198 us, and an OFFER adds up to
       12 us, so the stated 132 us bound does not hold for the resume decision
     - low
     - State the bound with one lost frame and use it in the takeover tests
     - ``xs_image_age``
   * - X13
     - An owner latched off after its retries dies or is reset, and the standby
       restarts the rail through PREBIAS into the same fault
     - low
     - A new owner whose image shows LATCHED stays latched until clear_latch
     - ``top_xs_takeover_latched``
   * - X14
     - One sample of the drive line's synchronizer resolves a cycle late, as a
       metastable first flop can. ID 1 then starts its claim four edges after
       ID 0, its window samples the line only after ID 0's 9-cycle pulse has
       ended, and both controllers win and enable drive_oe
     - high
     - ID 0's pulse is 10 cycles, and the rule is a pulse difference of at
       least the drain plus the late samples per edge plus two cycles. A
       longer window does not help, because ID 1's first window sample
       decides
     - ``redund_own_meta`` passes (``make formal``).
       ``top_xs_race_id1_late_sample`` forces the late sample on ID 1's first
       flops, and ID 1 starts 4 cycles after ID 0 and backs off. ``make
       model`` (``claim`` passes, ``claim_pulse9_late`` and
       ``claim_pulse9_slip`` find two winners)
   * - X15
     - After a planned drop the armed standby claims and is reset a cycle
       later. The specification does not say whether that short claim inside
       the old owner's 128-cycle wait stops the reclaim. If it does, the
       stages are undriven for the heartbeat timeout
     - medium
     - The old owner decides once at the end of the reclaim wait W and
       reclaims by arbitration when the line reads released in its last two
       samples (cycles W - 2 and W - 1), whatever it read before. The
       two-controller testbench's ownership model has the same rule and also
       fails a reclaim that is missing
     - ``top_xs_reset_claim_planned`` (the reclaim pulse starts W cycles
       after the drop, ``drive_oe`` returns after W + 18),
       ``xs_core_reclaim``, ``make model`` (``ownership``)
   * - X16
     - A planned drop comes after the armed standby's 64-cycle limit. The
       owner drops only in the first cycle after its 18 cycles of STOP in
       which no channel is in its high-side interval, and the channel whose
       period starts at the release instant keeps its latched on-time, up to
       ``on_max`` (182 counts). With the reset dead time of 4 and an on-time
       of 60 counts, as a load step can leave it, the drop comes in cycle 65
       after the release instant and the standby has disarmed in cycle 64.
       Nobody claims until the old owner's reclaim, so the stages are
       undriven for 146 cycles (1.8 us) and every channel loses a pulse, and
       the handover fails after the old owner has reported the release. The
       standby claims in time only while the dead time plus the on-time stay
       below about 57 counts (42 counts of on-time at a dead time of 15),
       against about 31 counts in steady state at 5 V in. See the cycle
       table below. The ownership model does not have the 64-cycle limit or
       the drop's wait for the high-side intervals, so it cannot find this
     - medium
     - The owner cancels the handover (result 5, OWNER event 4) when a
       channel is still in its high-side interval at the drop limit L, so
       the drop lies in cycles 20 to L + 1 and the standby decides to claim
       by its cycle L + 8 and disarms in L + 13. L comes with the OFFER
       (R14)
     - ``top_xs_drop_limit_step`` and ``top_xs_drop_limit_steady`` (dropped
       in cycle 43, gap 6 cycles), ``xs_core_drop_limit_inside`` and
       ``xs_core_drop_limit_at`` (drop and cancel at the limit), ``make
       model`` (``ownership`` with the limit, ``ownership_drop_late`` finds
       the disarm after the drop)
   * - X17
     - The claim model lets a first flop take a late sample of any line edge
       since its own previous edge, even one made a whole cycle earlier by
       the other controller, and it never lets the edge order change. With
       one swap it finds two winners with the 10-cycle pulse only through
       such a sample, and the specification
       reads this as a limit of the 10-cycle pulse. A swap inside a race is
       physical, because at 1,000 ppm the edges pass each other once every
       1,000 cycles, so about 3 % of 30-cycle races hold one, and at a
       smaller difference the edges can stay within the flop's aperture for
       the whole race. See the cycle table below
     - low
     - The model allows a late sample only at the controller whose edge
       comes second in its cycle, right after the other's edge moved the
       line, and a late read of a release at the next edge, and the edge
       order may change in any cycle (up to 15 times). A controller that
       backs off without the other's claim fails the liveness property, so
       a 2-cycle drain is caught. The specification says that the 10-cycle
       pulse covers a change of the edge order
     - ``make model`` (``claim`` passes, ``claim_pulse9_slip`` finds two
       winners, ``claim_drain2`` fails the liveness)

Findings of the RTL review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R15
     - A channel is retired on the same edge on which its guard level goes
       from low to high. The pins were the AND of the guard level and the
       drive gate, whose inputs all move on that edge, so a pin could carry
       a glitch that no zero-delay simulation shows, a runt pulse at the
       stage
     - high
     - Every output port is driven from a flop. The pins are a voted
       register per channel, loaded with the guard's next level and the
       drive gate decided on the next values of the role, ready, bias and
       ownership, so a cut keeps its cycle. ``stage_bias_en`` is voted as
       well, and ``pready`` and ``pslverr`` are flops
     - ``dpwm_channel`` proof at the pin flops (``make formal``),
       ``dpwm_gate_edges`` and ``dpwm_gate_edges_small`` (every level change
       with each gate input), ``dpwm_cuts``, ``dpwm_roles``, ``top_latency``,
       and ``top_upset_voted_pins`` for upsets in the pin and bias registers

Review of the proposed claim rule
---------------------------------

The claim rule of X14 and X15 was worked cycle by cycle against the
redundancy part of the specification and the assumption of the ownership
proof (one synchronizer sample a cycle late at any line edge, independently
in the two controllers). The cases worked were both claims on one edge, ID 1
starting 1 to 8 edges after ID 0 and ID 0 starting 1 to 8 edges after ID 1,
each without a late sample and with one late sample at either flop of either
controller, a standby claim meeting the old owner's reclaim at every offset
around its decision samples, a standby reset in its claim, a power-up during
the other's claim, an upset in one copy of a voted claim register, and an
owner holding the line while the armed standby's synchronizer takes a late
or a flipped sample. All of them keep one owner with a 10-cycle pulse of ID
0, and a start 5 or more edges apart is not possible because the later
controller's sample has reset its holdoff. The two faults found are X16 and
X17, traced below.

In the X16 case we count from the release instant R, with a dead time of 4
and an on-time of 60 counts in the channel whose period starts at R.

.. list-table::
   :header-rows: 1
   :widths: 16 30 18 36

   * - Cycle
     - Old owner
     - Line
     - Armed standby
   * - R
     - Period start of channel 0, on-time 60 latched
     - asserted
     - Armed, claim pending
   * - R + 1 to R + 18
     - STOP, channel 0 in its leading dead time to R + 4, then high
     - asserted
     - Reads asserted
   * - R + 19 to R + 64
     - Waits, channel 0 high to R + 64
     - asserted
     - Disarms in R + 64, STANDBY, pending ends
   * - R + 65
     - Drops ``drive_claim`` and ``drive_oe`` (its cycle 0)
     - released
     - STANDBY, holdoff of 10 us starts from R + 67
   * - R + 191, R + 192
     - Reads released in its cycles 126 and 127
     - released
     - STANDBY
   * - R + 193
     - Pulse as ID 0
     - asserted
     - Its holdoff restarts
   * - R + 211
     - ``drive_oe`` again, 146 cycles after the drop
     - asserted
     - STANDBY

In the X17 case the shipped variant's trace is given per cycle, with ID 1's
edge first in cycles 0 to 10 and ID 0's edge first from cycle 11 on. ID 1's
first flop takes 8 samples of ID 0's 10-cycle pulse. On the proof's
assumption or on real clocks the late sample and the swap each remove one
sample but cannot both, because a first flop goes metastable only on a line
edge next to its own clock edge, so at least 9 samples remain and ID 1
loses.

.. list-table::
   :header-rows: 1
   :widths: 10 16 16 22 36

   * - Cycle
     - ID 0 claim
     - ID 1 claim
     - ID 1 first flop
     - Note
   * - 1
     - rises after ID 1's edge
     - low
     - low
     - Holdoffs of both have run out
   * - 2
     - high
     - low
     - low (late)
     - The rise is a whole cycle old at this edge
   * - 3 to 4
     - high
     - low
     - high
     -
   * - 5 to 8
     - high
     - high
     - high
     - ID 1 starts at the edge that reads its first asserted sample
   * - 9 to 10
     - high
     - low
     - high
     - ID 1 drains
   * - 11
     - falls, now before ID 1's edge
     - low
     - low
     - The swap, ID 1 sees the fall at once
   * - 13, 14
     - low
     - high from 14
     - low
     - ID 1's window reads released, it wins
   * - 15, 16
     - high from 16
     - high
     - high
     - ID 0's window reads its samples of cycles 13 and 14, released, and
       both controllers are in CONFIRM

Fault-event registers
---------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R16
     - An upset in the value field of a waiting event, in the log write port
       register or in a unit's event output register changes, drops or adds
       one log entry
     - medium
     - Every event output register and every register in which an event
       waits (slots, held values, the log port, the phase manager's READY
       slots, the detectors' stored values) is voted
     - ``protect_upset_events`` (a burst from every source with the held
       value and the log port upset, the log compared with an undisturbed
       run), ``top_upset_voted_event_path_swap`` and
       ``_hiccup`` (each register upset in lockstep with an undisturbed
       controller during a spare swap or a hiccup, in which two or three
       events are logged, and the whole log read back and compared)

Cases of the retirement review
------------------------------

R13 is answered by the retired mask on every owner frame, the RETIRE frame
and the standby's sticky mask (redundancy part, Retirements on the link).
T1 to T4 come from working that rule through a retirement while each part
of a set is on the line and right after the take of parts 0 and 4, each
frame lost in turn, the owner dying before, during and after the first
RETIRE, a standby reset between the copies and before a retirement, a host
clear followed by a new retirement, and a second retirement before the
repeat. T5 and T6 come from the top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R13
     - At 48 A the owner retires a shorted phase and dies 20 us later. The
       standby's image is up to two set times old, so the new owner wakes the
       phase and drives it until its own detector retires it again
     - high
     - Every owner frame carries the retired mask, a retirement sends a
       RETIRE frame with the roles, phase faults, ``n_active`` and demand
       at once and again after one frame, the standby discards a partial
       set at a new RETIRE and ORs a sticky mask into its image and the
       takeover load, and the owner's next set takes a fresh snapshot
     - ``xs_core_retire``, ``xs_core_retire_m300``,
       ``xs_core_retire_lost_retire``, ``xs_core_retire_lost_part``,
       ``xs_core_retire_death``, ``xs_core_retire_death_lost``,
       ``xs_core_retire_owner_reset``,
       ``xs_core_retire_standby_reset_death``,
       ``xs_core_retire_standby_reset``,
       ``xs_core_retire_death_mask_only``, ``pm_xs_retired_large`` and
       ``_small``
   * - T1
     - Two retirements a set apart each discard a set at the standby, so
       with no frame lost the next adoption comes 262 us after the last and
       the 250 us image age drops ``set_valid``. A death in that gap leaves
       a new owner with no image, which starts from its configured roles
     - medium
     - The image age is 350 us. Two discarded sets with the RETIRE, OFFER
       and period waits stay below about 340 us, and the set number still
       needs 1.14 ms to wrap
     - ``xs_core_retire_twice``, ``xs_mirror_age``
   * - T2
     - A retired channel on controller A, a planned handover to B, and B
       dies before its first frame reaches A. A stopped sending sets at its
       drop, so its sticky mask is empty and it has adopted no set of B
     - medium
     - While a controller sends sets its sticky mask follows its own
       retired mask, so a controller that stops sending keeps its retired
       channels until a set of the new owner shows them cleared
     - ``xs_core_retire_handover_death``
   * - T3
     - The phase manager decides a retirement in the cycle in which the
       owner decides its drop. The drop compare reads the roles of that
       cycle, which do not yet show it, and the pending RETIRE is dropped
       with the drop
     - low
     - None. The window is one cycle per planned handover, closing it needs
       the phase manager's decision of the previous cycle in the drop rule,
       and the new owner's detectors retire the phase again. It is listed
       in the redundancy part
     - none
   * - T4
     - A framing error costs two frames, so the lost RETIRE can take the
       part after it with it. The wrap of the set number was given for the
       old set time, and the reset standby's mask was not tied to the frame
       that ends its LISTEN
     - low
     - The bound with a two-frame loss is the repeat's 4,230 cycles, the
       wrap is 1.14 ms, and every OWNER frame gives the mask whatever the
       receiver's role
     - ``xs_core_retire_standby_reset`` (the mask within 3,400 cycles of
       the release, because the frame after the one on the line at the
       release can be lost as well)
   * - T5
     - At 48 A the first RETIRE is lost and the owner dies 50 us after a
       short, after the mask bound and before the roles bound. The new owner
       keeps the channel RETIRED but loads the stale roles and demand, so no
       spare is woken and the rail runs on one phase less
     - medium
     - A channel that the sticky mask retires while the image shows it
       powered adds one to the demand that the image shows
     - ``xs_core_retire_death_mask_only``
   * - T6
     - A retirement lost with the owner is found again only by the rules
       for a waking phase, which take far longer in the top-level
       retirement tests than the detection on a switching phase. A shorted
       phase pulls the rail down meanwhile
     - high
     - None, because the new owner cannot know a retirement that died with
       the old one. The redundancy part (Reset) bounds a woken stuck or open
       phase from the latest event that starts its count, and the collapse
       of the rail is an open weakness
     - ``top_xs_retire_twin_*``, ``top_xs_lone_reset_forget_*``

Review of the drop limit
------------------------

R14 is answered by the drop limit sent in the OFFER, the cancel rules and
the pulses at a cancel (redundancy part). D1 to D4 come from working that
rule by hand through commits on either controller at each step, a cancel at
the first cycle of the stop, inside the pulse at offset 0 and at the limit,
the longest and shortest period, and resets. D5 comes from the
two-controller tests.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R14
     - At dead time 15 and 48 A every planned handover is cancelled by the
       fixed 51-cycle drop limit. A limit derived on each side from its own
       fields comes apart when only the standby commits ``min_off``, and a
       longer stop loses up to N - 1 pulses at a cancel
     - high
     - The owner sends the stop span in the OFFER and both sides use its
       drop limit L, the standby disarms at L + 13 and the reclaim waits
       L + 77. A commit of the timing fields or the duty clamp cancels on
       the owner and makes an armed standby withdraw, and held starts take
       their pulses at a cancel
     - ``make model`` (``ownership``, ``ownership_own_limit``,
       ``ownership_withdraw_disarm``), ``top_xs_verify_drop_48a``,
       ``top_xs_verify_drop_repeat``, ``top_xs_drop_limit_step``,
       ``dpwm_stop_cancel``
   * - D1
     - The standby commits period 96 about 10 us before the release instant
       at the reset fields. Its master counter wraps at 96, the release
       instant comes about 5 us early and it disarms before the owner drops,
       so nobody claims and the stages are undriven for 283 cycles
     - medium
     - The armed standby counts the release instant on a count of its own
       at the period of the ACCEPT, loaded by alignments computed at that
       period
     - ``xs_core_standby_period_commit``
   * - D2
     - The DPWM part still said that a period start in the stop takes its
       period without a pulse, against the pulses at a cancel
     - medium
     - The held-start rule, the drop case and the next-start rule are in the
       DPWM part (Handover controls), and the redundancy part points to it
     - ``dpwm_stop_cancel``
   * - D3
     - At P 96 and D 15 with the duty at ``on_max``, a channel that took a
       late pulse after a cancel stays late by the same delay, because a
       pulse of ``on_max`` fills the period
     - low
     - None in the design, the late start loses no pulse. The DPWM part
       states the behaviour and when the channel is back on its offset
     - ``dpwm_stop_cancel``
   * - D4
     - Stale figures of the fixed limits: the reclaim example (cycle 124),
       the model note (48, 64 and 128 cycles) and the expected cancel of
       ``top_xs_drop_limit_step`` and the 128-cycle reclaim of
       ``top_xs_reset_claim_planned``
     - low
     - Figures given in L and W, the two tests expect a drop and a reclaim
       after W
     - ``top_xs_drop_limit_step``, ``top_xs_reset_claim_planned``
   * - D5
     - Every completed handover gave the channel at offset 0 a second pulse
       from the new owner right after the drop, because the armed standby's
       release count took a period start one cycle early and its pending
       claim held the start that the old owner had already pulsed. With the
       duty near the clamp the output left the ±1 % band
     - high
     - The release count takes a period start in the cycle in which it reads
       it, as the master counter does
     - ``xs_core_handover`` (the pending claim begins at the standby's count
       1), ``top_xs_random_6``, ``top_xs_upset_handover_small``

Review of the delayed shared line
---------------------------------

The claim rule was worked again with a one-way delay on the shared line
between the twins, before the new pulse and drain lengths went into the RTL.
The cases were both start orders, leads up to the latest start that each
holdoff allows, delays of 0 to 8 cycles in each direction and for each edge,
clock phases, late samples, the release's rise through the pull-up, the
armed standby and the reclaim. Rule 3 (ID 1 leading) holds up to 12 cycles
of delay, and the disarm, reclaim and drive-gap figures hold with a cycle
or more to spare.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Assertions delayed 8 cycles and releases 6 cycles on the same path.
       ID 0 pulses in cycles 0 to 17, ID 1's pad sees it in 8 to 23, ID 1
       starts in 11, both windows read released (24, 25 and 27, 28), and
       both drive from cycle 34
     - high
     - The redundancy part requires that on every path a release crosses the
       threshold no earlier than an assertion would, as on an open-drain line
       with a pull-up, and states that a skew of s cycles needs s more cycles
       of ID 0's pulse
     - ``make model`` (``claim_skew2`` must find two winners)
   * - L2
     - The claim model let the two directions differ by at most one cycle,
       which the bound does not limit
     - low
     - Each direction has its own lag, and the model runs every common lag
       from 0 to 7 and the two extremes apart
     - ``make model``
   * - L3
     - The ownership proof used one delay for both twins and both edges and
       none on a controller's own release, and its 40-cycle depth no longer
       reaches ID 0's window
     - low
     - Each twin has its own lag and its own release rise, and the
       ``delay`` task runs to 64 cycles
     - ``make formal`` (``redund_own`` task ``delay``)
   * - L4
     - The unit race raced only with ID 1 leading and equal delays
     - low
     - The sweep releases either controller first by 0 to 16 cycles, and two
       races have 100 ns one way and none the other
     - ``xs_core_claim_race_delay100_from0``, ``_from1``
   * - L5
     - Figures that the new lengths make stale: the disarm at L + 13, the
       84-cycle reclaim, the 10-cycle drive gap, the claim tables and the
       proof's cycle table
     - low
     - Every figure follows the constants (``PULSE_ID0`` 20, ``DRAIN_CYCLES``
       11, disarm at L + 21)
     - ``xs_core_claim_*``, ``top_xs_reset_claim_planned``,
       ``top_xs_line_race_*``
