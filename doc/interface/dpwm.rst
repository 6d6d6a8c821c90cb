DPWM and interleaver
--------------------

The DPWM (``tk_dpwm``) turns the loop's common duty word into one pulse train
per channel. A duty mixer adds each channel's balance trim and its sample
correction and writes the channel duty registers. A master counter, which is the same for every
channel, runs from 0 to PERIOD - 1, and an offset table places each switching
channel's turn-on at k * PERIOD / N behind it. Each channel then runs its own
period counter, a trailing-edge modulator with sigma-delta dither and dead
time, an output guard and a drive gate.

We modulate the trailing edge, so the high-side pulse starts at a fixed
point of the channel's own period and the on-time decides where it ends. The
on-time is latched once per period, at the period start, from the duty
register. It is the integer part of the duty word plus the carry of a 4-bit
sigma-delta accumulator fed with the fraction, which gives an average
resolution of 1/16 count (0.78125 ns) over 16 periods.

Cycle numbers below refer to ``clk``. "The pins" are ``stage_pwm`` and
``stage_pwm_en`` of one channel. A channel is "high" when both are 1, "low"
when ``stage_pwm_en`` is 1 and ``stage_pwm`` is 0, and "tri-stated" when
``stage_pwm_en`` is 0 (``stage_pwm`` is then 0 too).

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg_dpwm_cfg``
     - in
     - ``period``, ``dead_time``, ``min_on``, ``min_off``, ``dither_en``
   * - ``vloop_dpwm_duty_s6``
     - in
     - Duty update ``{valid, duty}`` from the voltage loop
   * - ``pm_all_role``
     - in
     - Role of every channel
   * - ``pm_dpwm_role_next``
     - in
     - The roles that ``pm_all_role`` takes at the next edge
   * - ``pm_all_bias_en``
     - in
     - Bias enable of every channel, as driven to the stages
   * - ``pm_dpwm_bias_next``
     - in
     - The bias enables that ``pm_all_bias_en`` takes at the next edge
   * - ``pm_dpwm_n_active``
     - in
     - N, the number of ACTIVE and JOINING channels
   * - ``pm_dpwm_ctrl``
     - in
     - ``skip_mode``, ``skip_fire``, ``skip_on``, ``join_valid``,
       ``join_duty``
   * - ``bal_dpwm_trim``
     - in
     - Signed trim of every channel, in duty LSB
   * - ``bal_dpwm_oc_fast``, ``bal_dpwm_neg_limit``, ``bal_dpwm_izero``
     - in
     - Per-channel levels from the latest current sample
   * - ``trans_all_ctrl``
     - in
     - Uses ``allon`` and ``blank``
   * - ``prot_all_ctrl``
     - in
     - Uses ``shutdown`` and ``ov_hold``
   * - ``seq_all_ctrl``
     - in
     - Uses ``run`` and ``diode_emul``
   * - ``sync_all_ready``
     - in
     - Synchronized ready of every stage
   * - ``sync_dpwm_ready_next``
     - in
     - The value that ``sync_all_ready`` takes at the next edge, the vote
       of the synchronizers' first flops
   * - ``own_all_drive``
     - in
     - High while this controller owns the drive
   * - ``own_all_drive_next``
     - in
     - The value that ``own_all_drive`` takes at the next edge
   * - ``xs_dpwm_ctrl``
     - in
     - ``stop`` and ``pending`` levels, ``align`` pulse with ``count``,
       ``layout`` with ``role`` and ``n_active`` (see `Handover controls`_)
   * - ``stage_pwm``, ``stage_pwm_en``
     - out
     - Channel pins, a voted register per channel that holds the guard's
       level gated by the drive gate of the same cycle (see `Pin flops`_)
   * - ``dpwm_all_period_tick``
     - out
     - High in every cycle in which the master count is 0
   * - ``dpwm_all_chan_duty``
     - out
     - The channel duty registers
   * - ``dpwm_all_switching``
     - out
     - Channel was high in its current or its previous period
   * - ``dpwm_xs_count``
     - out
     - The voted master count, for the state mirror and the handover
   * - ``dpwm_scrub_tmr_err``
     - out
     - OR of the disagreement flags of the unit's voted registers,
       registered

Every output is a flop output, and the pins are voted.

Configuration limits
~~~~~~~~~~~~~~~~~~~~

The configuration is registered once inside the unit, so a change acts one
cycle later. A ``period`` below 96 is taken as 96. The unit uses two derived
values, where P is the period and D the dead time:

- ``min_off_eff`` = max(``min_off``, D)
- ``on_max`` = P - 2 D - ``min_off_eff`` - 2

``on_max`` leaves room in every period for both dead times, the minimum
off-time and one count of dither on the turn-on.

The host keeps ``min_on`` at or below half the steady on-time, which is
Vout / Vin x P (15 counts at 800 mV, 5 V and 192 counts). Every shorter pulse
is raised to ``min_on``, so a larger value leaves the loop too little room to
cut the duty after a load release and, above the steady on-time, drives the
output over its target.

