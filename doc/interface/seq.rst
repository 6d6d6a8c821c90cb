Sequencer
---------

The sequencer (``tk_seq``) owns the reference of the window ADC and walks the
rail through its states. It senses a pre-biased output before any phase
switches, ramps the reference from that voltage to the target, regulates with
tracking and margining, asserts power-good, and ramps back to zero on a soft
stop. It also carries out the hiccup and the latch-off that protection asks
for. The state and every counter and timer that decides a transition are held
in voted registers.

Cycle numbers below refer to the unit's outputs. Every output is registered,
and outputs are loaded from the next state, so a state change and the outputs
that go with it appear in the same cycle. An input sampled at a clock edge
acts on the outputs loaded at that same edge unless the text says otherwise.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg_seq_cfg``
     - in
     - ``sw_en``, ``en_pin_sel``, ``track_en``, ``margin``, ``target_mv``,
       ``ramp_div``, ``prebias_max_us``, ``pg_window_mv``, ``pg_delay_us``,
       ``vin_recip``, ``hiccup_delay_us``, and ``period`` and
       ``dead_time`` of the DPWM register
   * - ``cfg_all_cmd``
     - in
     - Uses ``clear_latch``
   * - ``sync_seq_rail_en``
     - in
     - Enable pin after its voted synchronizer (see `Enable pin`_)
   * - ``trk_valid``, ``trk_code``
     - in
     - Tracking input, 1 mV per LSB, registered once inside
   * - ``tb_all_tick_us``
     - in
     - One-cycle pulse every microsecond
   * - ``vloop_all_err_s2``
     - in
     - Filtered sample ``{valid, seed, err}``
   * - ``prot_all_ctrl``
     - in
     - Uses the ``hiccup`` and ``latch`` pulses and the ``ov_hold`` level
   * - ``pm_seq_phases_ready``
     - in
     - No primary phase is still waking and at least one is active
   * - ``own_all_drive``
     - in
     - This controller owns the phase drive
   * - ``bal_all_itotal``
     - in
     - Total current of the switching phases, 50 mA per LSB (see
       `Ramp under load`_)
   * - ``bal_seq_izero``
     - in
     - A switching phase had its last current sample at or below zero, the
       OR over the channels of ``bal_dpwm_izero`` and ``dpwm_all_switching``
       (see `End of diode emulation`_)
   * - ``dpwm_all_period_tick``
     - in
     - Start of a switching period
   * - ``vloop_seq_x0``
     - in
     - The loop's x0, of which the whole duty LSB above its 10 fraction bits
       are used
   * - ``cfg_seq_oc_limit``
     - in
     - ``OCT.oc_total_limit`` of protection
   * - ``cfg_seq_avg_shift``
     - in
     - ``BAL.avg_shift`` of the balance unit (see `Ramp under load`_)
   * - ``xs_all_ctrl``
     - in
     - ``standby``, ``takeover``, ``planned``, ``resume_ok`` (see
       Standby and takeover)
   * - ``xs_all_mirror``
     - in
     - Uses ``set_valid`` and the sequencer part of the adopted image
   * - ``adc_ref_code``
     - out
     - Reference of the window ADC, 1 mV per LSB
   * - ``seq_all_ctrl``
     - out
     - ``ref_step``, ``hold``, ``run``, ``diode_emul``, ``ramping``,
       ``start_fail``, ``state`` (see `Control outputs`_)
   * - ``seq_vloop_preload``
     - out
     - Integrator preload, a one-cycle valid with a duty word taken from
       the pre-bias duty (see `Pre-bias start`_ and `Start near or above
       target`_)
   * - ``seq_vloop_ff``
     - out
     - Feed-forward step, a one-cycle valid with the duty change of 1 mV of
       reference move (see Reference feed-forward)
   * - ``seq_all_status``
     - out
     - ``state``, ``ref_mv`` (equal to ``adc_ref_code``),
       ``vout_sensed``, ``pgood``
   * - ``seq_xs_state``
     - out
     - The voted state, ``adc_ref_code``, the configured margin, whether
       tracking is in effect (``track_en`` and ``trk_valid``) and ``pgood``
   * - ``pgood``
     - out
     - Power-good
   * - ``seq_scrub_tmr_err``
     - out
     - OR of the disagreement flags of the voted registers, registered

States
~~~~~~

The rail is requested by ``CTRL.sw_en``, or by the enable pin when
``CTRL.en_pin_sel`` is set (see `Enable pin`_). It is enabled while it is requested and this
controller owns the drive (``own_all_drive``) or is in the cycle of
``xs_all_ctrl.takeover``. A latch pulse from protection
takes the sequencer to LATCHED from every state. A hiccup pulse takes it to
HICCUP from every state except LATCHED, and a hiccup pulse in HICCUP starts
the delay again. A latch pulse wins over a hiccup pulse in the same cycle.
Otherwise the transitions are these.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - State
     - Condition
     - Next state
   * - OFF
     - Enabled
     - PREBIAS
   * - OFF
     - Requested, drive not owned
     - STANDBY
   * - STANDBY
     - Enabled
     - PREBIAS
   * - STANDBY
     - Not requested
     - OFF
   * - PREBIAS
     - Requested, drive not owned
     - STANDBY
   * - PREBIAS
     - Not requested
     - OFF
   * - PREBIAS
     - Average done, ``pm_seq_phases_ready`` high and ``ov_hold`` low
     - RAMP
   * - RAMP, REGULATE, STOP
     - Drive not owned, requested
     - STANDBY
   * - RAMP, REGULATE, STOP
     - Drive not owned, not requested
     - OFF
   * - RAMP
     - Not requested
     - STOP
   * - RAMP
     - Ramp value equal to the margined target
     - REGULATE
   * - REGULATE
     - Not requested
     - STOP
   * - STOP
     - Ramp value 0
     - OFF
   * - HICCUP
     - ``hiccup_delay_us`` ticks counted, enabled
     - PREBIAS
   * - HICCUP
     - ``hiccup_delay_us`` ticks counted, not enabled
     - OFF
   * - LATCHED
     - ``clear_latch``
     - OFF

