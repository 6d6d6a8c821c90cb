Current balance
---------------

The balance unit (``tk_balance``) captures every stage's current and
temperature samples, keeps an exponential average of each phase current,
sums the averages into the total current, and trims the duty of each ACTIVE
channel toward an equal share of the per-period current sums. It also flags per-phase overcurrent, the
negative current limit and the zero crossing for the DPWM, turns an
overcurrent that persists into a phase fault, and reports negative current
events to protection. Beside it, the detector block (``tk_balance_detect``)
watches every phase for a stuck current sensor, an open phase and a shorted
phase, and retires a faulty phase through the same phase fault output.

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
       ``oc_phase_limit``, ``oc_persist``, ``neg_limit`` and the detector
       fields of ``DETECT`` and ``DETECT_TIME``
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
   * - ``stage_pwm[k]``, ``stage_pwm_en[k]``
     - in
     - Channel pins as driven by the DPWM
   * - ``dpwm_all_chan_duty[k]``
     - in
     - Channel duty registers of the DPWM
   * - ``seq_all_ctrl``
     - in
     - Uses ``run``, ``hold``, ``ramping`` and ``diode_emul``
   * - ``pm_dpwm_ctrl``
     - in
     - Uses ``skip_mode``
   * - ``trans_all_ctrl``
     - in
     - Uses ``allon`` and ``blank``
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
     - Latest sample below ``-neg_limit`` or at full scale
   * - ``bal_dpwm_izero[k]``
     - out
     - Latest sample at or below 0
   * - ``bal_pm_phase_fault[k]``
     - out
     - One-cycle pulse, persistent overcurrent or a detector fault, from a
       voted register (``u_phase_fault``) because it retires the channel
   * - ``bal_prot_event[k]``
     - out
     - OC_PHASE, STUCK, OPEN or SHORT event, in the same cycle as the phase
       fault, or NEG_CURRENT event
   * - ``bal_gate_en``
     - out
     - Registered enable of the averaging and trim clock gate
   * - ``bal_scrub_tmr_err``
     - out
     - A persistence or detector register saw a disagreement in the last
       cycle

A channel is powered when its role is WAKING, JOINING, ACTIVE or SHED.

Level flags and temperature
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three flags of channel k are loaded from the sample in the cycle after
``stage_isense_valid[k]`` and hold until the next sample. Comparisons are
signed against the unsigned 10-bit limits, so an ``oc_phase_limit`` of 511 or
more never trips and a ``neg_limit`` of 0 trips on any negative sample. The
flags do not depend on the role. ``bal_all_temp[k]`` is loaded from
``stage_temp[k]`` in the cycle after ``stage_temp_valid[k]``.

A sample of 511 or -512 is at *full scale*. It also sets
``bal_dpwm_neg_limit[k]``, whatever the limits, so the DPWM tri-states the
channel until its next period start, as for a negative current. Such a
sample means either a current far beyond the stage rating or a sensor that no
longer follows the current, and in neither case may the low side stay on. A
sensor pinned at 511 would otherwise hold ``bal_dpwm_oc_fast`` high and keep
the low side on with no pulse, while its reading of +511 keeps the negative
limit from ever cutting it, so the phase would sink current without bound.
Tri-stated, the phase freewheels through the body diodes and its current
decays toward zero from either direction. A healthy phase at its rating
stays far below full scale (see Rail faults), and a phase that does reach it
is cut for the rest of its period only. The NEG_CURRENT event
keeps its own comparison (see Negative current events), so a sample of 511
raises none.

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
cycles). A full-scale sample leaves ``A`` unchanged. Only ACTIVE and JOINING
channels are averaged. The average of any
other channel is cleared to zero within five cycles, because a channel that
stops switching carries no current a few microseconds later, and averaging
biased SHED phases would keep the gate open at light load.
When the update falls in the cycle after a period tick, it is applied one
cycle later.

``bal_all_iavg[k]`` is ``A`` rounded to the current LSB (half up, saturated
at 511) and follows ``A`` by one cycle. ``bal_all_itotal`` is the sum of
``bal_all_iavg`` over the powered channels and follows by one more cycle.
An average above ``oc_phase_limit`` enters the sum as ``oc_phase_limit``,
unless the average of every ACTIVE channel is above it (with no ACTIVE
channel nothing is clipped). Since WAKING and SHED averages are zero, this is the
current of the switching channels. During a transient all-on, SHED channels
carry current that is not counted.

Because a full-scale sample does not move the average, a channel whose
sensor is pinned enters the total with the average it had before, which is
its share of the load. One bad sensor therefore cannot take the total past
``oc_total_limit`` and start a hiccup before the stuck detector retires the
phase. At 48 A the five other phases and the held share add up to about
48 A, well below the reset limit. A real rail overcurrent still reaches the total,
because the current of a phase passes through the samples below full scale
on its way up, and in a short every phase is cut at full scale and decays
through them again every period. The total then follows the phases at the
average's time constant, as it does for any overcurrent below full scale.

A sensor stuck between ``oc_phase_limit`` and full scale does move the
average, and the stuck detector reports it as SHORT only at the end of its
first whole period (see Stuck sensor). In the small build at 24 A a sensor
stuck at 400 (20 A) takes its average from 8 A toward 20 A within that
time, and the unclipped total would pass the reset ``oc_total_limit`` of
36 A and start a hiccup before the verdict. With the clip the stuck channel
counts 14 A at most. The clip hides no real overcurrent of a single fault,
for these reasons.