A ``period`` change while the rail runs keeps the loop's duty word, and with
it the on-time, so the duty ratio steps by the ratio of the periods (by half
for 192 to 128 counts) and the output moves until the loop answers. To avoid
it, the host changes ``period`` and ``vin_recip`` with the rail off.

Duty mixer
~~~~~~~~~~

In the cycle after ``vloop_dpwm_duty_s6.valid`` (cycle 7 of the main path)
every channel's duty register is written with

  duty_k = clamp(u + trim_k + c_k, 0, 4095)

where u is the duty word of the update, trim_k is the balance trim, a
signed count of duty LSBs (``trim_t``, 13 bits), and c_k is the sample
correction described below. For a JOINING channel, while
``join_valid`` is high, duty_k is then limited to at most ``join_duty``. The
registers hold their value in every other cycle. Balance sends a zero trim
for channels that are not ACTIVE.

While ``seq_all_ctrl.run`` is low the registers are cleared instead. In the
cycle after any cycle with ``run`` low (and ``xs_dpwm_ctrl.pending`` low, see
below) every duty register holds 0, and a duty update in such a cycle is not
written. The sequencer raises ``run`` in
the same cycle as its start preload, and the preload reaches the registers
three cycles later (two cycles through the loop and one through the mixer),
while a channel decides its period two cycles after the word it uses is
read. Without the clear, a channel whose period started in the first five
cycles after ``run`` rises would take the word the registers held before the
start, which after a hiccup is the full-load duty, and fire it into a
shorted or low output.

With the clear alone, that channel would switch through a period without a
pulse, and in CCM its low side would then be on from zero current, so its
current would fall by Vout / L for a whole period. A voted flag beside the
registers therefore records that they have been written since the last
clear, and it passes through both on-time stages with the word. A channel
in the first period of a start (see `Channel period`_) lets its start value
pass while the flag at the end of its on-time stages is low, and
``xs_dpwm_ctrl.pending`` is low. It stays idle and tri-stated and takes the
same match one period later, with its first pulse from the preload. Its
offset accumulator only moves at period starts, so that match comes exactly
P cycles after the one it let pass. For example, with ``run`` rising in
cycle t the preload is in the registers from cycle t + 3, a channel whose
period would start in t + 1 to t + 5 starts in t + P + 1 to t + P + 5
instead, and one that starts in t + 6 or later reads the preload.

A pending planned claim (``xs_dpwm_ctrl.pending``) is the exception to the
clear. While ``pending`` is high the registers are not cleared, and every
duty update is written as if ``run`` were high. The standby's loop tracks
the owner's samples (see the redundancy part), so its updates carry the
owner's word. A channel that kept its period start due through the drive
gap takes it in the first cycle in which the new owner's ``run`` is high,
and without this rule it would compute its on-time from a cleared register
and give no pulse. Only updates that arrive while ``pending`` is high are
written, so a standby whose loop is held (an image in SKIP, for example)
keeps the registers at 0 and its delayed starts give no pulse.

The timing works out as follows. ``pending`` rises in the cycle after the
standby's release instant, and the next update follows within one ADC
sample (16 cycles), so the registers hold the word from 17 cycles after the
release instant. The old owner drops the line no earlier than 19 cycles
after its release instant. The standby needs at least 6 cycles from the
drop to read the line released twice, claim it and read it back asserted
through its synchronizer, and ``run`` follows one cycle after its
``drive_oe``, so ``run`` comes at least 26 cycles after the owner's release
instant, or 24 after the standby's, which can be 2 cycles later. The
register is therefore written at least 4 cycles before the three cycles
ahead of the start that the on-time needs. A sample dropped in that window
(an adoption) can still cost the pulse. When ``pending`` falls with ``run``
still low (a claim that failed), the registers are cleared in the next
cycle.

The trim and the correction are whole numbers of duty LSBs, and one LSB is
1/16 count, so they go through the same sigma-delta dither as the fraction
of u. Apart from dropping to zero, a trim or a correction changes at most
once per period, five cycles after the tick.

Sample correction
~~~~~~~~~~~~~~~~~

The word u moves by several duty LSB from one update to the next, because
the ADC resolves 2 mV and the compensator turns one ADC LSB into about 20
duty LSB at once. Each channel takes its on-time from u at its own point of
the period, so each channel gets its own samples of that movement. Averaged
over the few tens of periods that a phase current needs to follow (L / R is
about 30 periods), the samples of two channels differ by one or two duty
LSB, and at 5 V in one LSB moves a phase by about 0.5 A. The balance trims
follow far too slowly to remove this, so the DPWM evens out the words
itself. The correction c_k of every ACTIVE channel settles on the distance
of the mean word from the word the channel latches, so every channel uses
the same mean duty.

