Phase manager
-------------

The phase manager (``tk_phase_mgr``) gives every channel a role, tells the
DPWM how many phases switch, and moves channels between roles on faults, on
load and on host commands. Faults are acted on in the cycle they are seen.
Everything that depends on load, and every role change that lets a channel
start switching, is decided once per period, in the cycle after each period
tick (``dpwm_all_period_tick``), so the DPWM can apply it at the channel's
own period start. Each channel's role and ready timer, ``N``, the loop mode,
the dwell counters, the skip exit count, the spare demand and the join ramp
are held in voted registers.

Roles, bias, ``N``, ``pm_dpwm_ctrl`` and ``pm_vloop_hold`` are registered
and loaded from the next state, so a role change and the outputs that go with
it appear in the same cycle. That is the cycle after a fault, a host clear or
a sequencer change, and the second cycle after the tick for a period
decision, because the decision itself runs in the cycle after the tick (see
Period decisions). Fault events come one cycle after the role change or the
exhaustion that causes them (see Fault events). ``n_max`` and
``ready_timeout_us`` are copied into local registers, so a commit reaches
them one cycle later.

``pm_prot_last_phase``, ``pm_seq_phases_ready`` and ``pm_cfg_status`` are
registered from the outputs, so their value in cycle ``c`` is computed from
``pm_all_role``, ``pm_dpwm_n_active``, ``sync_all_ready``, the loop mode and
``trans_all_ctrl.hold`` as they were in cycle ``c - 1``. For example,
``pm_seq_phases_ready`` rises exactly one cycle after the last WAKING
channel of a start becomes ACTIVE. It is also low in the cycle after a
takeover, because the summary of that cycle still shows the roles from before
the load. We keep this extra cycle so the
sequencer and protection are not fed from the role next-state logic, and the
sequencer only waits on it.

Roles
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 30 10

   * - Role
     - Bias
     - Switches
     - In ``N``
   * - OFF
     - 0
     - never
     - no
   * - SPARE
     - 0
     - never
     - no
   * - WAKING
     - 1
     - never, waiting for ready
     - no
   * - JOINING
     - 1
     - yes, duty limited by the join ramp
     - yes
   * - ACTIVE
     - 1
     - yes
     - yes
   * - SHED
     - 1
     - only during a transient all-on
     - no
   * - RETIRED
     - 0
     - never, until the host clears it
     - no