The hiccup delay counts the ``tb_all_tick_us`` pulses after HICCUP is
entered, so HICCUP lasts between ``hiccup_delay_us`` and
``hiccup_delay_us`` + 1 microseconds.

PREBIAS has a time limit. A timer counts the ``tb_all_tick_us`` pulses after
PREBIAS is entered, and when the count reaches ``prebias_max_us`` the
sequencer pulses ``start_fail`` for one cycle and stays in PREBIAS. Protection
takes the pulse as a failed start and answers with a hiccup or a latch pulse
by its retry rules, which ends PREBIAS. The pulse comes between
``prebias_max_us`` - 1 and ``prebias_max_us`` microseconds after PREBIAS was
entered, and leaving PREBIAS restarts the timer. A
``prebias_max_us`` of 0 turns the limit off. With the reset value of 500 us a
start waits for a stage that never raises ready only until the phase manager
retires it (``ready_timeout_us``, 200 us at reset), so the limit acts only
when the samples or the phase manager stall.

STANDBY is where a controller that does not own the drive waits with its
rail requested. A controller that loses the drive can no longer ramp the
output down, so it goes straight to STANDBY (or OFF when the rail is not
requested) from every running state. The OFF and
STANDBY rows above apply unless a takeover decides otherwise (see Standby
and takeover).

Enable pin
~~~~~~~~~~

``rail_en`` passes through three two-flop synchronizers behind a voter in
``tk_dpc_top`` (``u_rail_en_sync``), so an upset in one synchronizer flop
never reaches the sequencer. A glitch on the pin itself reaches all three,
so the sequencer also ignores short lows. With ``en_pin_sel`` set, the rail
counts as requested in every cycle in which ``sync_seq_rail_en`` is high and
in the first seven cycles of a low, and it stops being requested in the
eighth low cycle in a row. The state table then acts at the end of that
cycle (STOP from RAMP or REGULATE). The count of low cycles is voted
(``u_pin_reg``). At the pin, a low of 112.5 ns (9 cycles) or more always
stops the rail, and a low shorter than 87.5 ns (7 cycles) never does. A low
in between stops it when eight clock edges sample it, which depends on
where the edges fall and on how a sample near an edge resolves. A rise is
taken at once, in the first high cycle. ``sw_en`` acts without a delay.

Pre-bias start
~~~~~~~~~~~~~~

In every state outside RAMP, REGULATE and STOP the reference is 512 mV, so
the ADC window covers 0 to 1024 mV and the output is measured whatever it is.
A standby and a takeover in progress are the exceptions described in
Standby and takeover.
On every entry to PREBIAS, ``ref_step`` pulses. The voltage loop then
discards its settling samples and flags the first sample against the new
reference as the seed. The sequencer ignores the seed sample and adds up the
16 samples that follow it. The sensed output is

   vout = 512 - floor(sum / 8 + 1/2)

in millivolts, clipped to [0, 1023], which is 512 minus twice the average
rounded to the millivolt with halves rounded up. For example, a sum of 204
(an average of 12.75 LSB) gives 486 mV and a sum of -204 gives 537 mV.

The average is refreshed until the phases are ready, because a loaded output
falls while the phases wake. Once 16 samples are in, every further sample
replaces the oldest one, so the sum always holds the 16 latest samples and
the sensed output is computed from it as above after every sample. The
average is done once 16 samples are in, and from then on it lags the output
by half a window (1.6 us) whenever the phases become ready. For example, with
20 A on 3 mF the output falls by about 7 mV per microsecond while the stages
wake, so a ramp that starts 50 us into PREBIAS starts about 11 mV above the
output rather than 330 mV.

Once the average is done and ``pm_seq_phases_ready`` is high, the sequencer
enters RAMP, from the average of the 16 latest samples before that cycle (a
sample presented in the last PREBIAS cycle, the one before ``adc_ref_code``
takes the sensed output, is not used). In that cycle ``adc_ref_code`` becomes
the sensed output, ``ref_step`` pulses again and ``seq_vloop_preload`` carries
a word taken from the pre-bias duty

   D0 = floor(vout * vin_recip / 2^16)

which is the duty an ideal buck in CCM needs to hold the sensed output. A
start in diode emulation (see `Ramp`_) takes floor((D0 + 1) / 2), half of
it rounded up, and a start in CCM takes the words of `Start near or above
target`_. With the reset ``vin_recip`` of 40265 (5 V in, a period of 192
counts) an output of 400 mV gives D0 = 245 (15.3 counts), and a start from
there preloads 123. A start from 0 V, which senses about 2 mV, gets D0 = 1
and keeps it.

We halve the word in diode emulation because every pulse there starts from
zero inductor current. At a light load a pulse of D0 takes a phase to the
edge of conduction, so the phase carries half its ripple from the first
period, about 3.4 A at 740 mV with 5 V in and 220 nH, and six phases carry
about 20 A. That is close to the 24 A that 8 mV per microsecond charges into
3 mF, so the output would follow such a ramp without the loop's lag and
reach the target with the whole charging current, and it would run ahead of
a slower ramp, where diode emulation cannot pull it back. Half the duty gives
a quarter of that current, and the integrator builds up the rest behind the
ramp as it does in a start from 0 V. Under load the phases conduct
continuously, and the loop makes up the difference.

``run`` rises together with this preload, and the first pulses of a start
come only from it. The DPWM keeps its duty registers at 0 while ``run`` is
low, and a channel whose first period would start before the preload has
reached it lets that period start pass and stays tri-stated, rather than
fire the word from before a hiccup or hold its low side on without a pulse
(see the DPWM part). Such a channel has its first pulse one period later. This holds for every start, from reset, after a hiccup and
after a latch is cleared.