* The DPWM cuts a healthy phase pulse by pulse at ``oc_phase_limit``, so its
  average stays below the limit, and a rail overload with every phase under
  its limit reaches the total unchanged.
* An average above the limit belongs to a phase that the DPWM cannot hold,
  a shorted stage or a sensor that no longer follows its current. The level
  flags, the overcurrent persistence and the detectors work on the samples,
  so such a phase is still cut, counted and retired.
* In a short of the output every ACTIVE average goes above the limit, the
  clip ends and the total follows the phases. If a second fault holds one
  sensor under the limit, the other phases count at most
  ``oc_phase_limit`` each, which with the reset fields stays under
  ``oc_total_limit``, and undervoltage ends the short instead.

The unit tests ``bal_phase_limit_total_large`` and ``_small`` check the
clip against the averages, and ``top_detect_stuck_high_24a_small`` requires
the SHORT retirement without a hiccup.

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
every phase would get a fixed share error of its own, and the error would move
whenever a swap renumbers the interleave. A sum over exactly one period contains
whole ripple cycles and has no such error.

The set of ACTIVE channels is taken at the period tick. In the cycle after
it the unit forms ``S``, the sum of the snapshots of those channels, and
``N``, their count. The share error ``N * P_k - S``, its shift and the
integrator update then take one cycle each, so the trim integrator ``T`` of
every channel that was ACTIVE at the tick and still is becomes

``T - round((N * P_k - S) * 2^8 / 2^(4 + trim_shift))``

four cycles after the tick, clamped to ``+-trim_max * 2^8``, provided the
sequencer regulated in every cycle of the period that ends at the tick
(``seq_all_ctrl.run`` high, ``ramping`` and ``hold`` low, the tick cycle
included). After any other period every ``T`` keeps its value. The first
period after reset does not count. ``T`` keeps 8 fractional bits below the
duty LSB. A channel that carries more than the average share has a positive
``N * P_k - S``, so its trim falls and its duty falls. The gain is
``2^-trim_shift`` duty LSB per period for each current LSB of
``(N * P_k - S) / 16``, which is 0.75 times the gain per current LSB of the
share error of the means at P = 192. The comparison needs no divide, because
the share ``S / N`` is never formed.

The periods that update ``T`` are the *counted periods*. The first 128
counted periods after ``run`` rises use ``trim_shift - 1`` in place of
``trim_shift`` (0 stays 0), so the trims learn at twice the gain while they
settle after a start. The count restarts whenever ``run`` is low. It is a
plain register, since an upset there only moves the end of the faster phase.

``bal_dpwm_trim[k]`` is ``T`` rounded half up to the duty LSB and is loaded
one cycle after the integrator, five cycles after the tick. It is 0 whenever
``trim_en`` is low or the channel is not ACTIVE (from the cycle after). The
integrator is then cleared within two cycles, unless the channel is WAKING
with ``trim_en`` high, so a channel that comes back from SPARE, SHED or
RETIRED starts from zero. A WAKING channel keeps its integrator because only
an unplanned takeover takes an ACTIVE phase back to WAKING, and that phase
should return with its mirrored trim.

We hold the trims through a ramp because its shares say nothing about the
phases. The duty word moves on purpose, the phases run in diode emulation
below the target, and in the first period after ``run`` rises every channel
may start at its own offset. In the small build at 6 A the channel at offset
0 carries most of the charge current of the up-ramp for about 80 periods,
and without the hold the integrator would learn a trim of -6 duty LSB from
it. At the reset gain such a trim takes about a millisecond to unwind, and one
duty LSB moves a phase by about 0.5 A, so a spare swap in that time would end
with the shares 13 % apart. The DPWM's sample correction skips the same periods for the
same reason.

Held through the ramp, the trims start from zero when the rail begins to
regulate, and at the reset gain they need about 125 periods (300 us) per
time constant to reach the phases' mismatch. The faster start halves that,
and its gain lies within the range of ``trim_shift`` (4 to 12) that the
balance sizing sweep ran. The factor of two and the 128 periods were chosen
on the small build's shorted low side cases at 6 A and 24 A, which a fourfold
gain over 64 or 128 periods does not both pass.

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
that is neither ACTIVE nor WAKING after the takeover is cleared again. After
an unplanned takeover every powered phase is WAKING, shows 0 and keeps its
loaded trim, which it shows again from the cycle after it is ACTIVE.

A controller that does not own the drive sees the currents of stages that
its twin drives, so its detectors would find a short or a stuck sensor on
every phase. While ``xs_all_ctrl.standby`` is high, in the cycle of
``xs_all_ctrl.takeover`` and up to the second ``dpwm_all_period_tick`` after
it, the unit therefore raises no ``bal_pm_phase_fault`` and no event from
the detectors, the overcurrent or the negative limit. The window after the
takeover covers the verdicts on periods that the controller did not drive.
The fast overcurrent and negative-limit outputs to the DPWM are not gated.

The sample-by-sample short (see Shorted phase) is the exception. It is
judged from the cycle after ``xs_all_ctrl.takeover``, because a new owner
biases every powered phase at the takeover, and a shorted high side then
clips its sensor at full scale within about eight samples, long before the
second period tick, after which no sample rises any more. The short needs no
window of its own, because no sample is off while ``xs_all_ctrl.standby`` or
``xs_all_ctrl.takeover`` is high and the short count clears in those cycles.

Phase shares
~~~~~~~~~~~~