``pm_all_bias_en[k]`` is high exactly when the role is WAKING, JOINING, ACTIVE
or SHED. ``pm_dpwm_n_active`` is the number of ACTIVE and JOINING channels.
A channel counts as powered when its bias is on.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg_pm_cfg``
     - in
     - ``active_count``, ``spare_count``, ``n_max``, ``dwell_periods``,
       ``ready_timeout_us``, ``shed_en``, ``skip_en``, ``i_add``, ``i_shed``,
       ``skip_thr``, ``skip_on``, ``skip_band``, ``skip_exit``,
       ``join_rate``, ``vin_recip``, ``retire_mask``
   * - ``cfg_all_cmd``
     - in
     - Uses ``clear_retired[k]``
   * - ``seq_all_ctrl``
     - in
     - Uses ``state``, ``run`` and ``ramping``
   * - ``seq_all_status``
     - in
     - Uses ``ref_mv``, the reference of the filtered samples
   * - ``sync_all_ready[k]``
     - in
     - Synchronized stage ready
   * - ``tb_all_tick_us``
     - in
     - One-cycle pulse every microsecond
   * - ``bal_all_itotal``
     - in
     - Total current, 50 mA per LSB
   * - ``bal_pm_phase_fault[k]``, ``prot_pm_phase_fault[k]``
     - in
     - Phase fault pulses from balance (overcurrent, stuck sensor, open or
       shorted phase) and protection (OT)
   * - ``dpwm_all_period_tick``
     - in
     - Master period start
   * - ``vloop_all_err_s2``
     - in
     - Filtered error sample, used for the skip decision and the pre-bias
       duty
   * - ``vloop_dpwm_duty_s6``
     - in
     - Common duty, the end point of the join ramp
   * - ``trans_all_ctrl``
     - in
     - Uses ``event_pulse`` (ends pulse skipping), ``allon`` (brings back
       the SHED channels) and ``hold`` (status only)
   * - ``xs_all_ctrl``
     - in
     - ``standby``, ``takeover``, ``planned``, ``resume_ok`` (see Standby
       and takeover)
   * - ``xs_all_mirror``
     - in
     - Uses the mirrored roles
   * - ``pm_all_role[k]``
     - out
     - Role, ``role_e``, the output of the voted role register
   * - ``pm_all_bias_en[k]``
     - out
     - Stage bias enable, a voted register
   * - ``pm_dpwm_role_next[k]``, ``pm_dpwm_bias_next[k]``
     - out
     - The role and bias enable that the two ports above take at the next
       edge, for the DPWM's pin flops
   * - ``pm_dpwm_n_active``
     - out
     - ``N``, ACTIVE plus JOINING channels
   * - ``pm_dpwm_ctrl``
     - out
     - ``skip_mode``, ``skip_fire``, ``skip_on``, ``skip_band`` (the
       configured band, for the transient path), ``join_valid``,
       ``join_duty``
   * - ``pm_vloop_hold``
     - out
     - High while pulse skipping
   * - ``pm_vloop_preload``
     - out
     - Duty preload pulse when pulse skipping ends
   * - ``pm_prot_event``
     - out
     - Fault events, at most one per cycle
   * - ``pm_prot_last_phase``
     - out
     - The loop mode is not OFF, ``N`` is at most 1 and no SHED channel has
       ready
   * - ``pm_seq_phases_ready``
     - out
     - No channel is WAKING and at least one is ACTIVE
   * - ``pm_cfg_status``
     - out
     - ``mode``, ``n_active``, ``spares_left`` (SPARE channels, saturating
       at 3)
   * - ``pm_xs_state``
     - out
     - The voted roles and ``N``, per channel a phase fault reported and
       not yet cleared (the role RETIRED), the spare demand, ``join_duty``
       and whether the mode is SKIP. Channels at and above ``NUM_CH`` read
       OFF and no fault
   * - ``pm_scrub_tmr_err``
     - out
     - A voted register of the unit saw a disagreement in the last cycle

Start and stop
~~~~~~~~~~~~~~

The loop mode is OFF while the sequencer is in OFF. In the first cycle in
which ``seq_all_ctrl.state`` is anything else, the roles are set from the
committed configuration and the mode becomes LINEAR. Channels
``0`` to ``active_count - 1`` become WAKING, the next ``spare_count``
channels become SPARE and the rest OFF, with both counts clipped to
``NUM_CH``. A RETIRED channel keeps its role and its slot is not given to
another channel. For example, in the large build with channel 2 retired and
the reset configuration, channels 0, 1, 3, 4 and 5 wake and channels 6 and 7
are spares.

A WAKING channel whose ready is high at a period decision becomes ACTIVE
while ``seq_all_ctrl.run`` is low (the rail is starting), and JOINING while
it is high (a spare joins a running rail). Joining channels share one ramp,
so while the rail runs only one channel joins at a time, and another ready
WAKING channel waits for a decision with no JOINING channel. If ``N`` would
exceed the limit, the higher channels become SHED instead.
``pm_seq_phases_ready`` rises when no channel is WAKING and at least one is
ACTIVE. Note that a spare woken during the start also holds it back, so the
rail starts with its full phase count.

When the sequencer returns to OFF, every channel that is not RETIRED becomes
OFF, so its bias drops, and the timers, dwell counters, demand and join ramp
clear. Other sequencer states (HICCUP, LATCHED, STANDBY) leave the roles
alone.