The word a channel latches in a period is the word register as it stood two
cycles before the channel's period start, which is the word its on-time is
computed from. Only period starts at which the channel fires a pulse in
linear mode (not pulse skipping) count, and with two such starts in one
period the later one counts. A period runs from a tick cycle up to the cycle
before the next tick, so a word latched in the tick cycle itself belongs to
the period that starts there. At every tick the unit takes, for the ACTIVE
channels that latched a word w_k in the period that ends there, the sum S of
those words and their number N. The integrator C_k of each of these
channels, in 1/256 duty LSB, then becomes

  C_k - floor((256 (N w_k - S) + N C_k) / 8)

four cycles after the tick, limited to -16255 to +16255. The correction,
c_k = floor((C_k + 128) / 256), is loaded one cycle later, five cycles after
the tick, like the balance trim. A period counts only when the sequencer
regulated in every cycle of it (``seq_all_ctrl.run`` high, ``ramping`` and
``hold`` low), because during a ramp or around a preload the word moves on
purpose and the channels' different latch points would turn that movement
into corrections. In a period that does not count, no channel has a word, so
every C_k is kept. An ACTIVE channel that latched no word
keeps C_k. For a channel that is not ACTIVE, C_k is cleared and c_k is 0 from the
next cycle, so a channel that comes back starts from zero.

Without the N C_k term C_k would integrate the sample error for ever. With
it, C_k settles where 256 (w_k - S / N) + C_k is zero, which gives c_k the
rounded value of S / N - w_k. It follows a change of the sample error with a
pole at 1 - N / 8 per period, so within one or two periods at N = 6 and at
once at N = 8. The corrections of the ACTIVE channels add up to zero apart
from rounding, so the mean duty that the voltage loop sees does not move.
For example, with six channels that latch 0x1F0, 0x1F4, 0x1EE, 0x1F2, 0x1F0
and 0x1F4 every period, the mean is 0x1F1 and the corrections settle on 1,
-3, 3, -1, 1 and -3.

Master counter and offsets
~~~~~~~~~~~~~~~~~~~~~~~~~~

The master counter counts 0, 1, ..., P - 1 and wraps. ``dpwm_all_period_tick``
is high while it is 0. When P changes, a count at or above the new P - 1
wraps to 0 in the next cycle.

The switching channels are the ACTIVE and JOINING ones. They take positions
0 to N - 1 in channel order, and the channel at position k gets the offset

  offset_k = (k * P * R_N + 2048) >> 12

in sixteenths of a count, where R_N is 1/N with 16 fractional bits, rounded
(65536, 32768, 21845, 16384, 13107, 10923, 9362 and 8192 for N = 1 to 8).
This is k * P / N rounded to 1/16 count, within 0.6 of a sixteenth. So
192 / 6 gives exactly 32 and 192 / 7 gives 27.4375. N is
``pm_dpwm_n_active`` limited to 1 to ``NUM_CH``, and a position past N - 1
takes the offset of position N - 1. A channel that does not switch gets the
offset of the next position.

The offset table is rewritten by a small sequencer. A change of N, of P or of
the set of switching channels starts it in the next cycle, and every entry
holds its new value within 11 cycles of the change. The sequencer also
rewrites the table every 2,016 cycles when nothing changes, because N can
stay the same for days and an upset table entry must not stay. An upset entry
is therefore repaired within 2,027 cycles. A channel takes the repaired
entry at its second period start after the repair, and a channel period
lasts at most 512 cycles, so the channel starts at its own offset again
within 3,051 cycles of the upset, inside one 4,096-cycle scrub pass. The
sequencer's state, its refresh timer and its copies of N, P and the channel
set are voted. The table and the walk's reciprocal, step and running sum
are not (see Voted state).

Channel period
~~~~~~~~~~~~~~

Every channel has its own period counter. The cycle in which it is 0 is the
channel's period start, and the counter then counts up by one per cycle. At
each period start the channel latches a start value s for its next period
start. s is the integer part of its offset plus the carry of a second 4-bit
accumulator that adds the offset's fraction at every period start, so the
average of s is exactly the table offset. A channel that does not switch,
and has no pulse latched for its period, loads s from its table entry in
every cycle instead. A channel that begins switching therefore has its first
period start at its own offset, so channels that begin together (the phases
at the start of a ramp, for example) never share a first pulse.

The next period start is the cycle after the first cycle in which both hold:

- the master count equals s and either the channel's counter is at least
  (P - 1) / 2 (rounded down) or the channel is in its first period of a start
  (see below), or such a match has already happened in this period
- the channel's counter has reached its earliest restart value, which is the
  latched on-time plus ``min_off_eff`` (``min_off_eff`` alone in a period
  without a pulse).

A counter that reaches 511 restarts as well, which can only happen after an
upset of the offset table or when PERIOD drops below the latched start
value. The P / 2 rule takes every change of offset the nearer way, so a new
offset is adopted at the next period start by stretching or shortening that
period's off-time by up to P / 2. A change of exactly P / 2 shortens the
period. This is the change of the remaining phase when two phases drop to
one, and stretching there would leave the rail without a pulse for one and
a half periods right after the loss. In ``top_retire_mask_last_spare_small``
the lowest output after the loss is 798.0 mV with the shorter period and was
781.5 mV with the longer one. The on-time is never cut, and the earliest restart value keeps the gap
to the next pulse at or above ``min_off_eff``. In steady state the channel
therefore starts its period in the cycle after the master count equals s, and
a channel at offset 0 starts in the cycle after ``dpwm_all_period_tick``.