The share of a phase is the mean of its inductor current over a window of
exactly 20 switching periods, that is 20 P clock cycles (48 us at P = 192),
with the current taken once every clock cycle. The spread is the largest
difference between the share of one switching phase and the mean share of
all switching phases, as a fraction of that mean. After a spare swap the
spread must be at most 10 %, and the window ends 500 us after the fault (the
second fault where there are two), because that is when the cover must be
complete. Full load is 8 A per default active phase, which is 48 A in the
large build and 24 A in the small build.

We measure over whole periods because every phase carries a triangular
ripple of about 7 A peak to peak at 5 V in and 0.8 V out, whatever its load,
and the ripple adds up to zero only over a whole period. A window with part
of a period left over keeps a piece of the ripple, up to about 0.025 A, and
the piece is different for every phase because each pulse sits at its own
offset. Twenty periods are short against the 500 us of the cover, so the
figure gives the shares at the end of the swap rather than an average over
it.

Overcurrent persistence
~~~~~~~~~~~~~~~~~~~~~~~

A period counts as an overcurrent period for channel k if it had at least one
sample and every sample in it, including one in the tick cycle itself, was
above ``oc_phase_limit``. A full-scale sample of 511 counts like any other.
We require every sample because the ripple peaks of a healthy, heavily
loaded phase can cross the limit in many periods, and the DPWM already ends
those pulses early through ``bal_dpwm_oc_fast``. At each tick the count of
consecutive overcurrent periods rises, and any other period clears it. At
the tick that completes ``oc_persist`` consecutive periods (0 counts as 1)
the count clears, and in the next cycle ``bal_pm_phase_fault[k]`` pulses
together with the event below. If the overcurrent continues, another
fault follows every ``oc_persist`` periods. The count and the per-period flags
are held at zero while the channel is not powered, so a retired or spare
channel never faults. They are voted together (``g_persist[k].u_persist``).

A sensor pinned at 511 makes every whole period an overcurrent period,
although its phase is cut at full scale and carries little current. We keep
it in the count so that the phase is still retired, and a spare called in,
when the stuck detector is switched off (``stuck_en`` low). Otherwise the
rail would run one phase short for good. With ``stuck_en`` high the stuck
detector reports the same sensor first (see Events and priority). A sensor
pinned at -512 or below ``-neg_limit`` is never above the limit, so only the
stuck detector retires it.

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
limit, so the two events never fall in the same cycle. A detector event in
the same cycle takes the port instead (see Events and priority below). ``bal_pm_phase_fault``
stays low for a NEG_CURRENT event. The negative limit also acts during a
down-ramp of a pre-biased start above target, where it holds the phases by
design, so such a start raises these events too. The flags that allow one
event per period are voted (``u_neg_raised``), because a flag set by an
upset would drop the channel's next event.

Phase fault detectors
~~~~~~~~~~~~~~~~~~~~~

The detectors look at each channel's own samples, its pins and the state of
the rail, and answer three questions. Does the sensor still move while the
phase switches (stuck sensor)? Does a phase that switches with a normal duty
carry current while its neighbours do (open phase)? Does the current rise
where the power train can only let it fall (shorted phase)? A detector that
decides retires the phase through ``bal_pm_phase_fault[k]``, which the phase
manager acts on like an overcurrent fault, so the spare swap starts as for
any other retirement. The fields are in ``DETECT`` and ``DETECT_TIME`` (see
the register part).

A short is judged sample by sample and retires the phase at once. Stuck and
open phases are judged once per period and retire the phase after its
running pulse has ended, so retirement never cuts a pulse of a phase that may
still be healthy.

Terms
^^^^^

The following terms are used for channel k.

* The channel is *high* in a cycle when ``stage_pwm[k]`` and
  ``stage_pwm_en[k]`` are both 1 in that cycle.
* ``x`` is a sample of the channel (the cycle with ``stage_isense_valid[k]``)
  and ``x'`` the channel's previous sample, whatever the role was. ``x'`` is
  0 for the first sample after reset.
* A sample is *off* when, in every one of the 24 cycles up to and including
  the cycle of ``x``, the channel was not high and ``xs_all_ctrl.standby``
  and ``xs_all_ctrl.takeover`` were low. That is one sample interval of 16
  cycles and 8 more, so the current sense may lag the pins by up to 8 cycles
  (100 ns).
* *Full scale* is as under Level flags and temperature.
* A *period* is the same as for the period sums: from the cycle after one
  period tick up to and including the next tick cycle. A sample in the tick
  cycle belongs to the period that ends there.
* The channel is *powered* in a cycle when its role is WAKING, JOINING,
  ACTIVE or SHED, as elsewhere in this unit.
* A period is *regular* for the channel when, in every cycle of the period,
  its role is ACTIVE, ``seq_all_ctrl.run`` is high, and
  ``seq_all_ctrl.diode_emul``, ``pm_dpwm_ctrl.skip_mode``,
  ``trans_all_ctrl.allon`` and ``trans_all_ctrl.blank`` are low.