Standby and takeover
~~~~~~~~~~~~~~~~~~~~

A controller that does not own the drive runs its roles by the same rules,
but while ``xs_all_ctrl.standby`` is high it ignores ready faults. Neither a
lost ready nor a ready timeout retires a channel or raises an event, because
the stages are biased by the owner and this controller has no say in them.
Phase faults from balance and protection still retire.

The redundancy unit raises ``xs_all_ctrl.takeover`` one cycle before
``drive_oe`` rises. In that cycle, if the sequencer is not in OFF,
every channel takes its role from the table below at the next edge, the ready
timers, dwell counters and skip count clear, and the mode becomes LINEAR.
With ``resume_ok`` the spare demand is the mirrored one, so a swap that was
under way goes on, and a planned takeover also takes the mirrored
``join_duty``, so a joining channel continues its ramp. Otherwise, and when
the start rule applies, both are cleared. ``N`` is counted from the loaded roles. Ready faults are ignored in that cycle too, so
the roles from before the load cause no retirement. A phase fault from
balance or protection in that cycle is taken as in any other cycle, under
the rule of `Phase faults`_ on the roles at the start of the cycle. The
channel is RETIRED after the load whatever its row in the table, it does not
count in ``N``, and if its row would have given a powered role (WAKING,
JOINING, ACTIVE or SHED) it raises the loaded spare demand by one,
counting from 0 where the demand is cleared. The spare is then woken by the
usual rule. For example, a phase fault on channel 0 in the cycle of a planned
takeover of an image with channels 0 to 5 ACTIVE, 6 and 7 SPARE and a demand
of 0 loads channel 0 RETIRED, ``N`` of 5 and a demand of 1, and channel 6
shows WAKING one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Takeover
     - Role of channel k
   * - Planned, ``resume_ok``
     - The mirrored role
   * - Unplanned, ``resume_ok``
     - WAKING if the mirrored role is ACTIVE, JOINING or SHED, otherwise the
       mirrored role (SPARE, WAKING, RETIRED, OFF)
   * - Unplanned, ``resume_ok``, no mirrored role WAKING, JOINING, ACTIVE
       or SHED
     - The start rule of `Start and stop`_, with the channels RETIRED in
       the image or in this controller kept
   * - Without ``resume_ok``
     - The start rule of `Start and stop`_: RETIRED kept, then WAKING, SPARE
       and OFF from the configuration

The loaded roles, their bias and ``N`` are therefore on the outputs from the
first cycle in which this controller drives. For example, when the image
shows channel 2 RETIRED and this controller, as standby, still held it
ACTIVE, ``pm_all_bias_en[2]`` is low from the first cycle of ``drive_oe``,
in a planned handover as in an unplanned takeover. Masking bias and drive
in the first drive cycle instead would also keep the retired phase off,
but it would drop the bias of the running phases of a planned handover for
that cycle.

After an unplanned takeover the stages have lost their bias, so the woken
channels go through the normal start, ACTIVE on ready at a period decision
while the rail does not run, or RETIRED on the ready timeout.
``pm_seq_phases_ready`` tells the sequencer when they are done. For example,
with the mirrored roles ACTIVE, JOINING, SHED, RETIRED, ACTIVE, SPARE,
ACTIVE and OFF, an unplanned takeover loads WAKING, WAKING, WAKING, RETIRED,
WAKING, SPARE, WAKING and OFF.

An image with no powered channel comes from an owner whose rail was off, for
example after a soft stop, while this controller's rail request is still up.
Its roles would leave nothing to wake, and the sequencer would wait for the
phases without end, so the takeover starts as a controller without an image
does, keeping the retirements that either controller knows of.

