Voltage loop
------------

The voltage loop (``tk_vloop``) takes every window ADC sample, rejects
spikes, subtracts the AVP load line and runs a three-pole three-zero
compensator in parallel form. The compensator output u[n] leaves the loop as
a duty word in cycle 6 of the sample, and the DPWM mixer writes it into the
channel duty registers in cycle 7. The branch states are updated after u[n]
is known, in cycles that the next sample does not need, so only the product
d * e[n] sits on the sample's path.

Everything in this part is exact to the bit and the cycle, so a reference
model can be written from it alone. Cycle numbers count from the cycle in
which ``adc_valid`` is high (cycle 0 of that sample). "At the end of cycle k"
means the clock edge that closes cycle k, and a register written there shows
its new value in cycle k + 1.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``adc_valid``, ``adc_error``
     - in
     - ADC sample, 9-bit signed, 2 mV per LSB
   * - ``cfg_vloop_cfg``
     - in
     - Decoded active configuration: ``bank_sel``, ``avp_en``,
       ``avp_gain``, ``settle_samples``, ``spike_max``, ``spike_thr``,
       ``duty_max``, ``duty_min``
   * - ``vloop_cfg_coef_rd``, ``vloop_cfg_coef_addr``
     - out
     - Coefficient read of word ``addr`` of the active bank, registered
   * - ``cfg_vloop_coef_data``
     - in
     - Corrected coefficient word, valid in the cycle after the read
   * - ``vloop_cfg_idle``
     - out
     - High in cycles in which a configuration commit may copy (see
       `Idle and bank switching`_)
   * - ``seq_all_ctrl``
     - in
     - Uses ``ref_step`` and ``hold``
   * - ``trans_all_ctrl``
     - in
     - Uses ``hold``
   * - ``pm_vloop_hold``
     - in
     - Hold that also stops the compensator clock
   * - ``seq_vloop_preload``, ``trans_vloop_preload``, ``pm_vloop_preload``
     - in
     - One-cycle preload requests, each a valid bit and a duty word
   * - ``seq_vloop_ff``
     - in
     - One-cycle feed-forward step, a valid bit and the signed duty change
       of a 1 mV reference step (see Reference feed-forward)
   * - ``bal_all_itotal``
     - in
     - Total current, 13-bit signed, 50 mA per LSB
   * - ``dpwm_all_period_tick``
     - in
     - One-cycle pulse at every master period start
   * - ``bal_vloop_oc_fast``
     - in
     - ``bal_dpwm_oc_fast`` of every channel, ``MAX_CH`` wide, 0 at and
       above ``NUM_CH``
   * - ``pm_vloop_active``
     - in
     - High for every channel whose role is ACTIVE, ``MAX_CH`` wide
   * - ``xs_all_ctrl``
     - in
     - Uses ``standby``, ``adopt``, ``peer_frame`` and ``set_start`` (see
       Standby and takeover)
   * - ``xs_all_mirror``
     - in
     - Uses the compensator states of the adopted image
   * - ``vloop_xs_state``
     - out
     - x0, x1 and x2 as after the last commit, and the active bank
   * - ``vloop_all_err_s2``
     - out
     - Filtered sample ``{valid, seed, err}``, cycle 2
   * - ``vloop_dpwm_duty_s6``
     - out
     - Duty update ``{valid, duty}``, cycle 6 of a sample, or two cycles
       after a preload
   * - ``vloop_cfg_status``
     - out
     - ``duty``, ``clamp_hi``, ``clamp_lo``, ``busy``, ``bank_active``,
       ``sat_count``
   * - ``vloop_gate_en``
     - out
     - Registered enable of the compensator clock gate
   * - ``vloop_scrub_tmr_err``
     - out
     - OR of the disagreement flags of the unit's voted registers,
       registered

Every output is a flop output, except ``vloop_cfg_status.bank_active`` and
``vloop_xs_state.bank``, which pass ``cfg_vloop_cfg.bank_sel`` through.

Number formats
~~~~~~~~~~~~~~