A channel in its first period of a start is exempt from the P / 2 rule, and
it lets a start value pass that comes up before the start preload has
reached its on-time stages (see `Duty mixer`_).
The channel is in that period when ``seq_all_ctrl.run`` is high, it does not
switch and has no pulse latched, ``xs_dpwm_ctrl.pending`` is low, and it has
had no period start with ``run`` high since ``run`` was last low. The flag
behind the last condition is set in every cycle in which ``run`` is low,
cleared at the first period start with ``run`` high, and voted with the
channel state. Such a channel has no pulse whose gap the rule could shorten,
and this matters at the start of a ramp. While the
phases wake, their table entries are all 0, so every idle channel restarts
at the tick just before the phase manager makes them ACTIVE. The table then
places them at their offsets, and with the P / 2 rule a channel with an
offset below P / 2 would wait a whole period for its first pulse. For
example, with six phases at P = 192 and ``run`` rising 4 cycles after that
tick, the channel at offset 32 first turns on about 36 cycles after the tick
rather than 228. Every phase then switches within the first period of the
ramp, as the half-duty first period of a start above the target expects
(see the sequencer part).

A channel that stops switching while ``run`` stays high (a blank or all-on
override, a shed and later add, a retired neighbour) keeps the P / 2 rule,
and so do the channels of a standby and of a new owner while its claim is
pending.

On-time and dither
~~~~~~~~~~~~~~~~~~

The on-time of a period is taken from the duty register as it stands three
cycles before the period start. With d the duty word, a the channel's dither
accumulator and f = d[3:0] when ``dither_en`` is set (0 otherwise):

- c = 1 when a + f >= 16, else 0, and a becomes (a + f) mod 16
- the raw on-time is d[11:4] + c
- a raw on-time of 0 gives no pulse, and any other is limited to
  max(raw, ``min_on``) and then to at most ``on_max``

The accumulator is reset to 0 and moves only at period starts at which the
channel switches and is not pulse skipping. A start whose raw on-time is 0
moves it too, although it gives no pulse. Over any 16 consecutive such
periods with the same d the on-times add up to exactly 16 d[11:4] + f, so
the average is d / 16 counts.

Pin sequence
~~~~~~~~~~~~

The pins follow the channel counter with one cycle of latency. With the
period start in cycle C, on-time t and dead time D, a switching channel is

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cycles
     - Pins
   * - C + 1 to C + D
     - tri-stated (leading dead time)
   * - C + D + 1 to C + D + t
     - high
   * - next D cycles
     - tri-stated (trailing dead time)
   * - then until the next period's leading dead time
     - low, or tri-stated in diode emulation
   * - the whole period when t = 0 (no pulse)
     - low, or tri-stated in diode emulation

Diode emulation is on while ``seq_all_ctrl.diode_emul`` or ``skip_mode`` is
high, or the channel is JOINING. The low side then turns to tri-state two
cycles after a cycle in which the channel is low and ``bal_dpwm_izero`` is
high, and it stays tri-stated until the next high interval. A period without
a pulse keeps a tri-stated low side tri-stated, and so does a channel whose
first switching period has no pulse, so the low FET is never turned on into
zero current.

Output guard
~~~~~~~~~~~~

The guard is the last stage of every channel. It holds the channel's level in
a voted register with two run counters and enforces, whatever its inputs do:

- every high interval lasts at least ``min_on`` counts
- every interval between two high intervals lasts at least ``min_off``
  counts
- a high interval is entered only from a tri-state interval of at least D
  counts, and is always left into tri-state when D is not 0
- a tri-state interval ends in the low side only after D counts

Only a cut ends a high interval early. The cut causes are a closed drive
gate, ``prot_all_ctrl.shutdown`` and ``bal_dpwm_neg_limit``. The first cycle
after a cut cause is seen is tri-stated, and a closed drive gate tri-states
the pins in the same cycle. After reset the guard counts the gap from the end
of reset, so the first pulse also waits ``min_off`` counts.

Drive gate
~~~~~~~~~~

Behind the guard, the drive gate forces both pins low unless all of these
hold in the same cycle:

- the role is ACTIVE, JOINING or SHED
- ``sync_all_ready`` is high
- ``pm_all_bias_en`` is high now and was high in the previous cycle
- ``own_all_drive`` is high

A closed gate also counts as a cut, so the channel stops switching and
starts again only at a period start.

Pin flops
~~~~~~~~~

The pins are not built from the guard and the gate in their own cycle,
because their inputs all move on the same edge and a pin made of them could
carry a glitch where one rises while another falls. Each channel instead
holds its two pins in a voted register (``u_pins_tmr`` of the gate, three
flops and a majority voter), and at every edge the register loads the
guard's next level gated by the gate of the next cycle. That gate is decided
on the values its inputs take at the same edge:

- the role from ``pm_dpwm_role_next``, the next state of the phase
  manager's voted role
- ready from ``sync_dpwm_ready_next``
- bias from ``pm_dpwm_bias_next``, with ``pm_all_bias_en`` as the history,
  since that is what the bias history loads
- ownership from ``own_all_drive_next``, the next value of ``drive_oe``

So the pins in every cycle are exactly the guard's level gated by that
cycle's gate, and a retirement, a shutdown, a lost ready or a lost
ownership still tri-states them in the cycle in which the cause is seen.
Every cycle number in this part holds unchanged. The three flops of the
register load the same value, and a majority of inputs that all move the
same way moves once, so the voted pin changes at most once per edge. The
same holds with one flop upset, because the voter then follows the two
others.

Note that the ready term comes from the first flops of the voted ready
synchronizers, so the path from those flops through the gate to the pin
flops is a synchronizer path. It leaves a metastable first flop one cycle
less that path's delay to resolve, where the second synchronizer flop has
the whole cycle, and layout must keep it short.

Role and mode changes
~~~~~~~~~~~~~~~~~~~~~

At each period start the channel decides whether it switches in the new
period. It does when its role is ACTIVE or JOINING, ``seq_all_ctrl.run`` is
high, the drive gate is open and ``shutdown`` is low. The decision is taken in
the cycle before the period start, together with ``skip_fire``, so joining,
adding a phase, shedding and a low ``run`` take effect at the channel's own
period start and never cut or start a pulse in the middle of a period.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Change
     - Effect
   * - SPARE or WAKING to JOINING, SHED to ACTIVE
     - First pulse at the channel's next period start, full width
   * - ACTIVE to SHED, ``run`` low
     - The running period completes, tri-stated from the next period start.
       With ``run`` low the duty registers are cleared (see `Duty mixer`_)
   * - ready or bias high again
     - Switching resumes at the next period start
   * - RETIRED (or any role but ACTIVE, JOINING and SHED), ready low, bias
       low, ownership lost
     - Tri-stated in the same cycle by the drive gate, that is in the first
       cycle in which the role, ready, bias or ownership input shows it
   * - ``shutdown``
     - Tri-stated from the next cycle, switching resumes at the first
       period start after it falls
   * - ``bal_dpwm_neg_limit``
     - Tri-stated from the next cycle until the channel's next period start

Handover controls
~~~~~~~~~~~~~~~~~

The redundancy unit uses four controls when the drive passes to the twin.
While ``xs_dpwm_ctrl.stop`` is high, no channel starts a new period. A
channel whose start value comes up while ``stop`` is high keeps the start
due, as while a claim is pending, and stays in the low-side interval of its
previous period. ``allon`` raises no pulse either. A pulse whose period
started before ``stop`` rose runs to its normal end, and the guard's
``min_on`` and dead time apply as always. So no new rising edge appears at
the pins later than D + 2 cycles after the cycle in which ``stop`` is first
high.

When ``stop`` falls while the controller still drives (the owner cancelled
the handover), every channel with a start due takes it in that cycle as an
ordinary period start, with its full on-time from its current duty
register, or as soon as the off-time since its previous pulse has reached
``min_off_eff``. Several channels can start in the same cycle. When ``stop``
falls because the owner dropped the drive, its gate is closed in that cycle
and the due starts are taken without a pulse.

A start taken from a due flag (late) arms the channel's next start value at
once, without the half-period rule, so the next period starts at the
channel's own offset when the off-time rule allows it and otherwise as soon
as it does. A late pulse of ``on_max`` fills the whole period (``on_max`` +
2 D + ``min_off_eff`` + 2 = P), so while the duty stays at ``on_max`` the
channel stays late by the same delay. It is back on its offset in the first
period in which its on-time is below ``on_max`` by at least the delay.

An ``xs_dpwm_ctrl.align`` pulse in cycle t loads the master counter with
``xs_dpwm_ctrl.count`` at the end of cycle t, so the count is ``count`` in
cycle t + 1 and goes on from there. A count above P - 1 loads 0. The channels
are not restarted. Each one meets its start value s at the new count and
takes its next period start from there as for any offset change, so a period
can be stretched or shortened once, and the off-time rule of `Channel
period`_ still holds. ``dpwm_all_period_tick`` follows the new count.

While ``xs_dpwm_ctrl.layout`` was high in the previous cycle, the offset
table counts the channels whose ``xs_dpwm_ctrl.role`` is ACTIVE or JOINING
and uses ``xs_dpwm_ctrl.n_active``, in place of the phase manager's roles
and count. A standby therefore places every channel's period start where
the owner has it. The select is registered so that it covers the cycle
between ``own_all_drive`` rising and the phase manager's role load.

While ``xs_dpwm_ctrl.pending`` is high, a channel whose period start comes
while its gate is closed, its role does not switch or ``seq_all_ctrl.run``
is low keeps the start due and takes it in the first cycle in which all
three allow it, with ``min_off`` as always. A channel whose gate opens and
whose role switches while ``pending`` is high starts switching in that
cycle with its low side on, up to its first pulse.