An image with the SKIP flag set holds the compensator states frozen at the
owner's skip entry, because the loop is held in SKIP and the standby does not
follow it. A takeover with ``resume_ok`` from such an image therefore leaves
skip as a skip exit does, with the takeover cycle in the place of the exit
cycle: ``pm_vloop_hold`` is high in the next cycle and ``pm_vloop_preload``
carries the pre-bias duty in the cycle after, so the loop starts from the
sensed output and not from the old states. The
sequencer's own preload, at a start through PREBIAS or a ramp from the
measured output, comes later and wins.

Phase faults
~~~~~~~~~~~~

A channel is retired in the cycle after any of these:

* ``bal_pm_phase_fault[k]`` or ``prot_pm_phase_fault[k]`` while its role is
  neither OFF nor RETIRED,
* its ready is low while it is JOINING, ACTIVE or SHED (ready lost),
* it has been WAKING for ``ready_timeout_us`` microsecond ticks and its ready
  is still low (ready timeout).

Retirement drops the bias and removes the channel from ``N`` at once, whether
it was running, waking or joining, and any number of channels can retire in
the same cycle. The ready timer counts ``tb_all_tick_us`` pulses from the
cycle the channel became WAKING, so the timeout falls between
``ready_timeout_us - 1`` and ``ready_timeout_us`` microseconds after the bias
rose. A timeout of 0 retires a WAKING channel in the next cycle unless its
ready is already high.

If a retirement would leave ``N`` at 0, the lowest-numbered SHED channel whose
ready is high, and that is not itself faulting, becomes ACTIVE in the same
decision, whatever the load. We do this because with a single phase left at
light load the rail would otherwise have nothing switching while healthy SHED
phases wait for the next load decision.

Every retirement of a powered channel (WAKING, JOINING, ACTIVE or SHED)
raises the spare demand by one. While the demand is not zero and no channel
is WAKING or JOINING, the lowest-numbered SPARE that is not retired in the
same cycle becomes WAKING and the demand falls by one. So wake-ups run one
at a time in channel order, and a spare that misses its ready timeout is
retired and replaced by the next one. When the demand is not zero, no
channel is WAKING or JOINING and no such SPARE is left, SPARE_EXHAUSTED is
raised and the demand is cleared.

Both rules look at the demand and the roles at the start of the cycle, so a
spare shows WAKING one cycle after the last WAKING or JOINING channel has
changed role. While a channel is WAKING or JOINING the demand is kept, even
with no SPARE left. A channel that the host clears from RETIRED in the
meantime becomes SPARE and is woken for the kept demand once the wake-up or
join in progress has ended. For example, with three channels waking and no
spare, channel 0 times out while channel 2 joins. The demand is 1, and
nothing is raised. If the host clears channel 0 before the join ends,
channel 0 shows WAKING one cycle after channel 2 shows ACTIVE. Without the
clear, SPARE_EXHAUSTED is raised instead, and the event appears two cycles
after channel 2 shows ACTIVE (see Fault events).

Protection uses ``pm_prot_last_phase`` to answer a stage overtemperature
with a hiccup instead of retiring the phase. It is high when the loop mode is
not OFF, ``N`` is at most 1 and no SHED channel has ready, one cycle after
the roles like the other summary outputs. It is low while the loop mode is
OFF, because with the rail off a stage fault should retire the phase and not
start a hiccup. Note that it is therefore also low in the first cycle after a
start, because the mode was still OFF in the cycle before.

Fault events
~~~~~~~~~~~~