All values are two's complement unless the table says unsigned. "Duty LSB" is
the duty word's LSB, 1/16 of a DPWM count. The state unit is 2^-10 duty LSB,
so a state holds 14 integer bits (sign included) and 10 fractional bits of
the duty word, a range of -8192 to +8192 duty LSB.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Quantity
     - Format
     - Meaning
   * - Sample ``adc_error``, filtered ``err``
     - s9
     - ADC LSB (2 mV)
   * - AVP correction ``avp_corr``
     - s10
     - ADC LSB
   * - Error e[n]
     - s10
     - ADC LSB, in [-512, 511]
   * - States x0, x1, x2, state sum, u_full
     - s24
     - 2^-10 duty LSB
   * - Feed-forward step, pending sum F
     - s12, s24
     - 2^-10 duty LSB
   * - Pole operand op_i
     - s18
     - 2^-4 duty LSB, x_i with its six low bits rounded off
   * - Products
     - s36
     - exact 18 x 18 product, no bit dropped
   * - Duty word out
     - u12
     - duty LSB

Coefficient words
~~~~~~~~~~~~~~~~~

A bank holds eight 18-bit words. The five gain words are scaled by their own
shift from the SHIFT word, so each one can use the whole 18-bit range
whatever its magnitude. The poles have a fixed binary point.

.. list-table::
   :header-rows: 1
   :widths: 8 10 22 60

   * - Word
     - Name
     - Real value
     - Role
   * - 0
     - KD
     - KD * 2^-(10 + s_d)
     - d, duty LSB per ADC LSB, on the sample's path
   * - 1
     - KI
     - KI * 2^-(10 + s_ki)
     - integrator gain, duty LSB per ADC LSB per sample
   * - 2
     - P1
     - P1 * 2^-17
     - pole of branch 1, in [-1, 1)
   * - 3
     - R1
     - R1 * 2^-(10 + s_r1)
     - input gain of branch 1, duty LSB per ADC LSB
   * - 4
     - P2
     - P2 * 2^-17
     - pole of branch 2
   * - 5
     - R2
     - R2 * 2^-(10 + s_r2), or R2 * 2^-(6 + s_r2) in cascade
     - input gain of branch 2 (from e[n], or from x1 in cascade)
   * - 6
     - SHIFT
     - fields below
     - per-branch shifts and the cascade bit
   * - 7
     - SPARE
     - not read
     -

.. list-table:: SHIFT word
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - s_d
     - right shift of KD * e
   * - [7:4]
     - s_ki
     - right shift of KI * e
   * - [11:8]
     - s_r1
     - right shift of R1 * e
   * - [15:12]
     - s_r2
     - right shift of R2 * e, or of R2 * op1 in cascade
   * - [16]
     - cascade
     - 1 feeds branch 2 from x1 instead of e[n], for a double pole
   * - [17]
     - reserved
     - ignored

As an example, bank 0 after reset has KD = 81137 with s_d = 2, so
d = 81137 / 2^12 = 19.81 duty LSB per ADC LSB, and KI = 88822 with
s_ki = 11, so the integrator gains 88822 / 2^21 = 0.0424 duty LSB per ADC LSB
and sample. The reset banks and their design are described in the
compensator sizing document.

Arithmetic operators
~~~~~~~~~~~~~~~~~~~~

Three operators are used everywhere below. Every intermediate result is
computed wide enough that it cannot overflow before the saturation that
follows it, so nothing ever wraps.

* ``rnd(v, s)`` is the arithmetic right shift by s with round half up:
  ``floor((v + 2^(s-1)) / 2^s)`` for s > 0, and v for s = 0. Note that a
  negative half rounds toward plus infinity (``rnd(-3, 1) = -1``). The
  shifts are 4-bit fields, so s is 0 to 15 and the rounding reads at most
  bit 14 of the 37-bit product. The fixed shifts (11 for the pole, 6 for
  the operands and 15 for the AVP load line) are within the same limit.
* ``satN(v)`` clips v to [-2^(N-1), 2^(N-1) - 1].
* ``add(a, b) = sat24(a + b)``. Every adder of the compensator is this
  saturating add.

Capture and spike filter
~~~~~~~~~~~~~~~~~~~~~~~~