Overrides
~~~~~~~~~

The overrides act on the channel's request, ahead of the guard, in this
order of priority:

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - Rank
     - Input
     - Effect
   * - 1
     - cut causes
     - Tri-state, as above
   * - 2
     - ``ov_hold``
     - A switching channel goes low (after ``min_on`` and D if it was
       high) and stays low while ``ov_hold`` is high, in diode emulation
       too. An ACTIVE or JOINING channel that does not switch goes low as
       well, which discharges an output above the OV threshold in PREBIAS
       (see the protection part). Any other channel stays tri-stated
   * - 3
     - ``blank``
     - No pulse starts, and a running pulse ends once it has lasted
       ``min_on``
   * - 4
     - ``oc_fast``
     - No pulse starts, and a running pulse ends once it has lasted
       ``min_on``. No further pulse in that period
   * - 5
     - ``allon``
     - Every channel whose role is ACTIVE, JOINING or SHED, with ``run``
       high and its gate open, goes high at once through D and the guard
   * - 6
     - ``skip_mode``
     - The on-time is ``skip_on`` counts, limited as above and without
       dither, and a pulse fires only in periods whose start saw
       ``skip_fire`` high
   * - 7
     - JOINING with ``join_valid``
     - Duty limited to ``join_duty`` by the mixer

A ``blank`` seen at any time in a period, and an ``oc_fast`` seen in the
cycle before the period start or during the period, block the channel's own
pulse for the rest of that period. The channel returns to its own phase at
its next period start, so an override never leaves a runt.

An ``allon`` blocks no pulse. At its period start C a channel latches k,
the number of cycles in a row up to and including C - 1 in which ``allon``
reaches it (0 if it does not reach it in C - 1). If the channel has a pulse
latched and sees ``allon`` in that period, it skips the leading dead time and
stays high after the all-on up to cycle C + D + t - k of the table above. A
pulse that is running when the all-on starts therefore keeps its own end,
and a period that starts during an all-on gets a high interval of t cycles,
its own on-time, from the all-on's first high cycle, or the all-on itself
where that is longer. So an all-on never shortens or removes a pulse. For
example, on three phases a one-sample all-on (16 cycles) that covers a
channel's period start with k = 5 and a pulse of t = 34 leaves that channel
high for 34 cycles in all. Cut at the end of the all-on, the channel would lose
the pulse of that whole period, one third of the phases' charge in that
period. After an ``allon`` that ends past the
high interval, a channel that does not switch in the period is tri-stated
and a switching channel is low (tri-stated in diode emulation once the
current reaches zero) until its next period start.

Reset
~~~~~

Reset acts asynchronously on every register of the unit. From the moment
``rst_n`` falls both pins of every channel are low, so every stage is
tri-stated, and the duty registers, accumulators and offset table are
cleared. After release the master counter starts from 0, the offset table is
rewritten within 11 cycles, and a duty update in the first cycle is written
as usual. Each channel has its first period start when the master count
next equals 0 after its counter has passed P / 2, and its first pulse is a
whole one.

Voted state
~~~~~~~~~~~

The master counter, the derived limits, the period tick, every channel's
period counter, latched compare values, flags and all-on counts, both stages of every
channel's on-time pipeline with its dither accumulator, every guard's level
and run counters, the bias history of every drive gate and the offset
sequencer live in ``tk_tmr_reg``. So do the duty registers and the whole
sample correction: the delayed word, the tick delays, the latched and
snapshot words with their flags, the sum and count, and every channel's
error, step and integrator. A single upset in one copy is masked at once and
repaired at the next clock edge, and it raises ``dpwm_scrub_tmr_err`` one
cycle later.

The duty registers and the correction are voted because an upset in either
can move a phase by amperes, a duty register at once and the correction for
longer than a scrub pass. A flip of the top bit of a duty register sets that
channel's on-time up to ``on_max`` for one pulse, which at 5 V in and 220 nH
would add about 30 A to that phase unless the phase's fast overcurrent ends
the pulse early. The integrator of a channel leaks toward zero only by a
factor of 1 - N / 8 per counted period, and not at all in pulse skipping or
while periods do not count. A
flip of its top bit adds 64 duty LSB (4 counts) to the channel's duty. At
the 0.5 A per LSB given under `Sample correction`_ the phase current heads
for a shift of 32 A, and with L / R at about 30 periods it moves by several
amperes before a slow leak has taken the jump away. Any stage that feeds
the integrator (the word, a latched word, the sum, count, error or step) can
give it the same jump.