Ramp
~~~~

In RAMP, REGULATE and STOP the reference moves by 1 mV toward its goal every
``ramp_div`` cycles (every cycle when ``ramp_div`` is 0). The goal is the
margined target in RAMP and REGULATE and 0 in STOP. A divider counts the
cycles in which the ramp value differs from the goal and restarts whenever it
steps or the ramp value reaches the goal, so the first step comes
``ramp_div`` cycles after the ramp starts. A start in CCM holds the ramp for
its first switching period (see `Start near or above target`_), and the
divider stops at ``ramp_div`` - 1 meanwhile, so its first step comes in the
cycle after the second preload or ``ramp_div`` cycles after the ramp start,
whichever is later. With the reset ``ramp_div`` of 100
a start from 0 V to 800 mV takes 80,000 cycles (1 ms). RAMP ends in the
cycle after the ramp value equals the goal.

The end of a start must not overshoot. In a start from below the margined
target with tracking off, the output may rise at most 1 % above the margined
target, measured on the plant's output from the enable until power-good
(top-level tests ``top_startup_large``, ``_small``, ``_small_bank1``,
``_random_init``, ``_reset_ramp`` and ``top_prebias_low``, which apply the
limit to ``startup_peak_vout_mv``, and ``top_prebias_near_680`` to ``_799``
at ``ramp_div`` 10 and ``top_prebias_near_740_div40``, ``_700_div100`` and
``_770_div100`` in both builds, all at 0.1 A, which apply it to
``start_peak_vout_mv``, as do ``top_light_start_div100`` and
``top_light_start_div100_400``, at 0.1 A from 0 and 400 mV, and
``top_one_phase_start_0v``, on one phase at 1 A and ``ramp_div`` 40, in
both builds). That is the band to which the rail is regulated
afterwards, so a start never leaves it from above.

``diode_emul`` is high in RAMP while the ramp value is below the goal, until
tracking first limits a ramp value that has reached the ramp start value (the
sensed output the ramp was loaded with). Tracking limits the ramp value in a
cycle of RAMP after the ramp start in which the tracking input is below the
value the ramp would take otherwise (see `Tracking and margining`_), and the
condition is on the ramp value before that cycle. From then on ``diode_emul``
stays low for the rest of RAMP. A start in CCM, which is one from at most
24 mV below the target or from above it, has ``diode_emul`` high only while
the ramp value is below the ramp start value, which tracking alone can cause.
An up-ramp from further below that tracking does not limit therefore runs in
diode emulation until it ends, and a pre-bias near or above the target runs
in CCM from the first cycle of RAMP. The negative
current limit in the balance and DPWM units stays active as a bound, and a
start must not reach it. The phases share the sinking from the first period
because each phase takes its first pulse at its own interleave offset
within that period (see the DPWM part). A phase that missed it would start a
period late while the reference is already falling, and the phase that
started first would carry the difference. The margin is small at the
testbench's soft-start rate. The start from 860 mV at 0.1 A (top-level test
``top_prebias_high``) sinks down to about -9.5 A per phase, close to the
reset ``neg_limit``.

Diode emulation is there so that a pre-biased output below the target is
never pulled down at the start. Tracking ends it only once the ramp value has
risen to the sensed pre-bias, so the reference the phases then regulate to is
never below the output the start found, and sinking current only removes an
overshoot of that reference. A tracking input below the pre-bias holds the
reference below the output, and the start stays in diode emulation for as
long as it does. Once tracking holds the ramp, the reference can stay below
the target for as long as the tracking input does, so the converter must be
able to sink. In diode emulation the loop's overshoot at the end of a tracked
rise would decay only through the load. A tracking input that falls later in
RAMP is followed down in CCM.

For example, with ``trk_code`` at 400 mV a start from 0 V runs in diode
emulation up to 400 mV and in CCM from the first ramp step that tracking holds
back. A start into 500 mV with the same tracking input stays in diode
emulation while the reference is held at 400 mV, and with ``trk_code`` above
the target a start runs as if tracking were off.

End of diode emulation
~~~~~~~~~~~~~~~~~~~~~~

In diode emulation a phase whose current falls to zero is tri-stated until
its next pulse, so at a light charging current the phases run discontinuous.
Each pulse then starts from zero current, and the duty that carries a small
current is far below Vout / Vin. The integrator carries the up-ramp (see
Reference feed-forward), so x0 ends the ramp at that duty. At the reset
``ramp_div`` of 100 and 0.1 A in the large build, for example, x0 is about
160 duty LSB at the last ramp step, while CCM needs about 452 at 800 mV. If
CCM started on that x0, every phase would hold its low side on for most of
the period and sink, up to about 31 A in all, and the output would fall
below the UV threshold.

The sequencer therefore keeps two flags in diode emulation. One is set by
any cycle of a switching period (``dpwm_all_period_tick`` to the next tick)
with ``bal_seq_izero`` high, and at each tick it is copied to the second
flag and restarts. Both are cleared at the ramp start, and only cycles in
which ``diode_emul`` is high count. In the cycle that ends diode emulation,
``seq_vloop_preload`` carries the CCM word D0 - 16 x ``dead_time`` of
`Start near or above target`_, with D0 taken from the ramp value before that
cycle, when both of these hold:

* a switching phase reached zero current in the last complete period, and
* the whole duty LSB of x0 in the cycle before were below half of that word.

This applies whether the ramp reached the goal or tracking ended diode
emulation earlier, but not when diode emulation ends with STOP, HICCUP,
LATCHED, STANDBY or OFF. Below half the CCM duty a discontinuous phase
carries less than a quarter of the current at the edge of conduction, so the
word adds little charge. Nearer that edge, as at the end of a fast ramp, the
loop's lag carries the charging current and x0 is already close to the CCM
duty, and a preload would add the CCM duty to that lag. There the loop takes
the change to CCM on its own. The preload does not hold the loop, so the
catch-up hold of the voltage loop does not start.

