Transient path
--------------

The transient path (``tk_transient``) watches the filtered error stream for a
load step. When the output drops fast it turns every channel that may switch
on at once (all-on), and when it rises fast it blanks them. The compensator
holds its states during the override, and on the way out the integrator is
preloaded so the first linear duty is the mean duty before the event plus the
change in total current. The detector is armed only in steady regulation, so
it stays out of the soft start, a margin slew, a spare's join, a planned
handover and the first microseconds after power-good or a takeover. It stays
armed in pulse skipping, where a load step ends the skipping with an all-on. The state, the override timer,
the rearm count, the sample history and the start error of the last all-on
are voted. The unit is never clock gated.

Every output is registered and loaded from the next state, so ``allon``,
``blank``, ``hold`` and ``event_pulse`` rise in the cycle after the sample
that starts an override. The one exception is an all-on that starts in pulse
skipping, whose outputs wait until ``skip_mode`` has dropped (see Pulse
skipping).

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg_trans_cfg``
     - in
     - ``enable``, ``level_thr``, ``slope_thr``, ``span_thr``,
       ``load_shift``, ``allon_max``, ``blank_max``, ``rearm_samples``
   * - ``vloop_all_err_s2``
     - in
     - Filtered sample ``{valid, seed, err}``, 2 mV per LSB
   * - ``vloop_dpwm_duty_s6``
     - in
     - Common duty, averaged into the duty before an event
   * - ``seq_all_ctrl``
     - in
     - Uses ``state`` and ``ramping``
   * - ``seq_all_status``
     - in
     - Uses ``pgood``
   * - ``pm_dpwm_ctrl``
     - in
     - Uses ``skip_mode``, ``skip_band`` and ``join_valid``
   * - ``pm_dpwm_n_active``
     - in
     - Number of ACTIVE channels
   * - ``pm_all_role``
     - in
     - Role of every channel, for the retirement of an ACTIVE one
   * - ``bal_all_itotal``
     - in
     - Total current, 50 mA per LSB
   * - ``xs_trans_handover``
     - in
     - High while this controller hands the drive over (role HANDING_OVER,
       from the start of the OFFER to the drop or the cancel)
   * - ``trans_all_ctrl``
     - out
     - ``allon``, ``blank``, ``hold`` (either override), ``event_pulse``
       (first cycle of an override)
   * - ``trans_vloop_preload``
     - out
     - Handback preload pulse and duty
   * - ``trans_cfg_status``
     - out
     - ``allon_active``, ``blank_active``, ``event_count`` (16 bits,
       saturating, never cleared, counting one cycle after ``event_pulse``)
   * - ``trans_scrub_tmr_err``
     - out
     - A voted register saw a disagreement in the last cycle

Detection
~~~~~~~~~

The detector is armed when ``enable`` is set, the sequencer is in REGULATE
with ``pgood`` high and ``ramping`` low, the phase manager is not joining a
spare (``join_valid``), and the controller is not handing the drive over
(``xs_trans_handover``). Pulse skipping (``skip_mode``) does not disarm it
but moves its levels (see Pulse skipping below). The unit
keeps the last four samples ``e[n-1]`` to ``e[n-4]`` and how many of them
came after the last seed (0 to 4). Every valid sample enters this history, in
every state and whether armed or not. A sample flagged ``seed`` restarts the
history with itself and is never tested, and after reset the first sample is
not tested either. Any other valid sample ``e[n]`` is tested in IDLE, with
slope ``e[n] - e[n-1]`` and span ``e[n] - e[n-4]``:

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Override
     - Start condition
     - End condition
   * - All-on
     - ``slope >= slope_thr``, ``e[n] >= level_thr``,
       ``e[n-1] < level_thr`` and span test
     - ``allon_max`` cycles, or the next valid sample
   * - Blank
     - ``slope <= -slope_thr``, ``e[n] <= -level_thr``,
       ``e[n-1] > -level_thr`` and span test
     - ``blank_max`` cycles, or a valid sample with ``slope >= 0`` or
       ``e[n] > 0``
   * - Follow-up all-on
     - In REARM after an all-on and before the first falling sample,
       ``slope >= slope_thr``,
       ``e[n] >= e[s] + level_thr``, ``e[n-1] < e[s] + level_thr`` and
       span test (size waived while a phase is lost), where ``e[s]``
       started the last all-on
     - as an all-on