``adc_error`` is registered at the end of cycle 0 when ``adc_valid`` is high.
In cycle 1 the filter decides, and at the end of cycle 1 it writes
``vloop_all_err_s2``, which is therefore valid in cycle 2 for exactly one
cycle. The filter keeps the last accepted value L (s9), the count of
consecutive replaced samples S (4 bits), a settle count T (4 bits), a stale
count C (5 bits) and a seed flag P. All five are 0 after reset.

For a sample s in cycle 1 the rules apply in this order:

#. If ``seq_all_ctrl.ref_step`` is high in that cycle, the sample is
   discarded (``valid`` = 0) and T and P are loaded as in the next
   paragraph. This sample does not count as a settle sample.
#. Else, if T > 0 or C > 0, the sample is discarded, and T decrements if
   it is above 0.
#. Else, if P = 1, the sample is accepted without a spike test as the seed:
   ``err`` = s, ``seed`` = 1, L = s, S = 0, P = 0.
#. Else, if ``|s - L| > spike_thr`` and ``S < spike_max``, the sample is
   replaced: ``err`` = L, ``seed`` = 0, S = S + 1, L unchanged.
#. Else the sample is accepted: ``err`` = s, ``seed`` = 0, L = s, S = 0.

``|s - L|`` is taken on 10 bits and compared unsigned with the 9-bit
``spike_thr``. With ``spike_max`` = 0 no sample is ever replaced.

A ``ref_step`` pulse in any cycle loads T = ``settle_samples``, C = 16 and
P = 1 at the end of that cycle, whether or not a sample is in cycle 1. In
every later cycle without a ``ref_step``, C decrements while it is above 0.
So with the reset value of 3, the three samples after the step are
discarded and the fourth becomes the seed. Discarded samples reach nothing
downstream, so the compensator does not move until the seed arrives, and the
seed itself is a normal sample for the compensator.

The stale count is there because the converter samples 16 cycles before it
delivers (see the window ADC in the interface part), so a sample that reaches
cycle 1 within 16 cycles after ``ref_step`` was converted against the old
``adc_ref_code``. No sample converted before a reference step reaches the
loop or protection, whatever ``settle_samples`` is, and this holds for every
``ref_step`` (the ramp start from pre-bias, a falling tracking input and the
moves of the standby's reference). With ``settle_samples`` = 0, for example,
a step in cycle t discards a sample in cycle 1 at t + 5, and the next one at
t + 21 becomes the seed.

AVP and the error e[n]
~~~~~~~~~~~~~~~~~~~~~~

The AVP correction is a register ``avp_corr`` (s10, reset 0). It is
recomputed once per switching period on multiplier B:

* A ``dpwm_all_period_tick`` in cycle t starts the request.
* The product ``P = {0, avp_gain[17:1]} * itotal`` (both s18) is
  taken in cycle t + 2, or in cycle t + 3 if a sample uses multiplier B in
  cycle t + 2. ``itotal`` and ``avp_gain`` are read in the cycle of the
  product. ``avp_gain`` is unsigned Q2.16, and its LSB is dropped to fit the
  signed multiplier, so the gain resolution is 2^-15 ADC LSB per 50 mA.
* At the end of the following cycle ``avp_corr = sat10(rnd(P, 15))``.
* ``pm_vloop_hold`` high in any cycle of the request, from t + 1 to the
  update, drops it at the end of that cycle, and ``avp_corr`` keeps its
  value. A tick during a running request is ignored.

The error is computed in cycle 2 from the filtered sample and written at the
end of cycle 2:

* ``e[n] = sat10(err - avp_corr)`` when ``avp_en`` is 1,
* ``e[n] = err`` (sign-extended) when ``avp_en`` is 0.

Compensator
~~~~~~~~~~~

The transfer function is

  U(z) / E(z) = d + ki z^-1 / (1 - z^-1) + r1 z^-1 / (1 - p1 z^-1) + r2 z^-1 / (1 - p2 z^-1)

with distinct poles. With the cascade bit set, branch 2 is driven by x1, so
the last term becomes r1 r2 z^-2 / (1 - p z^-1)^2 for p1 = p2 = p. The
integrator pole is exactly 1 because x0 only adds.

For one sample with error e and states x0, x1, x2 (all before the update),
the bit-exact computation is:

.. code-block:: text

   pd      = sat24(rnd(KD * e, s_d))                      cycle 4
   xs      = add(add(x0, x1), x2)                         before cycle 4
   u_full  = add(pd, xs)                                  cycle 5
   r       = rnd(u_full, 10)                              cycle 6
   clamp_hi = r > duty_max
   clamp_lo = r < duty_min            (checked only if clamp_hi = 0)
   duty    = clamp_hi ? duty_max : clamp_lo ? duty_min : r

   inc     = sat24(rnd(KI * e, s_ki))                     cycle 6
   x0'     = M > 0 or ((clamp_hi or L) and inc > 0) or (clamp_lo and inc < 0) ? x0 : add(x0, inc)

   op1     = sat18(rnd(x1, 6))
   op2     = sat18(rnd(x2, 6))
   x1'     = add(sat24(rnd(P1 * op1, 11)), sat24(rnd(R1 * e, s_r1)))          cycle 8
   in2     = cascade ? op1 : e
   x2'     = add(sat24(rnd(P2 * op2, 11)), sat24(rnd(R2 * in2, s_r2)))        cycle 10

``duty_min`` and ``duty_max`` are zero-extended, and r is compared as a
signed value, so a negative u always clamps to ``duty_min``. The clamp flags
of the sample feed its own integrator update. That is the anti-windup rule
(conditional integration): while the output sits on a clamp, the integrator
never moves further into it, and it is free to move back out at once.

The current limit is a saturation of the loop's actuator as well. When the
DPWM cuts the pulses of every ACTIVE channel at ``oc_phase_limit``, a higher
duty word adds no current, and an integrator that kept rising would release
its surplus as an overshoot once the cut ends (for example when a spare takes
its share after a phase failure). L is therefore the flag that holds positive
increments while the output is current-limited. The loop keeps two cut masks,
C for the current master period and C' for the previous one (both 0 after
reset). At the end of every cycle:

* without a ``dpwm_all_period_tick``, C = C | oc, where oc is
  ``bal_vloop_oc_fast`` in that cycle,
* with a tick, C' = C | oc and then C = oc,
* L = 1 when at least one bit of ``pm_vloop_active`` is set in that cycle and
  every ACTIVE channel has its bit set in the new C | C', else L = 0.

A cut blocks a channel's pulses for the rest of its own period, so L covers
every channel whose current was at the limit at least once since the start
of the previous master period. A channel that is not ACTIVE does not count, and one ACTIVE
channel that was never cut keeps L low, because that channel still answers a
higher duty. Negative increments are never held by L. The three registers are
voted. As an example, in the small build with one phase lost at 24 A the two
remaining ACTIVE phases carry 12 A each and peak near 16 A, above the reset
``oc_phase_limit`` of 14 A. In ``top_detect_open_24a_small_ch0`` both are
cut in every period from the retirement until the spare takes its share, and
x0 holds over that time.

M is the hold timer of Reference feed-forward as it is in cycle 6, and L is
taken in cycle 6 as well. The
states x0', x1', x2' are written together at the end of cycle 10 (the
commit), and x0 then also takes the pending feed-forward (see below). The state sum xs is a register that is recomputed from the states
in every cycle in which the compensator clock runs, so after a commit or a
preload it is current two cycles later.

Schedule
~~~~~~~~

Two 18 x 18 multipliers (A and B) are shared by the products. The
coefficient port delivers one word per cycle, one cycle after the read, and
the word is registered before it enters a multiplier. Every product is
registered at the end of the cycle in which it is taken.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Cycle
     - Coefficient read
     - Work
   * - 0
     -
     - ``adc_valid``, schedule starts (see below)
   * - 1
     - KD
     - sample registered, spike decision
   * - 2
     - SHIFT
     - ``vloop_all_err_s2`` valid, e[n] computed, admission decided
   * - 3
     - KI
     - A: KD * e
   * - 4
     - P1
     - u_full computed
   * - 5
     - R1
     - A: KI * e, rounding and clamp computed
   * - 6
     - P2
     - ``vloop_dpwm_duty_s6`` valid, x0' computed, A: P1 * op1
   * - 7
     - R2
     - B: R1 * e
   * - 8
     -
     - x1' computed, A: P2 * op2
   * - 9
     -
     - B: R2 * in2
   * - 10
     -
     - x2' computed, commit at the end of the cycle
   * - 11
     -
     - state sum recomputed