Ramp under load
~~~~~~~~~~~~~~~

A start into a loaded rail needs the load current plus the charging current
of the ramp. At the testbench's ramp rate of 8 mV per microsecond, 48 A on
3 mF already needs 72 A, the reset ``oc_total_limit``, and five phases at the
reset ``oc_phase_limit`` of 14 A cannot deliver even that. A light start has
the opposite problem. Its up-ramp runs in diode emulation and is carried by
the integrator (see Reference feed-forward), so the output trails the
reference by the loop's lag, which is about 90 mV at 8 mV per microsecond
with the small build's coefficient bank 1. A ramp that runs on regardless
reaches the goal far ahead of the output, and undervoltage trips as soon as
REGULATE is entered, or the loop winds up on the growing error and the start
trips the total overcurrent limit. Two rules therefore bound every ramp from
its first cycle in RAMP:

* Pacing. The ramp value does not step while the last sample is more than
  twice ``pg_window_mv`` below the reference (``err > pg_window_mv``).
  Once the ramp has been held or backed off, and in every takeover ramp, it
  takes its last step up to the goal only from a sample that is not below
  the power-good window (``2 * err > pg_window_mv`` holds it). A sample at
  the converter's positive full scale counts for neither. The ramp divider
  keeps counting up to ``ramp_div`` - 1 and stops there, so the first step
  after the hold comes in the cycle after the hold ends.
* Back-off. While the phase total below is above ``oc_total_limit`` -
  floor(``oc_total_limit`` / 8), the ramp value steps down by 1 mV every
  ``ramp_div`` cycles instead of toward the goal. With the reset limit of
  1440 the threshold is 1260 (63 A).

The back-off wins over the hold. Neither rule moves the reference by more
than 1 mV in a cycle, so neither pulses ``ref_step``. The ramp therefore
waits for the output, and a start takes as long as the slower of the two.
A start whose output stays within twice the window and whose phases stay
below the threshold keeps the timing of the `Ramp`_ section.

Both rules give up once they have held the ramp back for 256 *
``ramp_div`` cycles (256 cycles with a ``ramp_div`` of 0) since its last
step toward the goal. A voted counter (``u_stall_reg``) counts the cycles in
which the hold or the back-off acts and restarts at every step toward the
goal, and from the cycle after it reaches the limit the ramp moves at its
own rate to the end of RAMP. Otherwise a start into a shorted output, whose
samples never leave the hold, or one whose phases stay above the threshold
would stay in RAMP, where undervoltage is masked. With the limit such a
start reaches REGULATE and ends in undervoltage, or it trips OC_TOTAL on the
way. At 8 mV per microsecond the limit is 32 us.

``bal_all_itotal`` is the sum of the phase averages, and each average lags
its phase by 2^avg_shift samples (1.6 us at the reset ``avg_shift`` of 3),
so we do not compare it directly. The sequencer counts 16-cycle windows
from reset, and in the last cycle of each window it forms

   phase_total = T + 2^avg_shift * (T - T_prev)

where T is ``bal_all_itotal`` in that cycle, T_prev is its value in the last
cycle of the window before, and ``avg_shift`` is ``BAL.avg_shift``
(``cfg_seq_avg_shift``). Every phase average moves once in a window, by
2^-avg_shift of its distance to the new sample, so phase_total is the sum of
the latest samples. The comparison is registered, and the result holds for
the next 16 cycles. Because the total is built from averages rounded to the
current LSB, phase_total can be off by up to 2^avg_shift + 1 LSB per phase
(0.45 A per phase at the reset value). It also carries the ripple of the
samples, which the averages do not.

For example, with the phase currents rising at 1 LSB per cycle toward 80 A,
the first step back comes within two windows and one ``ramp_div`` of the
phases passing 63 A, while ``bal_all_itotal`` passes 63 A about 128 cycles
later (unit test ``seq_backoff_lead``). Pacing keeps the reference within
twice the window of the output, so the loop does not wind up on a large
error, and the back-off turns the current well before the averaged total,
which protection compares with ``oc_total_limit``, gets there. A ramp that has
been held back also takes its last step to the goal only from a sample that
is not below the window, so REGULATE, where protection arms its undervoltage
check, is entered with the output within about ``pg_window_mv`` of the
target, and any other start enters it within twice that.

The rail must come up without a fault in these cases, with power-good and
with no OC_TOTAL, UV or hiccup, and a start from 0 V must also keep the start
overshoot limit of `Ramp`_:

* A start from 0 V into a 48 A load at 8 mV per microsecond on the six
  phases of the large build (top-level test ``top_startup_load_48a``), also
  when the load draws its full 48 A from 50 mV on.
* A start from 0 V into 36 A at 8 mV per microsecond on four phases of the
  large build (``top_startup_load_36a_n4``).
* A start at 5 to 8 mV per microsecond at 2 A on the small build with its
  reset coefficient bank 1 (``top_startup_small_bank1_8mv`` and ``_5mv``,
  at the reset period of 192 counts).
* A new owner without an image that restarts through PREBIAS with five
  phases into 48 A (``top_xs_retire_twin_short_48a_50us_fresh``), whose rail
  must be within ±1 % over 50 us from 500 us after the fault.

Start near or above target
~~~~~~~~~~~~~~~~~~~~~~~~~~

A start above the target must never lift the output above its pre-biased
voltage. It is measured on the plant's output from the enable until
power-good, and the highest output may be at most 2 mV (one ADC step) above
the output at the enable (top-level tests ``top_prebias_above``, ``_heavy``
and ``_small``, 860 mV at 0.1 A and 20 A, and ``top_prebias_near_801`` to
``_809`` in both builds, which apply it to ``start_peak_vout_mv`` when the
output at the enable is at or above the margined target). A start from
below the target keeps the 1 % limit of `Ramp`_.