Events are held in a pending flag per source and sent one per cycle on
``pm_prot_event``, READY and RETIRE_MASK events first (lowest channel
first), then SPARE_EXHAUSTED. A flag is set in the cycle in which the retirement or the
exhaustion is decided, which is the cycle before the role reads RETIRED (or
the demand reads 0). In every cycle the unit takes the first flag in this
order, among those already pending and those set in that cycle, and clears
it. The event appears on ``pm_prot_event`` two cycles after it is taken, so
one cycle after the role change. For example, a ready timeout seen in cycle
``c`` shows RETIRED from cycle ``c + 1`` and its READY event in cycle
``c + 2``, when no other event is waiting. When two channels lose ready in
cycle ``c``, the lower one's event appears in ``c + 2`` and the other's in
``c + 3``. Overcurrent, stuck-sensor, open-phase, shorted-phase and
overtemperature retirements are logged by balance and protection, not here.
The pending flags, the fields of the waiting READY events and the event
output are voted together (``u_phase_mgr.u_events``), so one upset can
neither drop, add nor change an event.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Code
     - Channel
     - Value
   * - READY
     - the channel
     - bit 0: 1 for a ready timeout, 0 for ready lost. Bits [6:4]: the
       role at the fault.
   * - RETIRE_MASK
     - the channel
     - Bits [6:4]: the role when the retire mask retired the channel. Bits
       [1:0] are 0.
   * - SPARE_EXHAUSTED
     - 15
     - 0

Host clear
~~~~~~~~~~

``clear_retired[k]`` moves a RETIRED channel to SPARE while the rail is on,
so it can be woken for a kept demand or the next fault, and to OFF while the
sequencer is in OFF. A clear of a channel that is not RETIRED, or whose
retire mask bit is set, does nothing.

Host retire mask
~~~~~~~~~~~~~~~~

A reset clears every role, RETIRED included, and the fault log with it. A
controller with no twin to take the roles from would then bias and drive a
phase that had failed, until a detector retired it again. The host keeps
such a phase out with the retire mask (``RETIRE.mask``, ``retire_mask`` in
``cfg_pm_cfg``), which it writes from its own record after the reset and
commits before it enables the rail. The mask is committed and scrubbed like
every other configuration word, and it is reset to 0.

A channel whose mask bit is set is RETIRED. Its role reads RETIRED from the
cycle after the bit reaches the unit, whatever the sequencer state, and it
stays RETIRED while the bit is set, so it is never biased, never switches,
never counts in ``N`` and never becomes SPARE, WAKING, JOINING, ACTIVE or
SHED. The start rule, the takeover table, the spare wake-ups and ``N``
treat it as any other RETIRED channel. For example, in the large build with
the reset configuration and channel 2 masked before the rail is enabled,
the start wakes channels 0, 1, 3, 4 and 5, and channels 6 and 7 are spares,
as in the example of `Start and stop`_. One case differs. A channel masked
only on the new owner is RETIRED at a takeover without raising the spare
demand, so its spare stays SPARE until the next phase fault.

When a bit is set while the rail runs (the sequencer not in OFF and the
loop mode not OFF), a channel that is neither OFF nor RETIRED is retired as
by a phase fault. It drops its bias and leaves ``N`` in the next cycle, a
powered channel raises the spare demand by one, the SHED rescue applies, and
a RETIRE_MASK event is raised (see `Fault events`_). It sets its own bit in
``FAULT_STATUS`` and leaves READY alone. A channel that the mask retires in
the same cycle as a ready fault raises one event, RETIRE_MASK. For example, with six ACTIVE channels and two
spares, a commit copy of a mask with bit 3 at the end of cycle ``C`` reaches
the unit in ``C + 2``. Channel 3 shows RETIRED from ``C + 3``, spare 6 shows
WAKING from ``C + 4`` and the event appears in ``C + 4``. An OFF channel, and
every channel while the rail is off, becomes RETIRED without an event or
demand.

Clearing a bit does not bring the channel back. It stays RETIRED until the
host clears it with ``clear_retired``, which then acts as for any retired
channel.

The mask is not carried in the mirror image, and the twins need not agree
on it for the roles to be safe. At a takeover a channel masked on the new
owner is RETIRED in every row of the takeover table, and one that the old
owner had masked is RETIRED in the image. Note that the configuration CRC
covers the mask, so a planned handover between twins with different masks is
refused, while an unplanned takeover goes ahead.

Period decisions
~~~~~~~~~~~~~~~~

