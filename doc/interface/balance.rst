Current balance
---------------

The balance unit (``tk_balance``) captures every stage's current and
temperature samples, keeps an exponential average of each phase current,
sums the averages into the total current, and trims the duty of each ACTIVE
channel toward an equal share of the per-period current sums. It also flags per-phase overcurrent, the
negative current limit and the zero crossing for the DPWM, turns an
overcurrent that persists into a phase fault, and reports negative current
events to protection. Detection of stuck sensors and
of open and shorted phases is not part of this release.

Samples are captured on the free-running clock, and so are the level flags,
the overcurrent persistence, the period sums and every output register. The averages and the
trim integrators sit behind the clock gate wrapper and are clocked only in
the cycle after a sample from a switching (ACTIVE or JOINING) channel, in the
four cycles after a period tick, and while an average or a trim integrator
still has to be cleared. The registered gate enable is visible as
``bal_gate_en``.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg_bal_cfg``
     - in
     - ``trim_en``, ``avg_shift``, ``trim_shift``, ``trim_max``,
       ``oc_phase_limit``, ``oc_persist``, ``neg_limit``
   * - ``stage_isense_valid[k]``, ``stage_isense[k]``
     - in
     - Signed current sample, 50 mA per LSB
   * - ``stage_temp_valid[k]``, ``stage_temp[k]``
     - in
     - Temperature sample, 1 degC per LSB
   * - ``pm_all_role[k]``
     - in
     - Channel roles
   * - ``dpwm_all_period_tick``
     - in
     - Master period start
   * - ``xs_all_ctrl``
     - in
     - Uses ``takeover`` and ``resume_ok``
   * - ``xs_all_mirror``
     - in
     - Uses the mirrored trims
   * - ``bal_all_iavg[k]``
     - out
     - Average phase current, 50 mA per LSB
   * - ``bal_all_itotal``
     - out
     - Sum of the averages of powered channels, 13 bits signed
   * - ``bal_all_temp[k]``
     - out
     - Latest temperature sample
   * - ``bal_dpwm_trim[k]``
     - out
     - Signed duty trim in duty LSBs (1/16 count)
   * - ``bal_xs_trim[k]``
     - out
     - ``bal_dpwm_trim[k]`` for the state mirror, ``MAX_CH`` wide, 0 at and
       above ``NUM_CH``
   * - ``bal_dpwm_oc_fast[k]``
     - out
     - Latest sample above ``oc_phase_limit``
   * - ``bal_dpwm_neg_limit[k]``
     - out
     - Latest sample below ``-neg_limit``
   * - ``bal_dpwm_izero[k]``
     - out
     - Latest sample at or below 0
   * - ``bal_pm_phase_fault[k]``
     - out
     - One-cycle pulse, persistent overcurrent
   * - ``bal_prot_event[k]``
     - out
     - OC_PHASE event, in the same cycle as the phase fault, or NEG_CURRENT
       event
   * - ``bal_gate_en``
     - out
     - Registered enable of the averaging and trim clock gate
   * - ``bal_scrub_tmr_err``
     - out
     - A persistence register saw a disagreement in the last cycle

A channel is powered when its role is WAKING, JOINING, ACTIVE or SHED.

Level flags and temperature
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three flags of channel k are loaded from the sample in the cycle after
``stage_isense_valid[k]`` and hold until the next sample. Comparisons are
signed against the unsigned 10-bit limits, so an ``oc_phase_limit`` of 511 or
more never trips and a ``neg_limit`` of 0 trips on any negative sample. The
flags do not depend on the role. ``bal_all_temp[k]`` is loaded from
``stage_temp[k]`` in the cycle after ``stage_temp_valid[k]``.

Averages and total
~~~~~~~~~~~~~~~~~~

Each average is held with 10 fractional bits below the current LSB. For a
sample ``x`` of a powered channel, one cycle after its valid, the average
``A`` becomes

``A + round((x * 2^10 - A) / 2^avg_shift)``

where the division is an arithmetic right shift with rounding half up, so
the time constant is ``2^avg_shift`` samples. The difference is taken in the
cycle of the valid and the shift and add one cycle later, so samples of one
channel must be at least three cycles apart (the stages deliver one every 16
cycles). Only ACTIVE and JOINING channels are averaged. The average of any
other channel is cleared to zero within five cycles, because a channel that
stops switching carries no current a few microseconds later, and averaging
biased SHED phases would keep the gate open at light load.
When the update falls in the cycle after a period tick, it is applied one
cycle later.

``bal_all_iavg[k]`` is ``A`` rounded to the current LSB (half up, saturated
at 511) and follows ``A`` by one cycle. ``bal_all_itotal`` is the sum of
``bal_all_iavg`` over the powered channels and follows by one more cycle.
Since WAKING and SHED averages are zero, this is the current of the
switching channels. During a transient all-on, SHED channels carry current
that is not counted.

Trims
~~~~~

The trims work on period sums rather than on the averages. The sum ``P_k``
of channel k adds every sample of the channel while it is ACTIVE or JOINING,
from the cycle after one period tick up to and including the next tick
cycle, and it restarts from zero at every tick. It is cleared while the
channel does not switch. At the tick the finished sum is copied into a
snapshot that holds for one period. At P = 192 every stage delivers 12
samples a period, so ``P_k`` is 12 times the mean sampled current.