A start runs in CCM from its first pulse when the sensed output (the ramp
start value) is at most 24 mV below the margined target or above it. Every
phase then starts from zero inductor current, so a first pulse of the full
pre-bias duty would leave the current above zero for the whole first
period, and with six phases the output would rise by about 10 mV before the
loop pulled it back.

We therefore give the first switching period half the duty and hold the loop
and the ramp through it. The preload at the ramp start carries
floor(D / 2), ``hold`` stays high and the ramp value does not step. Exactly
``period`` cycles later a second preload carries D and ``hold`` falls. D is
the pre-bias duty of the ramp start less the dead time,

   D = max(floor(vout * vin_recip / 2^16) - 16 * dead_time, 0)

with ``dead_time`` from the DPWM register in counts. At a light load the
valley current of every phase in CCM is negative, so the high side's body
diode lifts the switch node through the leading dead time and each period
gets ``dead_time`` counts more than its pulse. With the lossless duty every
phase current would then climb by about 0.6 A per period (dead time 2, 5 V
in, 220 nH) until the integrator had worked off the difference, which takes
tens of microseconds.

Every phase takes its first pulse within one period and five cycles of the
ramp start (each at its own interleave offset, see the DPWM part), and the
second preload reaches the DPWM only after that, so each first pulse is a
half one. It takes the current to half the ripple, the low side carries it
to the valley, and from the second pulse on the phase runs around zero
average current. While the first triangles add up the output rises by about
1.5 mV in the large build (``top_prebias_near_801`` to ``_809``). The loop is held so that it does not answer this
rise by cutting the later phases' first pulses, which would leave their
currents below the valley and the output falling by several millivolts, with
an overshoot when the integrator catches up. The ramp is held with it, so
the second preload finds the reference where the first one left it. The
second preload is dropped if the rail leaves RAMP, REGULATE and STOP before
it is due, and ``hold`` then follows ``run``.

The bound of 24 mV keeps the up-ramp of a start in CCM short. Its output
trails the ramp by the lag of the proportional path, and a longer ramp at
8 mV per microsecond ends with enough charging current to pass the 1 %
limit at a light load. A start from
further below runs in diode emulation with half the pre-bias duty (see
`Pre-bias start`_). A start in CCM from
below the target never pulls the output below its pre-bias, because the
ramp value only rises from the sensed output, and tracking below the ramp
start value keeps diode emulation on (see `Ramp`_).

For example, 860 mV at 5 V in with the reset dead time of 2 gives a pre-bias
duty word of 528 and D = 496 (31 counts of 192). The ramp starts with 248
and switches to 496 after 192 cycles, and the reference steps down from
then on. A start from 790 mV runs the same way with 453 and 226 and steps up
to 800 mV with a feed-forward step for every millivolt.

Tracking and margining
~~~~~~~~~~~~~~~~~~~~~~

While ``CTRL.track_en`` and ``trk_valid`` are both high, the ramp value is
limited to ``trk_code`` in RAMP, REGULATE and STOP. The limit acts on the
ramp value itself, so the reference follows a falling tracking input at
once, rises with it at up to the ramp rate, and never steps up when tracking
ends. A ``trk_code`` change reaches ``adc_ref_code`` two cycles later. While
tracking holds the ramp value below the target, RAMP does not end and
power-good stays low.

The output follows the tracking input as it follows any reference, because
the phases run in CCM once tracking has limited the ramp. From
20 us after ``trk_code`` has stopped moving, Vout stays within ±1 % of the
tracking input, taken as the mean, minimum and maximum over a 50 us window
(top-level tests ``top_tracking`` and ``top_tracking_small``, at 1 A per
active phase, with ``trk_code`` held at 400 mV and after a rise to 700 mV at
half the ramp rate). The tests ``top_tracking_falls_small_d1``, ``_d2``,
``_d9`` and ``top_tracking_falls_d1`` apply the same limits after falls
before the rise, at 3 A with ``ramp_div`` 10. The output holds 400 mV for
70 us, then the input falls six times in RAMP, 5 us apart, by 2 to 21 mV
each, and the rise starts 5 us after the last fall. For a tracking input
held from before the start, the 20 us count from the first time the output
reaches it, because the output trails a diode-emulation ramp by the
integrator's lag.

A falling tracking input can move the reference by more than the 1 mV of a
ramp step in one cycle. Every such step pulses ``ref_step`` in the cycle in
which ``adc_ref_code`` takes the new value, as the ramp start does, so the
voltage loop discards its settling samples and flags the next one as the
seed, which also restarts the transient detector's history. The sample error
jumps with the reference, and neither the spike filter nor the detector must
take that jump for a spike or a load step. The duty change of the step still
reaches the loop, spread over the following cycles (see Reference
feed-forward). For example, ``trk_code`` falling from 800 to 700 mV in
REGULATE gives one ``ref_step``, and a fall of 1 mV gives none. The rule
applies in RAMP, REGULATE and STOP, and a series of steps gives one pulse for
each.

Margining moves the target by exactly 5 % rounded to the millivolt with
halves rounded up, m = floor((target + 10) / 20). The hardware computes it as
floor((target + 10) * 1639 / 2^15), which is exact for every 10-bit target.
Margin up gives target + m, saturated at 1023, and margin down gives
target - m. A target of 800 mV is margined to 840 or 760 mV, and 810 mV to
851 or 769 mV. A change of target or margin reaches the ramp one cycle later
and is slewed at the ramp rate. The output trails the reference by the loop's
lag, and a margin change at 8 mV per microsecond or slower, from up to down
included, raises no UV or OV (top-level tests ``top_margin`` and
``top_margin_small``).

Reference feed-forward
~~~~~~~~~~~~~~~~~~~~~~