A decision is due when, in the tick cycle ``t``, the sequencer is not in OFF
and the loop mode is not OFF. The unit then runs it in cycle ``t + 1``, and
its role, ``N``, mode and ramp changes are seen on the outputs from cycle
``t + 2``. We register the load comparisons in the tick cycle so the
multiplications by ``N`` stay out of the decision logic. The inputs are
taken in two groups.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Taken in
     - Inputs
   * - Tick cycle ``t``
     - The add comparison ``bal_all_itotal > N * i_add``, the shed
       comparison ``N > 1`` and ``bal_all_itotal < (N - 1) * i_shed``, the
       skip comparison ``bal_all_itotal < skip_thr``, and join done
       (``join_duty`` at or above the common duty of the latest
       ``vloop_dpwm_duty_s6`` with valid before cycle ``t``). ``N`` here is
       ``pm_dpwm_n_active`` in cycle ``t``.
   * - Decision cycle ``t + 1``
     - The roles and ``N`` (``pm_all_role`` and ``pm_dpwm_n_active`` in that
       cycle), ``sync_all_ready``, ``seq_all_ctrl``, the loop mode, the dwell
       counters, ``shed_en``, ``skip_en``, ``dwell_periods``, ``skip_exit``,
       ``join_rate``, the limit, the registered skip-fire comparison (see Pulse
       skipping), the pre-bias duty (see below) and the faults of that cycle.

In the rest of this section ``N`` means its value at the start of the
decision cycle, before the decision's own changes. The limit is ``n_max``
clipped to ``NUM_CH``, and 0 counts as 1. A channel takes a slot when it is
WAKING with ready and ``N`` is below the limit. A fault in the decision
cycle wins over the decision for that channel. The steps below are exclusive
in the order given, except join done and the join ramp, which run with any
of them. A decision therefore moves at most one channel into or out of ``N``
by load, and never adds a SHED channel in the same decision in which a spare
starts joining.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Rule
   * - Over the limit
     - If ``N`` is above the limit, the ``N - limit`` highest-numbered ACTIVE
       channels become SHED.
   * - Wake done
     - WAKING channels with ready are ranked by channel number. Those whose
       rank is below ``limit - N`` become ACTIVE while ``seq_all_ctrl.run``
       is low. While it is high only the lowest one becomes JOINING, and only
       if no channel is JOINING, and the others stay WAKING. Channels at or
       above the rank limit become SHED.
   * - Add
     - If no channel takes a slot, ``N`` is below the limit, the mode is
       LINEAR and either ``shed_en`` is low, ``N`` is 0, the add comparison
       holds or an all-on was seen since the last decision, the
       lowest-numbered SHED channel with ready becomes ACTIVE. After an
       all-on every SHED channel with ready becomes ACTIVE instead, lowest
       first, up to the limit.
   * - Shed
     - If nothing was added and no channel takes a slot, with ``shed_en``, in
       LINEAR mode, with the sequencer in REGULATE and not ramping, nothing
       WAKING or JOINING, ``N > 1``, the shed comparison true and the shed
       dwell counter at or above ``dwell_periods``, the highest-numbered
       ACTIVE channel becomes SHED.
   * - Skip entry
     - If nothing was added or shed and no channel takes a slot, with
       ``skip_en``, in LINEAR mode, with the sequencer in REGULATE and not
       ramping, nothing WAKING or JOINING, no channel retired in the cycle,
       ``N = 1``, the skip comparison true and the skip dwell counter at or
       above ``dwell_periods``, the mode becomes SKIP. A retirement would end
       skip at once, and with the last phase retired it would leave SKIP
       with ``N`` at 0.
   * - Join done
     - A JOINING channel becomes ACTIVE when join done was registered in the
       tick cycle.
   * - Join ramp
     - See below.