We use the sum because the inductor ripple is several amperes peak to peak
at full load, and an exponential average read at the tick still holds part of
it. That part depends on where the channel's pulse sits against the tick, so
every phase got a fixed share error of its own, and the error moved whenever
a swap renumbered the interleave. A sum over exactly one period contains
whole ripple cycles and has no such error.

The set of ACTIVE channels is taken at the period tick. In the cycle after
it the unit forms ``S``, the sum of the snapshots of those channels, and
``N``, their count. The share error ``N * P_k - S``, its shift and the
integrator update then take one cycle each, so the trim integrator ``T`` of
every channel that was ACTIVE at the tick and still is becomes

``T - round((N * P_k - S) * 2^8 / 2^(4 + trim_shift))``

four cycles after the tick, clamped to ``+-trim_max * 2^8``. ``T`` keeps 8
fractional bits below the duty LSB. A channel that carries more than the
average share has a positive ``N * P_k - S``, so its trim falls and its duty
falls. The gain is ``2^-trim_shift`` duty LSB per period for each current LSB
of ``(N * P_k - S) / 16``, which is 0.75 times the gain per current LSB of
the share error of the means at P = 192. The comparison needs no divide,
because the share ``S / N`` is never formed.

``bal_dpwm_trim[k]`` is ``T`` rounded half up to the duty LSB and is loaded
one cycle after the integrator, five cycles after the tick. It is 0 whenever
``trim_en`` is low or the channel is not ACTIVE (from the cycle after), and
then the integrator is cleared within two cycles, so a channel that comes
back starts from zero.

The fractional width of ``T`` and the rounding were chosen by the sweep
described in the balance sizing note. The sums are exact, so they need no
fractional bits. A sum holds 15 bits signed, enough for 32 samples at full
scale where the longest period of 255 counts gives at most 16. ``trim_shift``
and ``trim_max`` are copied into local registers, so a commit reaches them
one cycle later.

A takeover with ``xs_all_ctrl.resume_ok`` in cycle t loads every trim
integrator from the mirror at the end of cycle t + 1, with the mirrored trim
k times 2^8 clamped to ``+-trim_max * 2^8``. The load has priority over the
update and the clear of that cycle, and ``bal_dpwm_trim[k]`` shows the loaded
trim in cycle t + 3. The normal rules then go on, so the trim of a channel
that is not ACTIVE after the takeover is cleared again, which is the case
for every powered phase after an unplanned takeover.

Overcurrent persistence
~~~~~~~~~~~~~~~~~~~~~~~

A period counts as an overcurrent period for channel k if it had at least one
sample and every sample in it, including one in the tick cycle itself, was
above ``oc_phase_limit``. We require every sample because the ripple peaks of
a healthy, heavily loaded phase can cross the limit in many periods, and the
DPWM already ends those pulses early through ``bal_dpwm_oc_fast``. At each
tick the count of consecutive overcurrent periods rises, and any other period
clears it. At the tick that completes ``oc_persist`` consecutive periods (0
counts as 1) the count clears, and in the next cycle ``bal_pm_phase_fault[k]``
pulses together with the event below. If the overcurrent continues, another
fault follows every ``oc_persist`` periods. The count and the per-period flags
are held at zero while the channel is not powered, so a retired or spare
channel never faults. They are voted together (``g_persist[k].u_persist``).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Event field
     - Value
   * - ``code``
     - OC_PHASE
   * - ``channel``
     - k
   * - ``value``
     - The latest sample above the limit, sign-extended to 16 bits

Negative current events
~~~~~~~~~~~~~~~~~~~~~~~

When a sample of a powered channel k is below ``-neg_limit``, the same
comparison that sets ``bal_dpwm_neg_limit[k]``, a NEG_CURRENT event is sent
on ``bal_prot_event[k]`` in the next cycle, unless one was already sent for
that channel since the last period tick. So there is at most one event per
channel and period, taken from the first such sample. As with the
overcurrent count, a sample in the tick cycle belongs to the period that
ends there. For example, with a channel under the limit in the tick cycle
and again 16 cycles later, two events are sent, one for each period. The
role is the one in the cycle of the sample, and a channel that is not
powered never raises the event.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Event field
     - Value
   * - ``code``
     - NEG_CURRENT
   * - ``channel``
     - k
   * - ``value``
     - The sample, sign-extended to 16 bits

A sample cannot be over the overcurrent limit and under the negative one at
once, and the overcurrent event needs every sample of its period over the
limit, so the two events never fall in the same cycle. ``bal_pm_phase_fault``
stays low for a NEG_CURRENT event. The negative limit also acts during a
down-ramp of a pre-biased start above target, where it holds the phases by
design, so such a start raises these events too. The flag that allows one
event per period is not voted. An upset there can drop or add one event,
and the next tick clears it.

Gate activity
~~~~~~~~~~~~~

``bal_gate_en`` is high in the cycle after any sample of a switching
channel, in the four cycles after a period tick, in the cycle after a
takeover, and while an average or an integrator is being cleared. With one switching phase sampled every 16 cycles
and a period of 192, it is high in 16 of every 192 cycles (8.3 %), whether or
not the other stages are biased. Each further switching stage that samples in
a cycle of its own adds one cycle in 16.