The voltage loop moves its integrator with the reference instead of waiting
for the error to drive it (see the voltage loop part). For that the sequencer
reports every move of the reference while the phases run in CCM, as steps of
1 mV. It keeps R (``u_ff_ref_reg``), the reference as far as its steps
have reported it. A cycle is live when the state was RAMP,
REGULATE or STOP in the cycle before and still is, and ``diode_emul`` is low
in the cycle before and in this cycle. In a live cycle in which
``adc_ref_code`` differs from R, ``seq_vloop_ff`` carries ``{1, step}`` with

   step = +floor((vin_recip + 32) / 64) when ``adc_ref_code`` is above R, and the negative of it when below

and R moves 1 mV toward ``adc_ref_code``. The step is rnd(vin_recip, 6), the
change of the pre-bias duty for 1 mV (vin_recip / 2^16 duty LSB) in the
loop's state unit of 2^-10 duty LSB. With the reset ``vin_recip`` of 40265
it is 629 (0.614 duty LSB), and its rounding is sized in the compensator
sizing document. In every other cycle ``valid`` is low and ``step`` keeps its
last value, and in a cycle that is not live R takes ``adc_ref_code``.

A 1 mV move therefore gives its step in the cycle in which
``adc_ref_code`` takes it. This covers tracking steps of 1 mV, margin slews,
the soft stop and a down-ramp in CCM. A fall of N mV, which only a
tracking input makes, gives N steps in N cycles from the one with its
``ref_step``, so x0 loses the duty of the fall as it would over a ramp. The
voltage loop folds them also when its answer to the fall holds the sample
on the low clamp. A move that comes
before R has caught up only changes where R is heading.
Spreading the fall keeps the port at the step of 1 mV, and the voltage loop's
pending sum F and hold timer M see nothing that a ramp at one step per cycle
could not give.
The ramp start and a takeover's resume come in cycles that are not live and
give no steps, because the preload or the mirrored image already gives the
loop the duty at the new reference.

For example, with the reset ``vin_recip``, ``trk_code`` falling from 400 to
379 mV in RAMP in CCM gives one ``ref_step`` and 21 falling steps in a row,
which take 21 x 629 = 13,209 (12.9 duty LSB) off x0.

The up-ramp of a start in diode emulation gives no steps, and its last step
(the one that ends diode emulation) gives none either. The step is the
lossless duty change, which holds only in CCM. In diode emulation at a light
charging current the phases run discontinuous and need far less duty than
Vout / Vin, and the feed-forward also holds the integrator, the only part of
the loop that could learn the difference. With steps on this ramp, the
start at the reset ``ramp_div`` of 100 (0.8 mV/us, 2.4 A into 3 mF, as in
``top_startup_reset_ramp``) would run the output up to 98 mV above the
reference and into the overvoltage limit. At 8 mV/us (24 A,
``top_startup_large``) the ramp would end with x0 at the lossless 491 duty
LSB, 30 above the 461 that the rail needs at no load, and with the 24 A
carried by the proportional path 6 mV behind the reference, so the output
would peak at 820.6 mV. The integrator
therefore carries the up-ramp of a start, and the output trails the ramp by
the integrator's lag, which brings the charging current down before the
output reaches the target. The lag is bounded by the pacing of `Ramp under
load`_. Once tracking has ended diode emulation, the steps
start with the next 1 mV step.

Power-good
~~~~~~~~~~

A sample is inside the window when ``|2 * err| <= pg_window_mv``, which is the
output within ``pg_window_mv`` of the reference. The window is centred on the
reference, so it follows a margin slew. In REGULATE, the first sample inside
the window starts a timer that counts the following ``tb_all_tick_us``
pulses, and ``pgood`` rises when the count reaches ``pg_delay_us`` (between
``pg_delay_us`` and ``pg_delay_us`` + 1 microseconds after that sample).
A sample outside the window drops ``pgood`` in the cycle after the sample
is presented, and clears the timer. ``pgood`` is low in every state other
than REGULATE, and leaving REGULATE clears the timer.

Control outputs
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - High when
   * - ``ref_step``
     - One cycle, on entry to PREBIAS, on entry to RAMP from PREBIAS, and
       in RAMP, REGULATE and STOP when ``adc_ref_code`` changes by more than
       1 mV from the previous cycle, and when a mirrored or held reference
       moves ``adc_ref_code`` by more than 1 mV (see Standby and takeover)
   * - ``run``
     - State is RAMP, REGULATE or STOP
   * - ``hold``
     - ``run`` is low, or the first period of a start in CCM (see `Start
       near or above target`_)
   * - ``diode_emul``
     - State is RAMP, the ramp value is below the margined target,
       tracking has not limited a ramp value at or above the ramp start
       value since the ramp start, and in a start in CCM the ramp value is
       below the ramp start value (see `Ramp`_)
   * - ``ramping``
     - State is RAMP or STOP, or state is REGULATE and the reference differs
       from the margined target (a margin slew, or tracking holding it)
   * - ``start_fail``
     - One cycle, when the PREBIAS timer reaches ``prebias_max_us`` in
       PREBIAS
   * - ``state``
     - The voted state

Protection masks its undervoltage check while ``ramping`` is high.
``vout_sensed`` in the status is ``adc_ref_code - 2 * err`` of the latest
filtered sample, clipped to [0, 1023].

Standby and takeover
~~~~~~~~~~~~~~~~~~~~

While ``xs_all_ctrl.standby`` and ``xs_all_mirror.set_valid`` are both high,
the reference in every state outside RAMP, REGULATE and STOP is the adopted
``xs_all_mirror.seq.ref_mv`` instead of 512 mV. The standby's window ADC then
measures the shared output against the owner's reference, and the sequencer
keeps the result of the last sample, "inside" when ``|2 * err| <=
pg_window_mv`` as for power-good. A ``ref_step`` pulse clears that result.
Whenever the mirrored or held reference moves ``adc_ref_code`` by more than
1 mV, in either direction and also back to 512 mV when ``set_valid`` falls,
``ref_step`` pulses with it, so the loop discards the samples that were
converted against the old reference. A move of 1 mV is a ramp step and does
not pulse.