With ``span_thr`` of 0 the span test always passes. Otherwise it needs four
samples since the last seed and ``span >= span_thr`` for an all-on or
``span <= -span_thr`` for a blank, and the four samples before ``e[n]`` must
not turn against the event: ``e[n-4] <= e[n-3] <= e[n-2] <= e[n-1]`` for an
all-on and ``e[n-4] >= e[n-3] >= e[n-2] >= e[n-1]`` for a blank. A load step
drains or fills the output capacitor steadily, so its error does not fall
on its way to the level, while ADC noise on a standing error mostly does. A
positive error means the output is
below the reference, so a drop of the output raises the error and starts
all-on. Only the sample that crosses the level can start an override. An
error that is already past the level without an event is a drift that the
loop is answering, such as the creep of the output after a phase fails at
full load, and an all-on there only adds current that the loop must take out
again.

A retirement during a load step can hide the step from the span test. A
shorted high side carries the step while its current rises, so the error
stays flat for several samples, and when the channel is retired its current
decays within a few microseconds, which is a second step of the same size.
So when a channel goes from ACTIVE to RETIRED in ``pm_all_role`` (by a fault,
a lost ``ready`` or the host's mask) while ``e[n-1]`` is above the centre of
the level band (above 0, or above ``skip_band`` in pulse skipping), the
all-on needs no span size, only the four samples since the seed and the
history without a turn. This waiver holds from the cycle after the change of
role until the lost phase clears (see Handback and rearm). In
``top_sweep_fault_short_step_s310`` the error is 3 at the retirement, and
the errors 3, 3, 3, 3, 4 that follow start an all-on at the 4. With the span
test alone the step is left to the linear loop and the rail falls to
772.1 mV.

A retirement at a settled error (``e[n-1]`` at or below the centre) and a
shed keep the whole span test. The creep after a phase fails at a constant
load looks the same at the crossing (in ``top_swap_share_40a_ch3`` the
error climbs from 0 and crosses with 3, 3, 3, 3, 4 5.3 us after the
retirement), but there the loop catches up alone, and an
all-on only overshoots when the spare joins (824.5 mV in that test if every
retirement waived the span). A shed at light load is no event at all.

With the reset values (``slope_thr`` 1, ``level_thr`` 4, ``span_thr`` 2) the
errors 0, 1, 1, 2, 3, 4 start all-on at the 4, with a slope of 1, a span of
3 and the sample before it at 3. The errors 3, 3, 3, 3, 4 start nothing,
because the span is only 1, and neither does a 5 that follows, because the
4 before it is already at the level. The errors 2, 3, 2, 3, 4 start nothing
either, because the error fell on its way up. Such samples come from ADC
noise on a standing error of 2 LSB, as in ``top_random_uv_margin`` (751 mV,
three phases, 19 A, 1.5 mV of noise). An all-on started there at a constant
load hands back the loop's answer to the standing error into the integrator
(511 against an integrator of 477) and takes the output to 765 mV. Noise can
still give a run without a fall, such as 2, 2, 3, 3, 4, so the rule makes
such false starts rarer but does not rule them out.

An all-on ends at the next valid sample after the one that started it,
whatever its error. That sample was converted 16 cycles before it arrives,
before the all-on reached the pins, so it cannot show the phases' answer, and
whether its error still rises by a code depends only on where the step falls
on the sample grid. One sample of all-on is enough on the reference rail. At
5 V in and 220 nH each phase rises by about 19 A/us with its switch on, so
six phases add about 23 A in 16 cycles, which is already the whole 24 A of a
12 A to 36 A step (the small build's three phases add about 11 A of its
12 A step). A second sample would add as much again, and the loop would then
have to take the surplus out, overshooting the output and draining the
integrator on the way.

One sample of all-on falls short when a phase keeps losing current after
it. A low side that shorts in the step sinks more current in every sample
until the detector retires it on the negative limit, 250 to 380 cycles after
the fault in the large build's 12 A to 36 A step, so the error goes on
rising after the handback. In ``top_sweep_fault_short_low_step_s409`` the
all-on starts at 4 and the errors after it are 5, 6, 6, 6, 7, 7, 7, 8, 9,
9, 10 and so on up to 12, and the rail falls to 775.2 mV on the linear loop.
So in the rearm window that follows an all-on, a sample that reaches the
error that started the all-on plus ``level_thr``, with the slope, the span
and the turn tests of a start, starts a follow-up all-on. Its own start
error then sets the level for the next one. The step alone stays well
below that level. In ``top_load_step`` the all-on starts at 4, the errors
after it are 5 and then 6 for twelve samples, and they fall from there. The
window for follow-ups ends at the first sample whose error falls, because
the loop then has the event in hand, and at a blank, a disarm or the return
to IDLE. Without the first of these, ADC noise in ``top_random_s5`` let the
error fall and rise again while it stayed outside the rearm band, and
follow-ups started up to 150 us after the event. In the case above the
follow-up starts at the 8, and the rail stays at 781.7 mV or above.

While a phase is lost (see Handback and rearm) a follow-up needs no span
size, only the four samples without a turn. A high side that shorts in the
small build's 6 A to 18 A step can be retired before the step's all-on, so
the handback keeps none of the loop's answer, and the two remaining phases
then climb so slowly that the error reaches the follow-up level with a span
of 1. In ``top_sweep_fault_short_step_small_s433`` the rail fell to
773.4 mV with the whole span test, and it stays at 782.5 mV or above
without the size.

A blank ends at the first sample in which the error no longer falls. With
every switch off six phases lose only about 4 A per sample at 0.8 V, so a
release needs several samples of blank and a late end adds no surplus. For
example, with a blank started by a sample of -24 LSB, a next sample of -26
keeps it and a sample of -26 after that ends it.

An override lasts at most its limit in cycles (a limit of 0 counts as 1).
When a sample ends it, the override outputs drop in the cycle after that
sample. If the detector is disarmed during an override (``enable`` low, the
sequencer leaves REGULATE or raises ``ramping``, a spare starts joining or a
handover starts), or pulse skipping starts (``skip_mode`` rises), the
override ends in the next cycle without a handback. A drop of ``pgood`` does not end an override,
because a dip deep enough to leave the power-good window is exactly what the
all-on is for.

Pulse skipping
~~~~~~~~~~~~~~

In pulse skipping the phase manager fires a pulse of ``skip_on`` in each
period that starts with the error above ``skip_band``, so the error rides
near ``skip_band`` instead of around 0. After each pulse it falls a few LSB
and climbs back steadily, which a band around 0 would take for a small load
step every few microseconds and answer by switching every phase at 1 A
(``top_light_load_aligned``). While ``skip_mode`` is high we therefore centre
the level band on ``skip_band``. An all-on starts at a sample with
``e[n] - skip_band >= level_thr`` that passes the slope and span tests as
usual, and ``-level_thr < e[n] - skip_band < level_thr`` is the band of the
rearm count. The sample need not be the one that crosses the level, because
the loop is held in pulse skipping, so an error past the level is no drift
that the loop is answering. A slow step can cross the level with a span of
only 1, and the next rising sample then starts the all-on. No blank starts
in pulse skipping, because the pulses already stop while the output is high.
With the reset settings an all-on starts at an error of 8 LSB or more, 16 mV
below the reference and 8 mV below the skip level.

``event_pulse`` comes as usual in the cycle after the starting sample, and
the phase manager ends pulse skipping on it, so ``skip_mode`` drops one cycle
later. The override outputs (``allon``, ``hold`` and the status bits) stay
low in every cycle after one in which ``skip_mode`` was high, so the DPWM
never sees an all-on in diode emulation. The override time starts with the
outputs, so the all-on shows one or two cycles after ``event_pulse``. It
still ends at the next sample, so it is one or two cycles short of 16. The
phase manager then brings back every ready SHED channel at its next decision
(phase manager part, Period decision).

Pulse skipping that ends without an override (on the skip exit count, a
retirement, the sequencer or ``skip_en``) sends the detector to REARM with
the count at 0, so it arms through the window again, because the loop
restarts from the pre-bias duty.

Handback and rearm
~~~~~~~~~~~~~~~~~~

The unit keeps the last sixteen ``vloop_dpwm_duty_s6`` duties that arrived
outside an override (in IDLE or REARM, but not in the cycle of the starting
sample). The recent mean ``Dr`` is the mean of the newest eight,
``floor(sum / 8)``, and the earlier mean ``De`` the mean of the eight before
them, so ``De`` covers 1.6 us to 3.2 us before the event. ``D0`` is ``Dr``
limited to the range from ``De - 48`` to ``De + 64``, and ``D0`` is ``De``
while a phase is lost. A phase is lost from the cycle after
``pm_dpwm_n_active`` falls until the cycle after it rises, or until the
detector next goes from REARM to IDLE, whichever comes first. The span
waiver after a retirement (see Detection) clears at the same two events. After reset
the sixteen entries are zero and no phase is lost. The unit also takes
``bal_all_itotal`` in the cycle of the starting sample (``I0``). When an
override ends normally, ``trans_vloop_preload`` pulses in the cycle the
override outputs drop, with the duty

``clamp(D0 + floor((I1 - I0) / 2^load_shift), 0, 4095)``

where ``I1`` is ``bal_all_itotal`` in the last cycle of the override and
``load_shift`` (0 to 15) is the field of the ``TRANS`` register. The reset
shift is 4 in the large build and 3 in the small one. A shift of 4 adds one
duty LSB (1.6 mV of switch-node voltage at 5 V in) for every 0.8 A of load
change and a shift of 3 one for every 0.4 A, so a 24 A step adds 30 duty LSBs
in the large build and a 12 A step 30 in the small one. A rail with less duty
change per ampere takes a larger shift, and with a shift of 15 any load change
below 1,638 A adds nothing.

A follow-up all-on continues its event, so its handback takes the ``D0``
of the event's first handback and the ``I0`` of the event's first start, and
the load term covers the load change since then. When a phase has been lost
since that first handback, it takes the ``De`` of the first handback
instead, because the error that started the follow-up is then the missing
phase, which the spare takes over. For example, in
``top_detect_short_low_24a_small`` the creep of the shorted low side starts
an all-on 5.4 us after the fault, and its handback keeps the loop's answer
(570 over an integrator of 513). The phase is retired 1.3 us later, the
error climbs on the two remaining phases to the follow-up level of 8, and
the follow-up hands back ``De`` plus the load term (550). The integrator
starts from there instead of 571, and the rail peaks at 815.8 mV when the
spare joins, where it reached 824.1 mV without the follow-up.

The reset shifts come from the duty the reference rail needs at a constant
load, measured without any override. We ran the load-step test
(``top_load_step`` and ``top_load_step_small`` with ``+step_low_a``,
``+step_high_a`` and ``+trace_us=0.2``) with the reset ``TRANS``, so no
override started, and took the mean of the duty word of channel 0 over the
last 80 us in which the load stayed at each level. Each level is held for at
least 120 us, and the loop settles from the step in less than 40 us. The word
of channel 0 includes its balance trim, which moves the level but hardly the
slope. The shift is the power of two nearest to the least-squares slope over
every measured load of the build, and it was fixed before any test with an
override was run on it. These runs are not part of ``make test``, because the
tests list only the default loads and leave the trace off.

.. list-table:: Mean duty word at a constant load
   :header-rows: 1
   :widths: 25 25 25 25

   * - Large build (A)
     - Duty (LSB)
     - Small build (A)
     - Duty (LSB)
   * - 2
     - 459.8
     - 2
     - 459.9
   * - 6
     - 460.9
     - 4
     - 461.8
   * - 12
     - 463.2
     - 6
     - 462.5
   * - 18
     - 464.9
     - 9
     - 461.4
   * - 24
     - 505.8
     - 12
     - 502.6
   * - 30
     - 509.4
     - 16
     - 505.7
   * - 36
     - 509.5
     - 18
     - 507.6
   * - 42
     - 510.8
     - 21
     - 511.5
   * - 48
     - 517.1
     - 24
     - 513.9

The values at 24 A (large) and 12 A (small) are the mean of two runs, which
differ by 2.3 and 2.4 LSB. The fitted slope is 1.47 duty LSB per ampere in the
large build and 2.97 in the small one, about 8.8 LSB per ampere of phase
current in both. A shift of 4 gives 1.25 LSB per ampere (15 % low) and a shift
of 3 gives 2.5 (16 % low), and in both builds the neighbouring shifts are about
70 % high or 57 % low, so no finer scale is needed. A shift of 7 gives 0.16
LSB per ampere, an eighth of the large build's slope.

Note that the rail's duty is not a straight line in the load. It stays near
462 up to 3 A per phase, jumps by about 40 LSB between 3 and 4 A per phase and
then rises by only about 0.5 LSB per ampere in the large build (0.9 in the
small one). We have not traced the cause of the jump in the plant. A linear
load term is therefore a compromise. A step that crosses the jump, such as
12 A to 36 A, gets 30 LSBs where the table gives 46, and a step above it, such
as 24 A to 48 A, gets 30 where the table gives 11. Releases are short or long
by the same amounts.

We take a mean rather than the last duty because the loop has already
started to answer the step by the time the detector fires. The proportional
and derivative branches push the duty up in the samples before the starting
one, and the preload clears those branches. A preload from the last duty
therefore keeps their answer in the integrator and the rail overshoots after
the all-on. The mean over eight samples (1.6 us) is weighted towards the duty
before the step and also smooths the duty ripple of light load. As an example,
in ``top_transient`` (``level_thr`` 4) with the last duty as ``D0``, the
12 A to 36 A step in 1 us moves the duty from about 464 to 552 before the
all-on, the duty settles near 510 at 36 A, and the handback loads 552. With
the mean and a shift of 7 the handback loads 502.

The recent mean still holds the loop's answer, and the limits keep the part
of it that stands for the load change, because the load term adds only a few
LSB (see the results below). The rail's duty rises by about 57 LSB from no
load to full load in the large build and 54 in the small one (table above),
so a step never needs much more of the loop's answer than that. We chose the
two limits on runs of the transient and phase-fault tests, so these tests
are not independent of them. Without a limit ``top_step_pinned_span_small``
leaves the band (see `Reset settings`_). An upper limit of 48 or less makes
``top_transient_6_to_30`` settle too slowly, and so does a limit of 0 for
``top_load_step``. A lower limit of 64 makes
``top_transient_small_release_18_to_6`` settle too slowly and lets a blank
during the set-up of ``top_detect_open_12a`` spread its shares past 10 %.

After a lost phase the loop's answer is its answer to the missing current,
which the spare takes over when it joins, so the handback keeps none of it.
In ``top_swap_share_small_ch2`` channel 2 is retired at 24 A on three phases.
The output then creeps down, and 3.5 us after the retirement the error
crosses ``level_thr`` with a span of 2 and starts an all-on with two phases.
With ``D0`` from the recent mean the handback would load 574, and when the
spare joins the output would rise to 827.1 mV (826.8 mV with a limit of 64
both ways) against 824 mV. ``top_detect_short_24a_small`` would do the same
5.7 us after the retirement (825.3 mV). When the phase fails in the middle
of a step the retirement can come before the all-on, as in
``top_detect_short_step_small``, and a detector disarmed by the retirement
would let that case fall to 765.8 mV. The lost phase therefore bounds the handback
and not the arming.

After a normal end the unit waits in REARM and ignores steps, a follow-up
all-on excepted (see Detection), until ``rearm_samples`` valid non-seed
samples in a row have had an error inside the band
``-level_thr < e[n] < level_thr``. A sample outside the band restarts the
count. The unit returns to IDLE in the cycle after the last of these samples,
so the next sample can start a new override. With ``rearm_samples`` of 0 it is
idle at once.

The window keeps the loop's own recovery from an override from starting the
opposite one. When the loop takes over after an all-on, the error swings
through zero and, about 6 us later, past ``-level_thr`` with a falling slope.
A blank started there is followed by another all-on, and the overrides then
run in a limit cycle. The reset value of 64 samples (12.8 us) covers that
swing on the reference rail.

A disarmed detector also waits in REARM, with the count held at 0, and
reset puts the unit in REARM too. So once the detector arms, the first
override can start only after ``rearm_samples`` samples in the band, just as
after an override. With ``rearm_samples`` of 0 the unit goes to IDLE in the
first cycle in which the detector is armed.

We arm through the window because the detector judges a step against a
settled operating point, and the output is not settled when the detector
arms. At the end of a soft start it still trails the reference by the ramp
lag (about 20 mV at zero load), and in pulse skipping it is held near
``skip_band`` below the reference (791.1 mV in ``top_light_load_aligned``),
right at the level of the reset settings, which is why the band moves there
in pulse skipping. Without this rule the end of the soft start starts an
all-on at zero load, and a start into a pre-bias of 860 mV at 20 A starts one
that drives the output to 886 mV and on into overvoltage and a hiccup
(``top_prebias_high_heavy``).

Power-good, ``ramping`` and a joining spare disarm the detector too, and the
window then starts again when they clear. Power-good rises ``pg_delay_us``
after the output first enters its window, and a host can change the load as
soon as it sees ``pgood``. Without ``pgood`` in the rule, the release of the
20 A pre-bias load to 2 A that ``top_prebias_high_heavy`` applies at
power-good starts a blank 188 cycles after ``pgood`` rises. With it, the
detector arms 64 samples in the band after ``pgood`` rises. After a takeover
the new owner's ``pgood`` can be high from its first cycle in REGULATE
(sequencer part, Standby and takeover), and the window keeps the first
12.8 us after the takeover free of overrides. During a margin slew or while
tracking holds the reference the error follows the reference and not the
load. A joining spare switches in diode emulation with its duty limited by
the join ramp, and an all-on would turn it on at full duty from its
pre-biased state while the loop's operating point moves with its share.

A planned handover disarms the detector from the start of the OFFER until
the owner drops the drive or cancels (redundancy part, Planned handover).
The standby's tracked loop runs the linear loop only. It sees neither the
owner's hold nor its handback, and a handback moves the owner's ``x0`` by a
step that stays between the two integrators until the standby adopts a set
taken after it. With the detector armed in the handover, the all-on of
``top_xs_handover_load_step`` starts 45.8 us before the release instant and
its handback loads 498 over an ``x0`` of 464. The last set that the standby
adopts before the release is taken before the step, so the two loop words
differ by 33 duty LSB at the release. In ``top_xs_drop_limit_step`` the step
to 48 A starts an all-on 35 cycles before the release instant, which still
holds every channel on at the release instant, and the owner drops in cycle
19 with its loop still held by the all-on. With the detector disarmed a step in the handover gets
the linear loop alone, which meets the step figure but takes a 12 A to 36 A
step below the plus or minus 3 % band (see `Reset settings`_). After a
cancel the owner arms through the rearm window as after any disarm.

Reset settings
~~~~~~~~~~~~~~

The reset ``TRANS`` holds the settings for the reference rail (six phases,
5 V in, 220 nH per phase, 3 mF): ``slope_thr`` 1, ``level_thr`` 4 (8 mV, the
edge of the plus or minus 1 % band at 800 mV) and ``span_thr`` 2, with
``TRANS_TIME`` at its reset value. A load step of 24 A in 1 us moves the
error by at most about 1 LSB per sample, and the error peaks at about 13 LSB
under the linear loop alone, so thresholds such as ``slope_thr`` 12 and
``level_thr`` 20 never start an override on this rail.

The phases fall behind a fast step by a charge that only the capacitor can
supply, because the plant has no ESR and the linear loop raises the phase
current by only a few amperes in the first 2 us after the step. Under the
linear loop alone the 12 A to 36 A step takes the output to 774.8 mV, which
meets the 35 mV step figure but is already outside the plus or minus 3 %
band (776 mV) that the spare-swap figure uses, before any phase fails. An
all-on in the dip closes the gap within a sample.

The span test is there for the slow drift that follows the loss of a phase.
The other phases are then a few amperes short until the loop catches up, and
the error creeps up by about 1 LSB in four samples, so with ``slope_thr`` 1
a single step of the ADC code can start an all-on. The all-on adds about
23 A in a sample (11 A on the small build's three phases), far more than is
missing, and the output overshoots. A ``span_thr`` of 2 asks for 4 mV in
0.8 us, a shortfall of about 15 A on 3 mF. The 12 A to 36 A step passes it
easily, because four samples before the error reaches ``level_thr`` it is
still near zero. At full load on the small build's three phases the creep
after a lost phase still reaches a span of 2 on the ADC's steps, as in the
errors 2, 3, 3, 3, 3, 4, 4, 5 of ``top_detect_stuck_high_24a_small``, and
the level crossing keeps that case from starting an all-on at the 5.

The start-up tests (``top_startup_*``, ``top_prebias_*``,
``top_detect_quiet_prebias_*``) apply their own load steps after power-good,
2 A to 24 A and 24 A to 48 A at 10 A/us (2 A to 12 A and 12 A to 24 A in the
small build), and the reset settings start an all-on on them. The detector
cannot tell these steps from the transient figure's step. A step of 22 A at
10 A/us and one of 24 A at 24 A/us dip to the same depth under the linear
loop (22 to 25 mV against 25.2 mV) and give the same errors to within one
ADC step, before and after the level is crossed, and on the small build the
start-up step (12 A at 10 A/us) is nearly the same event as the 6 A to 18 A
step. An all-on gives every channel a rising edge at the same instant and
drops the compensator's samples during the hold, which moves the interleave
offsets and the loop's clock-enable share of linear mode that these tests
measure in windows that start with those steps. The start-up tests
therefore turn the transient path off after power-good
(``CTRL.transient_en``), and they check that no override started before it.

The tables give the lowest and highest output for a phase fault half-way
through the step, from the start of the step to 500 us after the fault, from
one run each of ``top_detect_*_step`` with the reset settings, with the
runner that ``make test`` uses. The ``top_step_*`` and ``top_step_*_span``
cases write the reset thresholds and give the same figures. Every case
stays inside plus or minus 3 %, the shorted low side of the small build with
the least margin (4.3 mV).

.. list-table:: Large build, 12 A to 36 A
   :header-rows: 1
   :widths: 40 30 30

   * - Fault
     - Lowest (mV)
     - Highest (mV)
   * - Stuck sensor
     - 788.8
     - 805.1
   * - Pinned sensor
     - 787.0
     - 804.2
   * - Open phase
     - 787.0
     - 805.2
   * - Shorted high side
     - 784.8
     - 805.8
   * - Shorted low side
     - 783.5
     - 808.9

.. list-table:: Small build, 6 A to 18 A
   :header-rows: 1
   :widths: 40 30 30

   * - Fault
     - Lowest (mV)
     - Highest (mV)
   * - Stuck sensor
     - 791.9
     - 806.2
   * - Pinned sensor
     - 785.9
     - 814.5
   * - Open phase
     - 785.9
     - 814.6
   * - Shorted high side
     - 784.2
     - 806.1
   * - Shorted low side
     - 780.3
     - 815.8

In a run of ``top_step_pinned_span_small`` (the same case with the settings
written by the host) without the limits on the handback and without the
arming rules, the output rises to 825.4 mV. The all-on starts in the dip and
lasts one sample, and the handback loads 541 from the recent mean, where the
rail needs about 508 at 18 A. The balance loop then trims the pinned channel
down, the output sinks to 776.1 mV, and after the retirement the spare joins
and the output rises to 825.4 mV about 17 us later, with the integrator still
holding the excess. With the limits the handback loads the earlier mean plus
at most 64 LSB.

A higher ``level_thr`` is a poor choice on this rail. The all-on then starts
only near the bottom of the dip, when even the mean duty before the event
contains much of the compensator's proportional response to the step, so the
rail overshoots after the all-on. The settling of the step depends strongly on
the loop state at the event, and a lower threshold is not better either. The
table gives the settling time of the step to within plus or minus 1 % from
one run of ``top_transient`` for each ``level_thr`` (``+trans_level``), with
``D0`` taken as the last duty and as the mean of the last eight, without the
arming rules and the limits on the handback.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``level_thr``
     - Last duty (us)
     - Mean of eight (us)
   * - 3
     - 13.4
     - 32.9
   * - 4
     - 28.0
     - 12.2
   * - 5
     - 26.2
     - 14.5
   * - 10
     - 49.8
     - 48.8

Results with the reset settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transient tests write ``slope_thr`` 1 and ``level_thr`` 4 and leave the
rest at reset, so they run with the reset settings. The table gives, from one
run each with the runner that ``make test`` uses, the handback of the first
override (``D0``, ``I1 - I0`` and the preload), the undershoot of a step or
the overshoot of a release, and the settling time to within plus or minus
1 %. Every case passes. ``top_load_step`` undershoots by 12.2 mV and settles
in 5.4 us, where the linear loop alone gives 25.2 mV and 15.4 us. The same
step moved by 20 to 180 cycles against the sample grid and the switching
period (``top_load_step_at*``, ten placements) undershoots by 11.2 to
12.3 mV and settles in 4.8 to 5.8 us.

.. list-table::
   :header-rows: 1
   :widths: 38 22 20 20

   * - Test
     - D0, I1 - I0, preload
     - Excursion (mV)
     - Settling (us)
   * - ``top_transient``
     - 495, 6, 495
     - 11.8
     - 5.6
   * - ``top_transient_12_to_36_2us``
     - 508, 11, 508
     - 11.5
     - 5.1
   * - ``top_transient_6_to_30``
     - 491, 7, 491
     - 11.1
     - 4.7
   * - ``top_transient_24_to_48``
     - 533, 7, 533
     - 11.8
     - 17.2
   * - ``top_transient_release_48_to_24``
     - 483, -19, 481
     - 17.1
     - 23.4
   * - ``top_transient_release_30_to_6``
     - 484, -2, 483
     - 16.8
     - 8.5
   * - ``top_transient_small``
     - 518, 7, 518
     - 10.8
     - 6.0
   * - ``top_transient_small_6_to_18``
     - 519, 5, 519
     - 10.7
     - 6.1
   * - ``top_transient_small_release_18_to_6``
     - 462, -3, 461
     - 15.7
     - 12.2

``top_transient_small`` states no settling limit, so its 6.0 us is reported
only.

The load term adds only -3 to 0 LSB in these runs, far less than the table
of duty at constant load asks for. The all-on lasts one sample, and
``bal_all_itotal`` lags the phase currents, so ``I1 - I0`` stays well below
the step. Taking ``I1`` later, or sizing the
term from the load estimate rather than the phase current, would let the
term carry the load change, and the settling still depends on the loop
state at the event.

Voted state
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Width
     - Meaning
   * - ``u_state``
     - 2
     - IDLE, ALLON, BLANK, REARM
   * - ``u_timer``
     - 8
     - Cycles spent in the override
   * - ``u_rearm``
     - 8
     - Samples in the band counted in REARM
   * - ``u_history``
     - 39
     - History depth and ``e[n-1]`` to ``e[n-4]``
   * - ``u_lost``
     - 7
     - ``pm_dpwm_n_active`` and ``skip_mode`` of the last cycle, the
       lost-phase flag and the span waiver
   * - ``u_active``
     - 8 (4)
     - Channels ACTIVE in the last cycle, one bit each
   * - ``u_follow``
     - 10
     - ``e[s]`` of the last all-on, and whether the rearm window follows an
       all-on

The sixteen duties, their two means, the latched ``I0``, the ``D0`` and
``De`` kept for a follow-up and the output registers are not voted.