* The channel *moves* in a period when at least one of its samples in the
  period differs from the sample before it by more than ``stuck_band``
  (``|x - x'| > stuck_band``).
* A sample is *extreme* when it is full scale, below ``-neg_limit`` or above
  ``oc_phase_limit``.
* A period is a *rail overcurrent* when at least one channel was ACTIVE in
  every cycle of the period, and every such channel had at least one extreme
  sample in the period or in the period before it.
* A period is *overridden* for the channel when ``trans_all_ctrl.allon``
  or ``trans_all_ctrl.blank`` is high in at least one cycle of it, and in
  every cycle of it the channel is ACTIVE, ``seq_all_ctrl.run`` is high, and
  ``seq_all_ctrl.diode_emul`` and ``pm_dpwm_ctrl.skip_mode`` are low. It is
  the period that would have been regular but for the transient path.
* A period is *left to protection* when ``seq_all_ctrl.run`` was low or
  ``seq_all_ctrl.diode_emul`` high in at least one cycle of it, or when it is
  a rail overcurrent.

Shorted phase
^^^^^^^^^^^^^

A sample of a powered channel counts toward a short when either of these
holds:

* *Rise while off*: the sample is off, and either ``x`` is below 511 with
  ``x >= short_rise`` and ``x - x' >= short_rise``, or ``x`` is 511 and the
  short count of the channel is above zero.
* *Negative runaway*: ``x < -neg_limit``, ``x' < -neg_limit``, ``x < x'``
  and ``x`` is not -512.

The short count of the channel rises by one with every counting sample and
clears with every off sample that does not count, and in every cycle with
``xs_all_ctrl.standby`` or ``xs_all_ctrl.takeover`` high. A sample that is
neither off nor counting leaves the count as it is. When a counting sample
brings it to ``short_count`` (0 counts as 1), the count clears and
``bal_pm_phase_fault[k]`` pulses two cycles after that sample (sample in
cycle ``s``, pulse in ``s + 2``), together with the SHORT event.

A healthy phase cannot do either. While the channel is not high the switch
node sits at ground or a diode drop below it, so a positive current can only
fall, by about 14 LSB per sample at 0.8 V, and a negative current can only
rise toward zero and stop there, which ``x >= short_rise`` excludes. A
negative current below the limit is cut by the DPWM (the phase is
tri-stated from the cycle after the flag) and then returns toward zero
through the high-side body diode, by about 70 LSB per sample. Two samples
below the limit of which the second is lower therefore only occur when the
low side stays on although the DPWM has turned it off. A sensor stuck below
the limit gives equal samples and is left to the stuck detector.

A shorted high side raises the current by about 76 LSB per sample with the
reset plant (5 V in, 220 nH), and ``bal_dpwm_oc_fast`` stops the next pulses
once the current passes ``oc_phase_limit``. With the reset fields the short
is therefore decided by the second counting off sample taken at least one
sample interval after it starts (the first sample may see only a few cycles
of the rise). A sample taken while the channel is high, or within 24 cycles
after, cannot tell the rise of a short from that of a pulse, so it holds the
count. When a short starts shortly before the channel's period start, its
pulse runs on top of the short, and an off sample that saw the rise before
the pulse keeps its count through it. The first off sample after the pulse
then decides.

The current of such a short can pass full scale within one sample of the end
of the pulse. A clipped sensor cannot show the rest of the rise, so a sample
of 511 counts while the count is above zero. For example, with the samples
201, 276, 352 and 428 taken while the channel is high and then 503 and 511
off, the 503 counts as a rise of 75 and the 511 decides. A sample of 511 never starts a count,
because a sensor that jumps to full scale and stays there looks the same.
Such a sensor is left to the pinned condition and reported as STUCK (see
Stuck sensor). Both events retire the phase and call the spare in the same
way, and only the log entry and the time differ. Note that a short whose
current is already clipped at its first counting sample is not decided by
the samples either. Its phase is cut at full scale in every period and it
is retired by the pinned condition as STUCK.

The first off sample comes at most 24 + 15 cycles after the end of the pulse
that runs during the short, and a short that starts more than about 35
cycles ahead of the pulse is decided by two off samples before it. With a
pulse of 36 counts (12 A per phase at 0.8 V) the pulse on
``bal_pm_phase_fault`` therefore follows the start of the short by at most
about 110 cycles (1.4 us), wherever in the period the short starts. A
transient all-on that overlaps the short holds every pin high, so it adds
its length to that time. The unit tests ``bal_detect_short_start_8a``, ``_10a`` and ``_14a`` (both
builds) place a short on every ACTIVE channel at each of the 48 cycles before
the channel's period start, and on channel 0 at every fifth cycle of the rest
of the period, at that current per phase. They require SHORT within 110
cycles and check every cycle against the model.

After an unplanned takeover the new owner biases a shorted phase as WAKING
in the cycle after the takeover. The first sample that can count comes 24 to
39 cycles after the takeover cycle, when every pulse of the old owner has
reached the sensor, and the second one decides. With the reset fields the
channel is therefore RETIRED and loses its bias 43 to 58 cycles after the
takeover cycle, before its first pulse and well before the sensor clips.

A period also counts as a short (*overcurrent at minimum duty*) when it is
not left to protection, the channel was powered in every cycle of the period,
had at least one sample in it, every sample in it was above
``oc_phase_limit`` and below 511, and the channel was never high in the
period. The DPWM starts no pulse while
``bal_dpwm_oc_fast`` is high, so such a channel runs at no duty at all, and
a healthy one would lose several amperes in the period. The phase fault then
pulses two cycles after the tick cycle (tick in ``t``, pulse in
``t + 2``), together with the SHORT event.

Because the phase manager retires the channel in the cycle after the pulse
and the DPWM drive gate tri-states a RETIRED channel in the same cycle, the
pins of a shorted channel are tri-stated three cycles after the sample (or
the tick) that decided. The stage bias drops in that cycle as well.

Stuck sensor
^^^^^^^^^^^^

A period counts as stuck for the channel when either of these holds:

* *Frozen*: the period is regular for the channel, the channel was high in
  at least one cycle of the period, it does not move in the period, at least
  one of its samples in the period has ``|x| > open_band``, and at least one
  other channel, for which the period is also regular, moves in it.
* *Pinned*: the channel was powered in every cycle of the period, had at
  least one sample in it, every sample in it was full scale or below
  ``-neg_limit``, and the period is not left to protection. A rail
  overcurrent does not stop a pinned count that is already running, so a
  period that is a rail overcurrent still counts when the channel's previous
  period raised its stuck count as a pinned period (see Rail faults).

A frozen period needs another phase that moves, which is how we tell a stuck
sensor from a rail whose current really does not change. The pinned condition
likewise leaves out a rail overcurrent (see Rail faults), so with a single
ACTIVE phase neither condition retires it. A sample near zero is left to the
open detector, because an open phase and a sensor stuck at zero look the same,
so a sensor stuck within ``open_band`` of zero is reported as OPEN. A sensor
stuck above ``oc_phase_limit`` but below full scale blocks every pulse through
``bal_dpwm_oc_fast``, which the samples cannot tell from a short, so it is
reported as SHORT (overcurrent at minimum duty) after one whole period. A
healthy phase that is high in a regular period has at least a pulse of
``min_on`` counts and the low side on for the rest of the period, so the
sample interval that holds the pulse steps by more than 10 LSB even at a low
output voltage. We require the pulse because a phase without one, for example
at zero duty near the end of a soft stop, can decay by less than
``stuck_band`` per sample.

The stuck count rises at every tick that ends a stuck period, holds its
value at a tick that ends an overridden period that is not stuck, and clears
at every other tick. At the tick that brings it to ``stuck_periods`` (0
counts as 1) it clears and the fault becomes pending (see Release below).

An override of the transient path therefore delays a retirement by the
periods it touches and never restarts a count. For example, a stuck sensor
whose count stands at 5 when a 3-period
all-on starts resumes at 5 in the first regular period after it, and the
fault becomes pending no later than ``stuck_periods`` + 1 + 3 periods after
the sensor stuck (the first period is partial). The same holds for the open
count below.

The top-level tests ``top_detect_stuck_override_24a``,
``top_detect_open_override_24a`` and ``top_detect_stuck_override_small``
start an all-on with a load step two (open: four) periods into the count and
require the retirement within the count, the partial period, the periods the
override touches and one period for the release, plus the longest pulse.

Open phase
^^^^^^^^^^

A period counts as open for the channel when all of these hold:

* the period is regular for the channel,
* the channel was high in at least one cycle of the period,
* ``dpwm_all_chan_duty[k]`` was at least ``open_duty`` in every cycle of the
  period,
* the channel had at least one sample in the period, and every sample in
  it had ``|x| <= open_band``,
* the other phases are *loaded* (see below).

With the reset ``open_duty`` of 256 (16 counts) a healthy phase has a ripple
of about 3.8 A peak to peak, so one of its twelve samples is always well
outside ``open_band``.

Each channel keeps an *open margin*, the sum of ``x - open_current`` over its
samples of the period, so a margin of 0 or more means that the samples
average at least ``open_current``. The other phases of channel k are loaded
when, in the tick cycle, at least one other channel is ACTIVE and has a
sample in the period, and the margins of all other ACTIVE channels add up to
0 or more. The margins are taken as they stand in the tick cycle, so a sample
in the tick cycle or in the cycle before it is left out of this sum (it
still counts for the channel's own conditions). With samples every 16 cycles
that removes at most one sample per channel.

We judge the other phases together and over the period. The exponential
average read at the tick keeps about a quarter of the ripple's fundamental,
up to about 0.75 A at 0.8 V out, and which phase reads low depends on where
its pulse sits against the tick. After a phase opens, the remaining phases
also share unequally until the trims catch up, so one of them can carry well
under the mean for tens of periods. A test on every phase alone would miss open
phases at 12 A for both reasons. The sum over the phases and over the period
has neither problem and still answers the question whether the rail carries
current.

The open detector is specified down to 12 A on the rail in the large build
and 6 A in the small build. At those loads every phase carries 2 A before the
fault, and the remaining phases carry 2.4 A (large) or 3 A (small) once the
voltage loop has answered. The reset ``open_current`` of 1.5 A lies below
both, so the count starts with the first open period and does not wait for
the loop. Because the margins are summed over the others, the 0.5 A left
before the fault also covers an open phase that carried more than its share,
up to 1 A more in the small build and 2.5 A more in the large one. Below ``open_current`` per remaining phase an open phase is not
found, and such a light load needs none of its current anyway. The open count rises at every tick that ends an open
period, holds its value at a tick that ends an overridden period that is not
open, and clears at every other tick. At the tick that brings it to
``open_periods`` (0 counts as 1) it clears and the fault becomes pending.

The detector fields, ``oc_phase_limit`` and ``neg_limit`` are copied into
local registers of the detectors, so a commit reaches them one cycle later.

Rail faults
^^^^^^^^^^^

A short of the output, or a load that the phases together cannot carry,
drives every phase into the same overcurrent. Each phase then samples at full
scale, where it is tri-stated, or sits above ``oc_phase_limit`` with its
pulses blocked by ``bal_dpwm_oc_fast``, and its own samples cannot tell this from a pinned
sensor or a shorted phase. It is a rail fault. Protection answers it with
undervoltage or total overcurrent and a hiccup, while a phase retired for it
would only be replaced by a spare that sees the same current, and the spares
would all be spent on one fault of the rail. The pinned condition and the
overcurrent at minimum duty therefore never count a period left to
protection, for any channel, and the stuck count clears at its tick. A sensor pinned on one
phase is still found, because the other ACTIVE phases carry their normal
share. We use the same idea as for the frozen condition and compare a phase
with the others.

One extreme sample per phase in two periods is enough, because in a short
the pulse-by-pulse limit keeps each phase close to ``oc_phase_limit``. A
phase is blocked while it is over the limit and decays slowly with the output
at ground. Once it is below the limit it waits for its own next period start,
up to a whole period, and its next pulse takes it over the limit again,
because with the output at ground one pulse adds more than the phase loses
in a period. So a phase can spend a whole master period just under the limit
while a neighbour spends the same period above it without a pulse, but no
phase goes two periods without an extreme sample. The phases reach the limit
at different times and do not stay in step. A healthy phase at its share of
the rated load stays below the reset limit (8 A and half of a 7 A ripple are
230 LSB against 280), so a single faulty phase does not make a rail
overcurrent as long as the others keep their share. When every phase reaches
the limit in every period, for example a load far above the rating or a
limit set below the load, a pinned sensor or a shorted phase is left to
protection as well. An all-on of the transient path that takes every phase
to the limit makes its period and the next a rail overcurrent, which delays
a pinned detection by at most ``stuck_periods`` + 1 periods.

A pinned sensor is the exception. Its phase is cut at full scale in
every period and carries nothing, so the others take its share. In the small
build the two phases left at 24 A carry 12 A each, and their ripple peaks
(12 A and half of 7 A are 310 LSB) pass the limit from about the third
period after the fault. Every period is then a rail overcurrent of the
fault's own making, and the stuck count would clear for ever. A pinned count
that is already running therefore goes on through a rail overcurrent. A
period that is pinned for the channel counts when the channel's previous
period raised its stuck count as a pinned period, whether it is a rail
overcurrent or not. Periods with ``run`` low or ``diode_emul`` high still
clear the count. In a fault of the whole rail the phases reach the limit
within a period of each other, and the look back to the period before leaves
no phase a first pinned period outside a rail overcurrent. The flag that
records a running pinned count is voted with the counts.

While ``run`` is low (PREBIAS, HICCUP, LATCHED, OFF) no phase switches, and
each current decays from wherever the rail left it. After a short with
``oc_phase_limit`` at 511 the phase currents can be several times full scale
and unequal, so a healthy phase can read full scale for several periods after
its neighbours have fallen, while tri-stated. Such a period is left to
protection as a whole, and a pinned sensor is found after the restart.

The up-ramp of a start (``diode_emul`` high) is left to protection for a
similar reason. Undervoltage is masked in RAMP, so a start into a short of the
output shows only in the phase currents. With no phase limit the phases
reach full scale at times set by their first pulses, and a phase whose first
pulse after a hiccup is long can be pinned for several periods before the
others get there, which the comparison of the phases cannot absorb. The
phases are compared again once the ramp has ended, so a pinned sensor at
start is found then.

Only channels that are ACTIVE for the whole period are compared. A JOINING
channel runs the join ramp, which holds its current near zero at first, so
into a short it can take several periods to reach the limit, and a WAKING or
SHED channel does not switch. A period with no channel ACTIVE throughout, for
example the one in which the last ACTIVE phase is replaced, is not a rail
overcurrent. Such a single period adds one to a count, and the next rail
overcurrent period clears it again.

The other conditions stay quiet in a rail fault without an exception. With
the output at ground the switch node of a phase that is not high sits at
ground or a diode drop below it, so its current can only fall and no sample
rises while off. A sinking phase is cut by the negative limit, also while
protection holds the low sides on for an overvoltage, so its samples return
toward zero and there is no negative runaway. The open condition needs
samples near zero while the other phases are loaded, and the frozen condition
needs another phase that moves.

With a single ACTIVE phase every period in which it has an extreme sample is
a rail overcurrent, so that phase is watched only by the two sample
conditions and by protection. A short of the output then runs as with more
phases, through undervoltage, hiccup, the bounded retries and latch-off, and
no phase is retired. Note that a sensor pinned on the last phase is not
retired either. Pinned at full scale or below ``-neg_limit`` it cuts every
pulse, so the output falls and protection sees the undervoltage.

Release
^^^^^^^

Stuck and open faults decided at the tick in cycle ``t`` are pending from
cycle ``t + 2``. A pending fault of channel k is released in the first cycle
``c >= t + 2`` in which either

* the channel was high in cycle ``c - 1`` and is not high in cycle ``c``
  (its pulse has just ended), or
* ``c`` is a tick cycle and the channel was not high in any cycle from
  ``t + 2`` up to ``c``,

and ``bal_pm_phase_fault[k]`` pulses in ``c + 1`` with the event. The phase
manager retires the channel one cycle later, so the DPWM tri-states it at
least two cycles before its next pulse could start, as long as
``min_off_eff`` is at least 3. A pending fault is dropped when the channel
stops being powered, and while a fault is pending the stuck and open counts
of the channel are held at zero.

Events and priority
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Event field
     - Value
   * - ``code``
     - SHORT, STUCK or OPEN
   * - ``channel``
     - k
   * - ``value``
     - Bits [11:0]: the deciding sample sign-extended to 12 bits. Bits
       [13:12]: the condition, 0 rise while off, 1 negative runaway, 2
       overcurrent at minimum duty (SHORT), 0 frozen, 1 pinned (STUCK), 0
       (OPEN). Bits [15:14]: 0.

No pulse and no event are sent for a channel that is not powered in the
cycle before the pulse (``s + 1``, ``t + 1`` or ``c``). The deciding sample
is the sample that completed the count for a sample-based short, and the
last sample of the channel in the deciding period otherwise. A sample short
wins over a period short and over a stuck or open release in the same
cycle, and a period short wins over a release. When detector and
persistence faults of one channel pulse in the same cycle, one
``bal_pm_phase_fault[k]`` pulse is sent and the event carries the first of
SHORT, STUCK, OPEN, OC_PHASE, NEG_CURRENT. The others are not sent, because
the phase is retired anyway.

A sensor pinned at 511 meets the pinned condition and the overcurrent
persistence in the same periods, from its first whole period on. Once the
stuck count runs it goes on through rail overcurrents. The stuck fault is
released at the end of the phase's next pulse, which the full-scale cut ends
within about a sample interval, or at the next tick if the phase has no
pulse, so the release follows the decision by at most a period and a sample
interval. When the first whole pinned period is not left to protection and
``stuck_periods`` is at most ``oc_persist`` - 2, the phase is therefore
retired as STUCK before the persistence fires. With the reset fields (4 and
8) the pinned count may also start up to two periods late, as after an
all-on, and still end in STUCK. The phase is retired as OC_PHASE, with the
value 511, after ``oc_persist`` periods when ``stuck_en`` is low, when
``stuck_periods`` is too close to ``oc_persist``, or when periods left to
protection hold off the start of the pinned count for longer. A load well
above the rating, with which the other phases reach the limit from the
first pinned period on, is such a case.

The short, stuck and open counts, the pending fault and the record of an
extreme sample in the period before are cleared in every cycle that follows a
cycle in which the channel is not powered, and the counts of a detector whose
enable (``stuck_en``, ``open_en``, ``short_en``) is low stay at zero, so it
never fires. A retired, OFF or SPARE channel therefore never faults, and a
channel that comes back from SPARE starts from zero. The counts, the period
flags, the pending state, the record of an extreme sample, the flag of a
running pinned count and the count of cycles since the channel was last high
are voted together
(``u_balance.u_detect.g_chan[k].u_count``). The registered tick and sample
strobes, the registered rail mode (``run`` without ``diode_emul``, and the
regular mode), the registered ACTIVE and powered roles and the loaded flags
of the open condition are voted together (``u_balance.u_detect.u_strobe``).
A false tick would judge a partial period, in which a healthy phase over the
limit for one sample interval without a pulse would look like an
overcurrent at minimum duty. A repeated sample strobe would count a sample
twice, and a false loaded flag would count an open period. A dropped ACTIVE
bit would take a lone phase out of the rail overcurrent of an output short,
so its minimum-duty verdict would retire the last phase.

The stored value of a pending fault (``u_balance.u_detect.u_pending_value``)
and the event output (``u_balance.u_event``) are voted too, so one upset
cannot change or invent a log entry. The other detector registers are plain
flops, and one upset in them cannot retire a healthy phase, for these
reasons.

* The latest and previous samples (``sample_value_q``, ``previous_value_q``).
  A changed sample is judged once as ``x`` and once as ``x'``. A short needs
  ``short_count`` counting samples (2 at reset) with no off sample between
  them that does not count, and one changed value cannot make both of its
  judgements count on a healthy phase. As
  ``x`` it needs to stand ``short_rise`` above the sample before while off,
  and as ``x'`` ``short_rise`` below the sample after, but a healthy phase
  that is off only falls, so the sample after is below the sample before. A
  negative runaway needs the sample after to be lower still, which a
  healthy phase cut at the negative limit never is. The period conditions
  need every sample of a period (pinned, open, minimum duty) or no sample
  (frozen) to meet them, so one changed sample can only break a period,
  which delays a verdict by a period.
* The open margin step (``margin_step_q``). It changes one channel's margin
  for one period, so at most one open period is counted, against
  ``open_periods`` (8) in a row.
* The registered pins and duty flag (``high_q``, ``duty_ok_q``). The duty
  flag enters the open condition through an AND over every cycle of the
  period, which one upset can only clear. The pins enter the pulse seen flag,
  which one upset can set in a period without a pulse. That period can then
  no longer be an overcurrent at minimum duty, and it counts at most one
  frozen period against ``stuck_periods`` (4). An upset of ``high_q`` can
  also move a pending release to another cycle in which the channel is not
  high, or to the next pulse end.

Because the sample registers are plain flops, a short still needs
``short_count`` of 2 or more to be safe from a single upset. Note that a
count which an upset starts in the last off sample before a pulse is held
through the pulse. In a short of the output a healthy pulse can end at full
scale, and the first off sample of 511 after it then completes the count, so
one upset in that sample interval can retire one healthy phase during a rail
fault that protection answers anyway. The test ``bal_detect_upset`` flips each
of these registers on every channel of a healthy rail and requires no
detector event.

The balance unit tests ``bal_detect_modes``, ``bal_detect_faults``,
``bal_detect_open_light``, ``bal_detect_pinned``, ``bal_detect_rail`` and
``bal_detect_upset`` (both builds) run a buck plant per channel and compare every cycle of
``bal_pm_phase_fault`` and the detector events with a model of this section.
The first runs healthy phases through every mode of the table below and
requires no detector event, and so does ``bal_detect_rail``. It pins every
ACTIVE sensor at once, freezes every one at 100 LSB (a rail whose current
does not move), shorts the output of the plant with all phases and
with one phase ACTIVE, with the reset ``oc_phase_limit`` and with 511, and
runs a hiccup and an up-ramp into the short with one phase far above full
scale. It then requires a single pinned sensor to be retired as before, also
when the cut of its phase lifts the ripple peaks of the other phases over
``oc_phase_limit`` from its third period on. That case runs three times, with
``oc_persist`` out of reach, with the reset ``oc_persist``, which the STUCK
retirement must beat, and with ``stuck_en`` low, which must end in OC_PHASE
with the value 511 within ``oc_persist`` + 1 periods. The model check is off
in the last run, because the model leaves out the persistence. The
others inject each fault and require its code within the times given here.
``bal_detect_open_light`` opens each phase in turn with the others loaded at
1.2 times ``open_current``, closer to the threshold than the 12 A point.
``bal_detect_takeover`` holds the unit in standby for four periods, then
takes over and wakes a shorted SPARE channel in the next cycle, and requires
it RETIRED within the 58 cycles of Shorted phase, with the model (which
holds the standby and takeover window) checked in every cycle.

Modes
^^^^^

The table gives the detectors that can count in each mode and why. "Short"
means the two sample conditions and the period condition together.

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 10 46

   * - Mode
     - Short
     - Stuck
     - Open
     - Why
   * - OFF, SPARE, RETIRED
     - no
     - no
     - no
     - No bias, so the stage has no current to judge
   * - WAKING
     - yes
     - pinned
     - no
     - Biased but not switching. A shorted high side already conducts, and
       a healthy stage reads zero
   * - SHED
     - yes
     - pinned
     - no
     - Biased, switching only during an all-on, when its pins are high and
       its samples are not off
   * - JOINING (join ramp)
     - yes
     - pinned
     - no
     - Diode emulation at a duty that holds the current near zero by design,
       so an open phase looks healthy and a healthy one looks frozen
   * - ACTIVE in LINEAR, ``run`` high, no diode emulation
     - yes
     - yes
     - yes
     - Every phase switches in CCM with several amperes of ripple
   * - Pulse skipping
     - yes
     - pinned
     - no
     - Diode emulation with pulses in some periods only, so a healthy phase
       sits at zero in periods without a pulse
   * - Diode emulation of an up-ramp (``diode_emul``)
     - samples
     - no
     - no
     - As for pulse skipping. A pre-biased start below the target runs here.
       The period conditions of the short and the pinned condition wait for
       the end of the ramp (see Rail faults)
   * - Pre-biased start above the target
     - yes
     - yes
     - yes
     - CCM down-ramp. The phases sink current, which the negative limit
       cuts, so negative samples return toward zero (no negative runaway),
       and the other phases carry less than ``open_current``, so the open
       detector waits
   * - Soft stop (STOP)
     - yes
     - yes
     - yes
     - CCM with ``run`` high. As the output falls the duty falls below
       ``open_duty`` and the load current toward zero, which ends the open
       and frozen conditions in time
   * - Transient all-on and blanking
     - yes
     - pinned
     - no
     - A period with ``allon`` or ``blank`` is not regular, and the stuck
       and open counts hold through it. During all-on the pins are high, so
       no sample is off, and during blanking every current falls
   * - Shedding and adding
     - yes
     - yes
     - yes
     - The period in which a channel changes between ACTIVE and SHED is not
       regular for it, so its counts clear. The other channels go on
   * - Output short or overload (rail overcurrent)
     - samples
     - frozen, running pinned
     - yes
     - Every ACTIVE phase reaches full scale or ``oc_phase_limit`` in every
       period, which is left to protection (see Rail faults)
   * - HICCUP, LATCHED, STANDBY, protection shutdown
     - samples
     - no
     - no
     - ``run`` is low, or the pins are tri-stated and the currents decay to
       zero from wherever the rail left them (see Rail faults)

Fault after the last spare
^^^^^^^^^^^^^^^^^^^^^^^^^^

The detectors do not depend on spares. A phase that faults after both spares
are used is retired like any other, and the phase manager raises
SPARE_EXHAUSTED when it finds the spare demand with no SPARE left. The rail
then runs on fewer phases, and no further limit is applied by this unit. Each
remaining phase is still bounded pulse by pulse at ``oc_phase_limit``, so
the current the rail can deliver falls to about the number of remaining
phases times that limit. A load above it ends in OC_PHASE retirements or an
undervoltage, which protection answers with a hiccup. If the retirement
leaves no ACTIVE or JOINING channel, the phase manager makes a ready SHED
channel ACTIVE, and with none left the rail stops switching and protection
sees the undervoltage. The host can lower ``oc_total_limit`` to match the
remaining phases. The open and frozen conditions need another ACTIVE phase,
and with a single ACTIVE phase every pinned period is a rail overcurrent, so
the last remaining phase is only watched by the two sample conditions of the
short (see Rail faults).

Gate activity
~~~~~~~~~~~~~

``bal_gate_en`` is high in the cycle after any sample of a switching
channel, in the four cycles after a period tick, in the cycle after a
takeover, and while an average or an integrator is being cleared. With one switching phase sampled every 16 cycles
and a period of 192, it is high in 16 of every 192 cycles (8.3 %), whether or
not the other stages are biased. Each further switching stage that samples in
a cycle of its own adds one cycle in 16.