Both dwell counters are updated at every decision. The shed dwell counter
rises by one when every condition of the shed step except the dwell itself
holds and the decision adds no channel, gives a slot to no channel and sheds
no channel by the shed step, and it clears otherwise. So a shed happens at the
``dwell_periods + 1``-th consecutive light decision and the counter starts
again from 0. The skip dwell counter works the same way with the conditions
of the skip entry. Because ``N`` is taken at the start of the decision, the
decision that sheds from two phases to one does not count toward the skip
dwell. For example, with ``dwell_periods = 3`` and the load below both
thresholds, the three decisions after that shed count and the mode becomes
SKIP at the fourth. We prefer this to counting the shed decision, because
that period still ran on two phases.

The channels shed by the over-limit step do not count as a shed of the
decision, so in a decision over the limit the shed dwell counter rises when
every condition of the shed step except the dwell holds, and clears
otherwise. A load-based shed can
therefore come sooner than ``dwell_periods + 1`` decisions after it. For
example, take ``dwell_periods = 5`` at light load, with the counter at 1 when
a commit lowers ``n_max`` below ``N``. The decision over the limit sheds the
excess channels and raises the counter to 2, and the shed step sheds one
more channel at the fourth decision after it. The skip dwell counter always
clears in a decision over the limit, because ``N`` is then at least 2.

The two thresholds form the hysteresis band. For example, with six phases,
``i_add = 160`` and ``i_shed = 100``, a phase is shed below 25 A
(500 LSB) and the sixth comes back above 40 A (800 LSB). When a spare gets
ready at the same decision at which the load would add a SHED channel, the
spare becomes JOINING and the SHED channel becomes ACTIVE at the next
decision, if the add comparison still holds then.

An all-on means the load has jumped by more than the linear loop can follow,
and the add comparison, taken on the filtered total of the phases that
switch, would bring the shed phases back one per period while the remaining
phase runs at its current limit. So ``u_allon_seen`` remembers any cycle
with ``trans_all_ctrl.allon`` high, and the next decision in LINEAR mode
adds every ready SHED channel up to the limit. If the load is still light
they are shed again one at a time through the dwell. For example, with six
phases shed to one at 1 A, a step to 20 A starts an all-on, and the decision
after it returns channels 1 to 5 together. A load step from pulse skipping
works the same way, because the all-on ends skipping first (transient part,
Pulse skipping).

Join ramp
~~~~~~~~~

A spare that joins a running rail starts switching in diode emulation with
its duty limited to ``join_duty`` (``pm_dpwm_ctrl``), which ramps from the
pre-bias duty to the common duty. At the decision that makes a channel
JOINING, ``join_duty`` is set to the pre-bias duty. At every later decision
that starts with a channel JOINING it rises by ``join_rate`` (0 counts as
1, so the ramp always ends), saturating at 4095. We do not step it at the decision that starts it, so the first period
in which the channel switches uses the pre-bias duty itself, which is the
duty that keeps its current near zero. The channel becomes ACTIVE at the
first decision whose tick cycle sees ``join_duty`` at or above the common
duty. ``join_duty`` only means something while ``join_valid`` is high.

For example, with a pre-bias duty of 491, ``join_rate = 8`` and a common
duty of 510, ``join_duty`` is 491 after the joining decision, then 499, 507
and 515 after the next three, and the spare becomes ACTIVE at the fourth
decision after it joined.

Pre-bias duty
~~~~~~~~~~~~~

The pre-bias duty is the duty that an ideal buck needs to hold the sensed
output voltage, taken from the latest filtered sample. A join ramp starts
from it, and the loop is preloaded with it when pulse skipping ends. In
every cycle with ``vloop_all_err_s2.valid`` the unit takes

``V = seq_all_status.ref_mv - 2 * vloop_all_err_s2.err``

in millivolts, with ``V`` set to 0 when it is negative (so ``V`` lies in
0 to 1535), together with ``vin_recip`` in that same cycle. The pre-bias duty
is

``floor(V * vin_recip / 2^16)``