The remaining registers are not voted. Each is rewritten often enough that
the effect of an upset is gone within one scrub pass, and no pulse leaves
the guard's bounds, because the guard sits behind all of them.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Register
     - Effect of its worst bit
     - Gone after
   * - Rounded correction of a channel
     - Rewritten from the voted integrator in every cycle. Only an upset in
       a cycle that writes the duty registers counts, and it sets that
       channel's duty off by up to 64 LSB, so one pulse is up to 4 counts
       off (about 1 A at 5 V in, well inside the ripple)
     - The next update, at most 16 cycles later while samples arrive
   * - Offset table entry, and the walk's reciprocal, step and running sum
     - An entry is off by up to 128 counts until the next rewrite. The
       channel's period start moves, and a period can stretch to 512
       cycles. Widths, ``min_off`` and the dead time still hold
     - The channel's own offset within 3,051 cycles (see `Master counter
       and offsets`_)
   * - A channel's offset accumulator, its next value and its latched
       start value
     - The start value is rewritten in every cycle and taken only at a
       period start, so one period start moves by up to 128 counts. A
       flipped accumulator bit only moves the 16-period carry pattern of
       the offset fraction, which keeps its mean
     - The next period start, and the mean offset over any 16 periods is
       unchanged
   * - The standby layout select
     - Rewritten in every cycle. One cycle of the wrong roles restarts the
       offset sequencer, which is restarted with the right ones in the
       next cycle before it writes an entry
     - One cycle

Note that a corrupted offset fraction or accumulator leaves the fraction's
carry pattern in another phase for good, so single period starts can differ
by one count from those of a controller without the upset, as can the
dither of the on-time after a pulse of another width. Both patterns keep
their means.

Worked example
~~~~~~~~~~~~~~

Six channels are ACTIVE at P = 192, with D = 2, ``min_on`` = 4 and
``min_off`` = 4, and the loop sends u = 0x1E7 (30.4375 counts) with zero
trims. N = 6, so R_6 = 10923 and the offsets are 0, 32, 64, 96, 128 and 160
counts exactly, with no fraction. ``on_max`` is 192 - 4 - 4 - 2 = 182.

Channel 0 starts its period in the cycle after each tick (cycle C). Its pins
are tri-stated in C + 1 and C + 2, high from C + 3, tri-stated for two counts
after the high interval and low for the rest of the period. The fraction is
7/16, so the dither accumulator runs 7, 14, 5, 12, 3, ... and the on-time is
30 or 31 counts. Seven of every 16 pulses are 31 counts wide and the mean is
30.4375 counts. Channel 1 does the same 32 counts later, channel 2 64 counts
later, and so on.

If channel 3 is retired, N drops to 5 and the table is rewritten within 11
cycles. The remaining channels 0, 1, 2, 4 and 5 take positions 0 to 4, with
offsets 0, 38.375, 76.8125, 115.1875 and 153.625 counts (rounded from
k * 38.4). Channel 1 then alternates its start value between 38 and 39 so that
its mean is 38.375. Each channel adopts its new offset at its next period
start by lengthening that period's off-time, and no pulse is cut except the
one channel 3 was driving when it was retired.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/dpwm``) measures every pulse at the pins and
computes the expected values from the rules above. Its tests run in the
``make test`` suite. The figures below were measured there.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - What is checked
     - Measured
   * - ``dpwm_width``, ``dpwm_width_no_dither``
     - Every pulse width against the dither model, mean of every 16
       pulses, dead time, limits at ``min_on`` and ``on_max``
     - Every 16-pulse mean equal to d / 16 (limited), dead time exactly D
   * - ``dpwm_offsets``, ``dpwm_offsets_small``
     - Mean turn-on over 32 periods for every N from 1 to ``NUM_CH`` at
       P = 192 and P = 200, random channel sets
     - Largest error 0.027 count against k * P / N (bound 0.0625)
   * - ``dpwm_n_change`` (five runs, two with random configuration)
     - 60 changes of N at random phases with random duty and a change of
       P from 192 to 200, every pulse width exact, table rewrite time,
       then offsets
     - No shortened pulse, table rewritten within 11 cycles, offsets
       within 0.027 count
   * - ``dpwm_duty_phase``
     - Duty updates at all 192 phases of the channel counter, every
       width exact
     - 196 pulses, all as specified
   * - ``dpwm_low_duty``
     - One channel at duty words 0x001 to 0x00F, every width exact, and
       the pulses in 16 periods from a tick at each word
     - Exactly d pulses in each window, 156 pulses checked
   * - ``dpwm_roles``, ``dpwm_roles_small``
     - Join, shed, add, retire, ready loss and ownership loss
     - Join and add give full first pulses, retirement cuts at once
   * - ``dpwm_gate_edges``, ``dpwm_gate_edges_small``
     - Channel 0 retired, its ready dropped, ownership closed, and all three
       at once, on the edge of every level change of its pins (tri-state to
       high, high to tri-state, tri-state to low and low to tri-state at
       D = 3, low to high and high to low at D = 0) and one edge before and
       after it. Every pin level from four cycles before the edge to eight
       after it against the pin sequence
     - 72 cases, every level as specified
   * - ``dpwm_cuts``
     - Exact pin timing of ``neg_limit``, ``oc_fast``, ``blank``,
       ``shutdown``, ``ov_hold``, ``allon`` (from the low interval, inside
       a pulse and over a period start), ``run``, ready and bias, bias
       rising in the cycle of the period start decision
     - All as specified
   * - ``dpwm_half_step``
     - Two phases to one and back at random points of the period, with the
       remaining channel at position 1, so its offset moves by P / 2
     - 16 changes, each with one period of 96 cycles and no gap over 192
   * - ``dpwm_first_start``, ``dpwm_first_start_small``
     - Every channel turned from WAKING to ACTIVE in the cycle after a
       tick, ``run`` raised three cycles later
     - Each first pulse at tick + k * P / N + D + 2, none shared, and
       every one within the bound that the sequencer part gives for the
       first pulses of a ramp
   * - ``dpwm_restart``, ``dpwm_restart_small``
     - A wide word in the registers when ``run`` falls, no update while it
       is low, then ``run`` raised at every phase within one channel
       spacing with a preload of 4 two cycles later, as at a hiccup
       restart. Every pulse in the two periods after each restart
     - 24 restarts (48 in the small build), 94 (73) pulses checked, none
       above 4 counts
   * - ``dpwm_first_wait``, ``dpwm_first_wait_small``
     - As ``dpwm_restart`` with a preload of 320 (20 counts). Each channel's
       pins from the rise of ``run`` to the end of its first pulse
     - 24 restarts, 192 first pulses (small build: 48, 192), no low-side
       cycle before any of them, none wider than the preload allows
   * - ``dpwm_reset``
     - Four resets asserted between clock edges in mid-traffic, a duty
       update in the first cycle after each, every later width exact
     - Pins low at once and during reset, all pulses after it whole
   * - ``dpwm_example``
     - The worked example above, before and after channel 3 is retired
     - Offsets 32, 64, 96, 128, 160, then 38.375, 76.8125, 115.1875,
       153.625, and 14 of 32 pulses 31 counts wide
   * - ``dpwm_overrides`` (five runs, two with random configuration)
     - Random streams of every override, bounds on every pulse, the
       override rules and the drive gate
     - No bound violated
   * - ``dpwm_skip``
     - Pulse skipping with random ``skip_fire`` and diode emulation
     - A ``skip_on`` pulse in exactly the fired periods
   * - ``dpwm_equalize``, ``dpwm_equalize_small``
     - A word pattern that repeats every period gives every channel its own
       latched word. Every duty register exact against the correction
       rules, then each correction against the rounded S / N - w_k, their
       sum, and the clearing of a shed channel
     - Every correction equal to the expected value, sum at most N / 2
   * - ``dpwm_upset_counter``
     - 80 single-bit upsets in one copy of voted registers, including the
       period tick and the on-time pipelines, every width exact
     - All flagged, no pulse changed
   * - ``dpwm_upset_table``
     - Upset offset table entries, one just after its rewrite
     - Repaired after at most 2,015 cycles (bound 2,027)
   * - ``dpwm_upset_mixer``, ``dpwm_upset_mixer_small``
     - Top bit of a copy of the integrator (N = 1 at P = 192, N = 2 at
       P = 255, N = 6), of the step in the cycle it is used, of the word and
       of a duty register, and of the unvoted rounded correction in a cycle
       that writes, each watched for one scrub pass against the model
     - Voted ones flagged and no duty register changed. Rounded correction
       gone after 16 cycles (bound 16)
   * - ``dpwm_upset_place``, ``dpwm_upset_place_small``
     - A channel's offset accumulator and its next value, its start value
       at a period start, the walk's step and running sum during a walk
       and the layout select, every width exact and the pin bounds kept
       throughout
     - Table exact after at most 2,018 cycles (bound 2,027), every mean
       offset within 1/16 count over 32 periods from one scrub pass after
       the upset
   * - ``dpwm_xs``, ``dpwm_xs_small``
     - Exported count, ``stop`` at six random instants with an ``allon``
       under it, ``align`` to random counts and to a count above P - 1
     - No rise later than D + 2 cycles after ``stop``, pulses resume, the
       count loaded, offsets within 1/16 count after an alignment

The testbench holds the role, bias, N, ready and ownership in registers of
its own, as the top's source flops, and the tests write their next values.
A change written in a cycle therefore reaches the DPWM at the next edge.

The bound checker ``tk_dpwm_checker`` is bound to every instance and asserts
the drive gate, ``min_on``, ``min_off``, the dead time on both sides of every
high interval, the duty register writes and their clearing while ``run`` is
low.

The channel proof (``dv/formal/dpwm_channel.sby``, ``make formal``) holds
the gate's inputs in flops loaded from free next values, as the top does,
and proves at the pins that a driven pin had the gate's inputs of the
previous cycle allowing it, that the pins obey the gate of their own cycle,
and the ``min_on``, ``min_off`` and dead time bounds. Its cover task
reaches a high pin cut by a closed gate.

Known limitations
~~~~~~~~~~~~~~~~~

- The offsets are measured after N has settled. The phase error of a
  channel during the two periods in which it adopts a new offset is not
  measured.