A takeover is decided in the cycle of ``xs_all_ctrl.takeover`` when the
sequencer is in OFF or STANDBY, the rail is enabled, no latch or hiccup pulse
is present, and both ``resume_ok`` and ``set_valid`` are high. The strobe
comes one cycle before ``own_all_drive`` rises, and the rail counts as
enabled in that cycle when it is requested, so the next state is taken in
the first cycle in which this controller drives. Otherwise the
normal rows of the state table apply, which is a start through PREBIAS. An
image in LATCHED is the exception. It takes the sequencer to LATCHED at the
takeover whether or not the rail is enabled, so a rail that latched off on
the owner stays off until ``clear_latch``.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Takeover
     - Mirrored state
     - Next state
   * - Planned
     - REGULATE
     - REGULATE with the ramp value set to the mirrored reference
   * - Planned
     - Any other
     - PREBIAS, the normal start
   * - Unplanned
     - Any
     - STANDBY, waiting for the phases, with the ramp value and
       ``adc_ref_code`` held at the mirrored reference and ``hold`` high

While the unplanned takeover waits, the first cycle with
``pm_seq_phases_ready`` high decides, from the last sample before that cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Mirrored state and last sample
     - Next state
   * - REGULATE, sample inside the window
     - REGULATE at the held reference
   * - REGULATE, sample below the window and not at the converter's
       positive full scale (255), ``set_valid`` still high
     - RAMP from the measured output (see `Ramp from the measured output`_)
   * - Any other
     - PREBIAS with its ``ref_step``

A drive loss, a request going low, or a latch or hiccup pulse ends the wait by
the normal rows. The wait also has the PREBIAS time limit. The PREBIAS timer
counts ``tb_all_tick_us`` pulses while the sequencer stays waiting, and when it
has reached a nonzero ``prebias_max_us`` with the phases still not ready, the
sequencer enters PREBIAS. Its timer starts again there, so a start whose
phases never become ready ends in ``start_fail`` after twice the limit.
``start_fail`` pulses only in PREBIAS. For example, an image whose channels
are all RETIRED leaves nothing to wake, and the new owner goes to PREBIAS
500 us after the takeover with the reset limit. At a resume the ramp value is the mirrored reference and the
goal is the margined target of this controller's own configuration. The
mirrored reference already carries the owner's margin, and in a planned
handover both configurations are equal because their CRCs were compared, so
the reference does not move. After an unplanned takeover with a different
margin it slews to the own goal at the ramp rate. A resume gives no preload,
and the compensator runs from the states loaded at the last adoption.
Power-good normally rises ``pg_delay_us`` after the first sample inside the
window in REGULATE, as after any start. When the owner's ``pgood`` was high
in the image and the last sample before the resume was inside the window,
the timer starts full and the in-window flag set, so ``pgood`` is high from
the first cycle in REGULATE, which is the new owner's first drive cycle, and
drops only on a sample outside the window.
For a planned takeover this uses the image adopted last, and for an
unplanned one the image in use at the takeover.

``seq_xs_state`` carries the voted state and ``adc_ref_code``, which are
loaded at the same edge, with the configured margin and the tracking flag.

Ramp from the measured output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the owner dies under load the output falls for the whole claim and the
stages' ready delay, by about 16 mV per microsecond at 48 A on 3 mF. The new
owner's window ADC has measured the output against the held reference all
that time, so a PREBIAS average would only add 16 samples of delay and let
the output fall further. Instead the sequencer enters RAMP directly, with
the ramp value and ``adc_ref_code`` set to ``vout_sensed`` of the last
sample, and ``ref_step`` pulses because the reference moves by more than
1 mV. ``run`` rises in the same cycle, and one cycle later
``seq_vloop_preload`` carries the whole pre-bias duty D0 of the ramp value
(see `Pre-bias start`_). The output is below the target, so this is a start
into a loaded rail, and it runs in CCM (``diode_emul`` stays low) with that
single preload.

Such a start needs the load current plus the charging current of the ramp,
and the loop, which starts from no inductor current, overshoots on top of
both. The rules of `Ramp under load`_ apply as to every ramp. RAMP ends at
the goal, and power-good follows the normal rule from there.

Voted state and reset
~~~~~~~~~~~~~~~~~~~~~

The state, the ramp value, the ramp divider, the power-good timer and its
in-window flag, the hiccup timer, the pre-bias sample counter and the takeover
flags (waiting, mirrored REGULATE, last sample inside, below the window,
below twice the window) are each held in a
``tk_tmr_reg`` that reloads every cycle, as are the PREBIAS timer
(``u_prebias_reg``), the first-period count of a start in CCM
(``u_first_reg``), the ramp start value with the start in CCM, the end of
diode emulation, the end of pacing and the two zero-current flags
(``u_diode_reg``), the count of cycles
the ramp was held back (``u_stall_reg``), the count of low cycles of the
enable pin (``u_pin_reg``) and the feed-forward's reported reference
(``u_ff_ref_reg``), so an upset in one copy is masked at once and written over
at the next edge. The 16-sample sum, the margined target, the window of the
16 latest pre-bias samples, the full duty held for the second preload, the
comparison of x0 with half the CCM word and the output registers are plain registers that are recomputed or reloaded
from voted values. The back-off's window count, the total at the end of the
last window and the registered comparison are plain as well. An upset in
them falsifies phase_total for at most two windows, which moves the ramp by
a few 1 mV steps.

During reset the state is OFF, ``adc_ref_code`` is 0, ``hold`` is high and
every other output is low. In the first cycle after reset the reference
becomes 512 mV.

Verification
~~~~~~~~~~~~