A sample starts the schedule when ``adc_valid`` is high in a cycle in which
the schedule is idle or in its cycle 11. A sample that is dropped in its cycle
k (see Hold) frees the schedule from cycle k + 1, and a sample that is not
admitted in cycle 2 frees it from cycle 3. A sample that arrives while the
schedule is busy still passes through the spike filter and
``vloop_all_err_s2``, but the compensator skips it. At the nominal 16 cycles
between samples every sample starts the schedule.

Hold
~~~~

The hold condition is ``((seq_all_ctrl.hold | xs_all_ctrl.standby) &
!track) | trans_all_ctrl.hold | pm_vloop_hold``, where ``track`` is the
standby tracking of Standby and takeover. A hold, a mirror load or any
preload request in one of cycles 1 to 10 of a sample drops that sample at
the end of that cycle:

* The sample is admitted in cycle 2 only if its ``vloop_all_err_s2.valid``
  is 1 and no hold or preload was high in cycles 1 and 2.
* The duty update in cycle 6 is emitted only if no hold or preload was high
  in cycles 1 to 5.
* The commit at the end of cycle 10 happens only if no hold or preload was
  high in cycles 1 to 10.

So while a hold is high the states never change (a preload excepted) and no
new duty update appears from the cycle after the hold rises. A feed-forward
step is no hold and drops no sample. A duty update
already emitted in the cycle of the rise stands. ``pm_vloop_hold`` also
drops the clock enable (see Clock gating).

Preload
~~~~~~~

A preload request ``{valid, duty}`` in cycle t selects one source, in the
order sequencer, transient path, phase manager. At the end of cycle t + 1
the states are set to

* x0 = duty * 2^10 (the 12-bit duty zero-extended into the state),
* x1 = 0 and x2 = 0,

so the next sample gives u_full = pd + duty * 2^10, which is the preload
duty plus d * e[n]. In cycle t + 2 ``vloop_dpwm_duty_s6`` carries
``{1, clamp(duty)}`` with the same clamp as a sample, and the status clamp
flags follow it. A preload is applied whatever the hold inputs are, and it
drops any sample in flight as described above. Requests in two consecutive
cycles are both applied in turn, so the later one stands.

The sequencer's start preload arrives in the cycle in which ``run`` rises, so
its duty update in t + 2 is the first word of the start. The DPWM writes it
into its duty registers in t + 3, and it clears them while ``run`` is low,
so no word from before the start is left there.

Reference feed-forward
~~~~~~~~~~~~~~~~~~~~~~

When the reference moves, the duty that holds the output on it moves with it.
The integrator alone can only follow a ramp while the error is large enough to
drive it, so the output trails the ramp by the duty change per sample over ki.
With bank 0 at 4 mV/us that is 0.49 / 0.0424 = 11.6 ADC LSB (23 mV), and when
the ramp stops the integrator catches up at its own rate. We therefore give
the loop the reference's duty directly. For every millivolt that the reference
moves in CCM the sequencer sends the duty change of 1 mV on ``seq_vloop_ff``
(see the sequencer part), and the loop adds it to x0. The integrator holds
while the reference moves. The duty that the ramp's charging current needs is
then carried by d and the two branches, and it goes away with the error when
the ramp stops instead of staying in x0 to be unwound.

A step ``{1, step}`` in cycle t is registered and applied at the end of cycle
t + 1, where a pending sum F (reset 0) takes ``add(F, step)`` with the step
sign-extended. F is folded into x0 at the next commit:

.. code-block:: text

   H  = duty_max * 2^10
   L  = duty_min * 2^10
   x0 = clamp_hi and F > 0 ? max(x0', min(x0' + F, H))
      : clamp_lo and F < 0 ? min(x0', max(x0' + F, L))
      : add(x0', F)

with the clamp flags of the committing sample and ``duty_min`` and
``duty_max`` as they are in its cycle 9. F is the duty change of the
reference move and not the loop's own answer, so it is folded also when the
sample sits on a clamp. A fold toward that clamp stops at the clamp's duty,
and an x0 that is already beyond it stays where it is. This keeps x0 from
winding up past the rail, for example while a ramp under heavy load holds the
duty at ``duty_max``. F restarts after every commit. A commit, a preload and
a mirror load each restart F at the edge at which they write the states, to
the step applied at that same edge or to 0 when there is none. A preload and a mirrored image
already give the duty at the reference in use, so the steps collected before
them are dropped.

The integrator hold uses a timer M (9 bits, reset 0). M is loaded with 256 at
the end of a cycle in which a step is applied and otherwise counts down to 0.
A sample adds no integrator increment when M is not 0 in its cycle 6, so a
step applied at the end of cycle a holds every sample whose cycle 6 lies in
a + 1 to a + 256. Any ramp of at least 1 mV per 3.2 us therefore runs with the
integrator held throughout. A slower ramp needs little charging current, and
the integrator runs between its steps.

A start in CCM needs the hold for longer. Its phases begin from zero current
and build the load and charging current through the loop, and on one or two
phases that takes tens of microseconds, so the output can still be well
below the reference when the ramp stops. If the integrator ran on that lag,
x0 would hold the duty of the missing charge when the output arrived, and
the output would overshoot the target while x0 unwound. The catch-up hold
therefore keeps the integrator held until the output has reached the
reference. Its voted state is a flag C, a flag G, a 2-bit count S and a
lowest error E, and it works as follows:

- C is set, G is set, S is cleared and E is loaded with 255 at the end of a
  cycle with ``run`` high in which ``seq_vloop_preload`` is valid while
  ``seq_all_ctrl.hold`` is high (the half preload of a start in CCM, see the
  sequencer part), and also at the end of every cycle with C set in which
  ``seq_all_ctrl.ramping`` is high.
- C, G, S and E are cleared at the end of a cycle in which ``run`` is low.
- Otherwise, while C is set, a sample valid at ``vloop_all_err_s2`` with
  err below E loads E with err and sets G, and one with err at most 0 while
  ``ramping`` is low clears C.
- In a cycle in which C is set and M is 0, the hold time counts. S is
  cleared if G is set and increases by 1 otherwise, C stays set only if G
  is set or S was below 3, and G then takes only that cycle's new lowest
  error. M is loaded with 256 at the end of that cycle whenever C stays set
  by this rule.

A sample adds no integrator increment when M is not 0 or C is set in its
cycle 6. The hold therefore ends within 256 cycles of the first sample at or
above the reference after the ramp, or once four hold times in a row
(1,024 cycles) have brought no new lowest error, which bounds it where the
proportional path alone cannot lift the output to the reference, for
example under a heavy load. With six phases the output reaches the
reference soon after the ramp and the hold ends there, while one phase
(``top_one_phase_start_790``) keeps it for tens of microseconds.

While the integrator holds, the loop's gain at low frequency is only
d + r1 / (1 - p1) + r2 / (1 - p2), which for bank 0 is
19.81 - 61.11 + 46.77 = 5.47 duty LSB per ADC LSB. A feed-forward that misses
the duty the rail needs by some amount therefore shows up as an error of that
amount over 5.47 until the integrator runs again. The step is the lossless
duty change, close to the truth in CCM, where x0 already holds what the rail
needed before the reference moved. It is far off in diode emulation, where
the phases can run discontinuous, so the sequencer sends no steps there.

Steps are collected in F during a hold as well, and the first commit after the
hold folds them in unless the preload that ends the hold restarts F first. F
can only saturate if it collects far more than a full-scale ramp without a
commit (1023 steps of at most 1024 are below 2^20). The steps of a tracking
fall add up to the fall, so they stay within the same bound. A clip of the
fold counts in ``sat_count`` like any other saturation of the sample. A fold
that stops at a clamp's duty is not a clip.

The feed-forward follows from the rules above for every reference move in CCM:
tracking, margin slews, the soft stop and the down-ramp of a start above the
target. The up-ramp of a start in diode emulation sends none, and the
integrator carries it as it carries any error. The bank switch leaves F and M
alone, since both banks share the state unit. A tracking fall of more than
1 mV comes with ``ref_step``, so the loop reseeds, and its steps follow one per
cycle from the cycle of the ``ref_step``, as many as the fall has millivolts.
The settling samples after the reseed make no commit, so the steps collect in
F. The loop's answer to a larger fall holds the committing sample on the low
clamp, and the fold then takes the whole fall unless x0 would pass L. With
the reset ``vin_recip`` one fall of 50 mV takes 31,450 (30.7 duty LSB) off x0
at that commit. The ramp start comes with ``ref_step`` and a preload and
sends no steps. The transient path's handback preload and the phase
manager's skip-exit preload restart F.

For example, at the reset ``vin_recip`` each 1 mV step adds 629 (0.614 duty
LSB) to x0. A rise of 300 mV at 4 mV/us with one sample every 16 cycles sends
a step every 20 cycles, most samples fold one step at their commit, and the
steps add 188,700 (184.3 duty LSB) to x0 over the rise while the integrator
holds.

Standby and takeover
~~~~~~~~~~~~~~~~~~~~

A controller that does not own the drive keeps its compensator ready for a
takeover. It tracks the owner (``track`` high) while ``standby`` is high,
``xs_all_mirror.set_valid`` is high, the mirrored sequencer state is
REGULATE and the mirrored loop mode is not SKIP. Then neither ``standby``
nor the sequencer's hold holds the loop, and the states move from the
controller's own samples against the adopted reference, in step with the
owner's. The fast branches x1 and x2 settle within microseconds, so a
snapshot of them up to 142 us old would be wrong at a takeover, while the
tracked ones are current. Without ``track``, ``xs_all_ctrl.standby`` is one
of the hold sources, so the states never move from a sample, although the
filtered samples still reach the other units.

An ``xs_all_ctrl.adopt`` pulse in cycle t while ``standby`` is high loads
the states at the end of cycle t + 1:

* x0 takes the mirrored x0 brought up to date by the marks described below.
* x1 and x2 take the values of ``xs_all_mirror.vloop`` when ``track`` is low
  in cycle t, and keep their own values when it is high.

The adoption drops the sample in flight in cycle t, and a sample that
starts in cycle t + 1 reads the loaded states, so a load never meets a
commit. A load has priority over a commit and a preload request in cycle t
takes priority over the load. An adoption while ``standby`` is low loads
nothing. The mirrored bank is not loaded, because the bank is part of the
configuration, whose CRC the redundancy unit compares. When ``standby``
falls at the takeover, the first admitted sample computes its duty from the
loaded states exactly as after a commit.

A tracking standby keeps its own fast branches because they are current,
while the snapshot's are a set time old. In a run of
``top_xs_handover_load_step`` with the image's x1 and x2 loaded, an adoption
after the load step brought in the branches of a snapshot taken before it,
and the standby's duty word rose from 513 to 580 and came back to within
2 LSB of the owner's about 3 us later.

The snapshot in an adopted image was taken at least one set time (71 us)
before the adoption, and after a load step or a reference move the owner's
integrator may have moved by tens of duty LSB in that time. A tracking
standby has integrated the same ADC codes over the same time, so the load
adds its own movement of x0 since the snapshot to the mirrored x0. The owner
takes the snapshot right after its previous frame has left, so the loop
marks its own x0 at every frame from the owner and keeps the mark of the
frame that came before part 0 of the set:

* An ``xs_all_ctrl.peer_frame`` pulse in cycle t while ``standby`` is high
  sets the frame mark Q to x0 as the register holds it in cycle t + 1, at
  the end of that cycle, and marks Q valid. With ``set_start`` high in the
  same cycle, the set mark K first takes the old Q and its valid flag.
* A preload clears both valid flags at the edge at which it is applied,
  and both are clear while ``standby`` is low. A mirror load clears the
  valid flag of K and sets Q to the loaded x0, so the mark of the frame
  that completed the set stays usable for the next set. A preload or a
  load at the same edge as a mark takes precedence.
* The load then sets x0 = sat24(m + x0 - K) when K is valid, where m is the
  mirrored x0 and x0 the register in cycle t + 1 of the adoption, and x0 = m
  when it is not. A clip of this sum is not counted in ``sat_count``.

The frame before part 0 ends within about 20 cycles of the snapshot, so the
loaded x0 misses at most one sample of the owner's integration. When that
frame was lost, K comes from an earlier frame or is not valid, and the load
misses the owner's integration since then, as a load without marks does.
The price is that x0 also carries the standby's own code difference since
the mark, one set time more than without it. With ADCs whose offsets differ
by one LSB that is about 0.0424 duty LSB per sample, or 14 duty LSB per set
time, at bank 0.

The tracked loop follows the owner's linear loop only. The owner's
transient path holds its loop during an all-on or a blank and preloads x0 on
the way out, and a standby follows neither, because its own transient path
is not armed outside REGULATE. The marks do not see the handback, so the
difference stays until the standby adopts a set taken after it. The owner
therefore disarms its transient path while it hands the drive over
(transient path part, Detection), and the two loop words agree at the
release instant as in steady regulation.

``vloop_xs_state`` carries the three states as the registers hold them, so
between commits they are the states after the last committed sample. The
redundancy unit samples them in a cycle in which ``vloop_cfg_idle`` is high.

Idle and bank switching
~~~~~~~~~~~~~~~~~~~~~~~

``vloop_cfg_idle`` is high in a cycle in which the schedule is idle, no AVP
request is running and no preload is being applied. A configuration commit
copies in such a cycle. Because the coefficient reads of a sample start in
its cycle 1, a commit in cycle 0 of a sample already applies to that sample,
and every sample reads all seven words from one bank. A bank switch
therefore takes effect between two samples. The states keep their values
across the switch, and since every bank uses the same state unit they keep
their meaning too.

Clock gating
~~~~~~~~~~~~

The compensator datapath (coefficient and product registers, states, state
sum, AVP product and ``avp_corr``, e[n]) runs on a gated clock. The gate
enable is a register, ``vloop_gate_en``, that is high in cycle k when

* a sample is in cycles 2 to 11 of the schedule in cycle k, or
* an AVP request is in its product or update cycle in cycle k, or
* a preload, a mirror load, a mark or a feed-forward step is being applied
  in cycle k, or the state sum of a preload is recomputed in cycle k.

A sample or AVP request never runs while ``pm_vloop_hold`` is high, so
the enable is low then. A preload and a feed-forward step still raise it. With the nominal sample
rate the enable is high in 10 of 16 cycles plus at most 2 cycles per
switching period, and in pulse skipping it is low except around preloads.

Status
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``duty``
     - Last duty emitted on ``vloop_dpwm_duty_s6``, reset 0
   * - ``clamp_hi``, ``clamp_lo``
     - Clamp flags of that duty
   * - ``busy``
     - Inverse of ``vloop_cfg_idle``
   * - ``bank_active``
     - ``cfg_vloop_cfg.bank_sel``
   * - ``sat_count``
     - Number of committed samples in which at least one ``sat24`` or
       ``sat18`` of the computation above clipped its input (the state sum
       xs and the feed-forward fold included), 16 bits, holding at 65535,
       reset 0

Open-loop vectors and the 1-LSB target
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compensator is compared with the double-precision filter on open-loop
vectors. A vector starts with a preload of 768 (``duty_min`` = 0,
``duty_max`` = 1536, AVP off, no hold), followed by one sample per 16 cycles
with the vector's errors. The reference output is 768 plus the output of
lfilter with the designed double-precision coefficients, from zero initial
conditions. Every vector is drawn so that its reference stays inside
[16, 1520], so a correct compensator never clamps on it.

Each bank has 100,000 samples in three groups: 250 vectors of 200 samples
(white noise of a random amplitude up to 39 LSB, or random levels up to
30 LSB held for 1 to 59 samples), 23 vectors of 2,000 samples (the same with
amplitudes up to 15 and levels up to 8) and four vectors of 1,000 samples
with a constant error of +1, -1, +3 and -3 LSB. The target is met when
``|duty - reference| <= 1`` duty LSB for at least 99.9 % of the samples of a bank
and <= 2 for every sample.