as a duty word, the same scaling as the sequencer's start preload. For
example, 800 mV with the reset ``vin_recip`` of 40265 gives 491, which is
30.7 counts, 16 % of a 192-count period. The product is formed by shift and
add over the 11 cycles after the valid. A decision in cycle ``d`` uses the
product of the latest sample with valid in cycle ``d - 12`` or earlier, so a
sample must arrive at least 11 cycles before the tick to start that
decision's ramp. A new valid within 11 cycles of the previous one restarts
the product, and the previous result stays in use. After reset the pre-bias
duty is 0 until the first product is done.

Pulse skipping
~~~~~~~~~~~~~~

The mode enters SKIP by the skip entry step of a period decision, at the
``dwell_periods + 1``-th consecutive light decision with one phase. In SKIP,
``pm_vloop_hold`` and ``pm_dpwm_ctrl.skip_mode`` are high, ``skip_on`` is the
configured on-time and ``skip_fire`` is high when the latest filtered error
is above ``skip_band`` (the output is below the reference by more than the
band). The unit registers that comparison in the cycle of each
``vloop_all_err_s2.valid`` and ``pm_dpwm_ctrl.skip_fire`` follows it one
cycle later.

At each decision in SKIP, the registered comparison (the value that
``pm_dpwm_ctrl.skip_fire`` shows one cycle later) counts as a fired period
when it is high. The
mode returns to LINEAR at the decision that completes ``skip_exit``
consecutive fired periods (0 counts as 1), or at once on a transient event
(an all-on from the detector, which stays armed in SKIP),
any retirement, the sequencer leaving REGULATE or starting to ramp, or
``skip_en`` going low. ``skip_mode`` drops with the mode, and one cycle later
``pm_vloop_preload`` pulses and ``pm_vloop_hold`` drops together, so the loop
restarts from the preload. The preload carries the pre-bias duty (see
Pre-bias duty) as it stands in the cycle after the exit, which is the value
that a decision in that cycle would use. The mode status reads OVERRIDE
while the transient path holds the loop.

The DPWM ends diode emulation with ``skip_mode``, so the phase runs in
continuous conduction from its next pulse and needs about the ideal buck
duty for the present output. That is the pre-bias duty. The average on-time
of the skip pulses is no guide to it, because the pulses run in
discontinuous conduction and need far less. For example, at about 2 A with
the reset configuration, ten fired periods in 16 average 15 counts of
on-time, while 800 mV needs 30.7 counts. A preload of 15 counts in
continuous conduction drives the phase current negative and pulls the
output down until the integrator has caught up.

Voted state
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Width
     - Meaning
   * - ``g_chan[k].u_role``
     - 3
     - Role of channel k
   * - ``g_chan[k].u_timer``
     - 12
     - Ready timer in microseconds, saturating
   * - ``u_mode``
     - 2
     - Loop mode OFF, LINEAR or SKIP
   * - ``u_shed_dwell``, ``u_skip_dwell``
     - 8 each
     - Consecutive light-load ticks
   * - ``u_skip_run``
     - 4
     - Consecutive fired periods in SKIP
   * - ``u_demand``
     - 4
     - Spare wake-ups still owed
   * - ``u_join_duty``
     - 12
     - Join ramp duty
   * - ``u_count``
     - 4
     - ``N``, the count of ACTIVE and JOINING channels
   * - ``u_flags``
     - 5
     - Decision due, the add, shed and skip load comparisons, join done
   * - ``u_allon_seen``
     - 1
     - An ``allon`` seen since the last decision, cleared by the decision
       and while the mode is OFF

An upset in one copy of any of these is outvoted in the same cycle and
repaired at the next edge, and ``pm_scrub_tmr_err`` reports it one cycle
later. The registers of the pre-bias product are not voted. They hold a
datapath value that is recomputed from every sample, so an upset there can
change at most the start of one join ramp or one skip exit preload, and only
if the join or the exit comes before the next sample's product is done. The
ramp itself is voted, and the loop corrects a wrong preload from the next
sample on.