The unit testbench (dv/unit/seq) drives the sequencer with a behavioural
output model, a window ADC and a loop sample stream that follow the
plant-side models, and checks every cycle against a scoreboard built from
this part: the state table, the 16-sample average and its rounding, the
preload duty (with the zero-current flags and the x0 comparison of the end
of diode emulation), the ramp value, ``diode_emul``, ``ramping``,
power-good, the ``ref_step`` rule and the feed-forward steps. A
bound checker (``tk_seq_checker``) asserts the state rules above in every
test.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Case
   * - ``seq_start_0v``
     - Start from 0 V with the up-ramp in diode emulation and no
       feed-forward step
   * - ``seq_prebias_400``
     - Pre-biased start at 0.4 V in diode emulation with half the pre-bias
       duty as its preload
   * - ``seq_prebias_860``
     - Pre-biased start at 0.86 V, down-ramp in CCM with no diode
       emulation, half preload at the ramp start and the full one a period
       later, both less the dead time, with ``hold`` high and the ramp held
       in between
   * - ``seq_de_end``
     - Four starts from 0.4 V at ``ramp_div`` 100. With zero current in
       every period and x0 at 100 duty LSB the end of diode emulation
       preloads the CCM word of 799 mV, and with x0 at 300, without zero
       current or without period ticks it preloads nothing
   * - ``seq_prebias_near``
     - Starts from 790 and 780 mV in CCM with a feed-forward step for every
       millivolt of their up-ramps, one from 770 mV in diode emulation, and
       one from 790 mV with the tracking input at 780 mV that keeps diode
       emulation until the ramp value is back at 790 mV
   * - ``seq_prebias_round``
     - Averages on a rounding half, positive and negative
   * - ``seq_prebias_refresh``
     - An output falling by 8 mV per microsecond from 860 mV while the
       phases wake for 40 us: the average follows the 16 latest samples, and
       the ramp starts within 25 mV of the output (a stale first average
       would be about 300 mV off)
   * - ``seq_reseed``
     - Exactly two ``ref_step`` pulses per start, again after a hiccup
   * - ``seq_tracking``
     - Tracking input ignored when off, holding the ramp below target,
       released, and limiting in REGULATE
   * - ``seq_tracking_sink``
     - Tracking holding the ramp at 400 mV after a start from 0 V, with the
       output lifted 20 mV above the reference: diode emulation ends at the
       first limit and the output is pulled back. A start into 400 mV with
       the tracking input at 300 mV and then 399 mV keeps diode emulation
       and the output, a rise to 430 mV ends it, a fall to 350 mV is followed
       down in CCM, and a start with the tracking input above the target
       stays in diode emulation to the end of the up-ramp
   * - ``seq_tracking_step``
     - Falling ``trk_code`` steps of 100, 2 and 1 mV in REGULATE, RAMP and
       STOP: one ``ref_step`` in the cycle of each step above 1 mV and the
       loop's next sample flagged as the seed
   * - ``seq_margin``
     - Margin slews at the ramp rate, then every 10-bit target with margin up
       and down against the exact rounding
   * - ``seq_pgood``
     - Power-good delay, drop outside the window, 24 excursions at different
       phases against the timebase
   * - ``seq_soft_stop``
     - Soft stop to 0 mV and OFF
   * - ``seq_hiccup_latch``
     - Hiccup delay, latch-off, ``clear_latch``, enable pin and STANDBY
   * - ``seq_start_under_load``
     - Start from 0 V at 8 mV per microsecond with the output lagging the
       ramp by more than twice the window: pacing from the first cycle, the
       back-off, REGULATE entered from a sample inside the window, and a
       second start paced the same way
   * - ``seq_start_lag``
     - Light starts at 8 and 5 mV per microsecond behind an output that
       trails the reference by 90 and 56 mV unpaced: the reference at most
       58 mV ahead of the output in RAMP, REGULATE entered with the output
       above 770 mV, and power-good
   * - ``seq_start_stall``
     - A start into a shorted output and one with the total held above the
       threshold at 8 mV per microsecond: both reach REGULATE once the ramp
       has been held back for 256 ramp steps' time
   * - ``seq_backoff_lead``
     - A model of the balance averages (six phases, ``avg_shift`` 3) fed
       with a total rising at 1 LSB per cycle from 40 A: no step back at
       40 A, and the first step back at most 60 cycles after the phases pass
       63 A and not before they reach 1260 - 54 LSB
   * - ``seq_pin_low_time``
     - Enable pin lows of 1 to 7 cycles in REGULATE leave the state and
       power-good alone, and a low of 8 cycles enters STOP exactly at the
       end of the eighth
   * - ``seq_prebias_timeout``
     - Phases never ready: ``start_fail`` exactly at the limit, once, the
       hiccup from protection's model, the timer restarted in the next
       PREBIAS, a limit of 0 waiting without end, and a start that finishes
       before the limit
   * - ``seq_upset``
     - One-copy upsets in the voted registers, compared cycle by cycle with
       an undisturbed run
   * - ``seq_random_1`` to ``_3``
     - 400 random actions on fixed seeds (enable, drive ownership, hiccup,
       latch and clear, margin, target, output steps) under the scoreboard
       and a model of the state table
   * - ``seq_xs_standby_ref``
     - Standby reference from the image, steps above 1 mV, back to 512 mV
       without an image, OFF standby
   * - ``seq_xs_planned``
     - Planned takeover resuming in REGULATE, from a RAMP image, without an
       image and without a request
   * - ``seq_xs_unplanned``
     - Unplanned takeovers resuming, ramping from the measured output or
       restarting by the window and the mirrored state, the wait ended by its
       time limit, by a drive loss and by a hiccup
   * - ``seq_xs_drive_loss``
     - Drive loss in REGULATE, RAMP, STOP and PREBIAS
   * - ``seq_xs_random_1``, ``_2``
     - 150 random actions with takeovers of random kind after random
       adoptions, under the scoreboard
