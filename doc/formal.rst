Formal proofs
=============

We prove with SymbiYosys the properties that a simulation reaches only by
luck: two controllers owning the drive at once, a retired or unready phase
that still switches, a compensator sum that wraps, an upset that gets past
the voter, an event that vanishes from the fault path, a pulse one count
short, and a bus transfer that never completes. Each proof is a small
harness module in ``dv/formal`` that instantiates one or a few units with
free inputs, states what the environment guarantees with ``assume`` and
checks the property with immediate ``assert`` statements, next to a
``.sby`` file with its tasks. The harnesses read the RTL with the slang
front end of Yosys. They see the units through their ports and through the
internal signals that the specification names (the copies of a voted
register, the log write port of protection, the state of the ownership
machine and the registers of the compensator).

``make formal`` runs every task of every ``.sby`` file in ``dv/formal``
through ``scripts/formal.py``. A task that fails, ends undecided, times out
or cannot run because a tool is missing fails the target. The one exception
is a task listed with its reason in ``dv/formal/known_failures.txt``, which
is run and reported but does not fail the target. A full proof uses the PDR
engine of ABC, which finds an inductive invariant by itself, or k-induction
when the property relates each register to its value one cycle earlier.
Where neither converged, the task is a bounded model check from reset, and
its depth is given below. A ``cover`` task runs next to every proof and must
reach each cover statement, so that no property holds only because its
trigger never occurs.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 16 46 18 20

   * - Proof
     - Properties
     - Method
     - Result
   * - ``tmr_reg``
     - One flipped bit of any copy, in any cycle, never changes the voted
       word and raises ``err`` in exactly that cycle, so the copy is
       repaired at the next edge
     - Full (PDR)
     - Proved
   * - ``dpwm_channel``
     - Pins tri-stated while the drive gate is closed, no high-side pulse
       shorter than ``min_on`` unless cut, no gap shorter than ``min_off``,
       the dead time on both sides of every pulse
     - Full (PDR)
     - Proved
   * - ``drive_gate``
     - A stage pin is high (``stage_pwm`` or ``stage_pwm_en``) only while
       the gate's inputs allow it: role JOINING, ACTIVE or SHED, bias
       enabled in this cycle and the one before, ready, and the drive owned.
       The phase manager's output role is its voted role, and its bias
       enable is high exactly in the powered roles
     - Full (PDR)
     - Proved
   * - ``drive_gate`` (``fault`` task)
     - A phase fault seen by the phase manager leaves the channel's pins
       low in the next cycle
     - Full (PDR)
     - Proved
   * - ``vloop_comp``
     - Every product, accumulator, state sum, operand, feed-forward sum,
       mark and the duty output equal the same expression evaluated in 64
       bits and saturated, and the saturation flags of the sample path and
       the clamp equal the wide comparisons
     - Full (k-induction, depth 1)
     - Proved
   * - ``protect``
     - A followed event is logged at most once, never before it was raised,
       with its contents unchanged, and never after its loss was counted.
       Until it is logged or counted, the drain idles in no cycle except
       after a hold. Every entry carries the time of its drain cycle, in
       order. The followed code sits in no other slot, and in its own slot
       only until it is written
     - Bounded, 24 cycles
     - No counterexample
   * - ``protect_log``
     - A host read is answered two cycles after its request, or three when
       a log write took its first cycle, and the drain is held exactly for
       that write
     - Full (PDR)
     - Proved
   * - ``cfg_apb``
     - A transfer completes by the third cycle after its setup unless a
       commit was pending in the cycle before or a log read has no answer
       yet. ``pready`` only in an access phase
     - Full (PDR)
     - Proved
   * - ``redund_own``
     - Never two controllers in OWNER or HANDING_OVER, never both with
       ``drive_oe`` high. Each controller's takeover strobe comes exactly
       one cycle before every rise of its ``drive_oe``
     - Bounded, 40 cycles
     - No counterexample, with synchronizer samples on time and with one
       late sample. The planned handover is not reached (see below)
   * - ``long/redund_own_handover``
     - The same properties through a planned handover, with the
       acknowledgement and armed ages free and frames delivered within 4
       cycles
     - Bounded, 100 cycles (``make formal-long``)
     - No counterexample (``bmc`` in 650 s, ``meta`` in 452 s) on the RTL
       before the drop limit was taken from the stop span. Not run on this
       revision, whose ownership state has another layout than the free
       bits of the long set name

Run times
---------

The figures below come from ``make formal`` on this revision, with its
tasks run in parallel on 8 cores that other jobs shared (wall time of each
task, so a loaded machine makes them longer). A cover task's depth is its
limit, and it stops once every cover statement is reached.

.. list-table::
   :header-rows: 1
   :widths: 30 30 15 25

   * - Task
     - Result
     - Depth
     - Time (s)
   * - ``tmr_reg_prove``
     - Proved
     - Full
     - 1
   * - ``tmr_reg_cover``
     - Reached
     - 20
     - 1
   * - ``dpwm_channel_prove``
     - Proved
     - Full
     - 23
   * - ``dpwm_channel_cover``
     - Reached
     - 20
     - 3
   * - ``drive_gate_prove``
     - Proved
     - Full
     - 15
   * - ``drive_gate_fault``
     - Proved
     - Full
     - 9 (run with the other ``drive_gate`` tasks alone, not in
       ``make formal``)
   * - ``drive_gate_cover``
     - Reached
     - 12
     - 9
   * - ``vloop_comp_prove``
     - Proved
     - Full
     - 113
   * - ``vloop_comp_cover``
     - Reached
     - 12
     - 5
   * - ``protect_bmc``
     - No counterexample
     - 24
     - 56
   * - ``protect_cover``
     - Reached
     - 24
     - 10
   * - ``protect_log_prove``
     - Proved
     - Full
     - 4
   * - ``protect_log_cover``
     - Reached
     - 20
     - 5
   * - ``cfg_apb_prove``
     - Proved
     - Full
     - 3
   * - ``cfg_apb_cover``
     - Reached
     - 20
     - 3
   * - ``redund_own_bmc``
     - No counterexample
     - 40
     - 30
   * - ``redund_own_meta``
     - No counterexample
     - 40
     - 37
   * - ``redund_own_cover``
     - Reached
     - 30
     - 103

The 18 tasks took 2 minutes 16 seconds of wall time in all. On a machine
loaded by other jobs the same run took 8 minutes 18 seconds. The
compensator's proof spends most of its time on the two multipliers.

Sizes and what is cut
---------------------

The voted register is proved at 3 bits. The script inverts the output of
each copy flop, one bit at a time, under a free select input, which is what
an upset between two clock edges does to every reader of the copy. Because
that proof covers the voter in full, the ownership harness replaces every
voted register with a single flop (``tk_tmr_reg_single.sv``, a module of the
same name), which keeps its state a third of the size.

The DPWM channel has every input free in every cycle, the master count and
the duty word included, because the guard must hold its bounds whatever its
request does. The dead time, ``min_on`` and ``min_off`` are free but held
from reset and at most 7 counts, and the run counters of the harness
saturate at 127.

Drive gate
~~~~~~~~~~

The ``drive_gate`` harness wires the phase manager of the small build (4
channels) to one ``tk_dpwm_gate`` per channel, as the channel does. Every
input of the phase manager is free in every cycle: phase faults from
balance and protection, ready, host commands and the retire mask, the
configuration, the sequencer and the cross-strap image and takeover. The
drive permission and each channel's guard level are free as well, so the
proof holds whatever the modulator and the guard request. The voted
registers are the real ones.

The pins are flops loaded from the next values of the gate's inputs, so
the harness holds ready and the drive permission in flops that stand for
their source registers and feeds their next values, with the phase
manager's next roles and bias, to the gate as the channel does. The
property is written over the gate's inputs of the pin's own cycle
(``PIN_DELAY`` 0): the pin is high only while the role, the bias and its
history, ready and the drive permission allow it.

The ``fault`` task covers the takeover cycle as well. There the phase
manager loads the mirrored roles, and a channel that faults in that very
cycle must still come out RETIRED rather than with the image's role, which
is what the proof shows.

Compensator
~~~~~~~~~~~

The ``vloop_comp`` harness instantiates ``tk_vloop_comp`` and
``tk_vloop_clamp`` with every input free in every cycle: the schedule step
and selects, the coefficient words of the read port (so the shifts and
gains take any value), the error sample, the AVP gain and total current,
the feed-forward, preload and mirror load, and the duty limits (including
a minimum above the maximum). For each register the harness computes the
expression of the RTL in 64 bits from the register values and inputs of
the cycle, rounds half up where the RTL rounds, saturates where the RTL
saturates and stores the result. The register must equal it one cycle
later. Since a 64-bit sum of these operands cannot wrap, any wrap in the
24-bit datapath or a saturation to the wrong rail differs from the
reference. The check of each register needs no history, so k-induction at
depth 1 is a full proof, with the multipliers compared against the wide
products by the SMT solver (Bitwuzla).

Protection
~~~~~~~~~~

Protection runs in the small build (4 channels, a 16-entry log) with the
RAM of the log replaced by its port list, so its read data is free and a
double error can be found on any read. The followed event comes from one
outside source (a balance channel, the phase manager, configuration, scrub
or the cross-strap unit), picked freely, and it is the only event with the
code OWNER. Since protection raises no event with that code itself, the log
entry with that code is the followed event. The timestamp counts cycles so
that order is strict, and ``CMD.clear_counters`` stays low so that the lost
count shows a loss two cycles after it. The 24 cycles cover a burst from
every source (19 in the small build) behind the followed event.

The slot invariants (which slot may hold the followed code, and that its
contents stay those of the event) are assertions of the harness. PDR on the
harness with them did not converge in 20 minutes, so the task stays a
bounded check. Note that a full proof of ``a_in_order`` would also need a
timestamp that cannot wrap, because the harness's cycle counter wraps after
2^32 cycles.

The APB front end and the log port are proved with a bus that follows APB4
and a host read that holds its request until the answer. Their other inputs
are free. The log's proof relies on the drain keeping to the hold, which
the ``protect`` proof checks from the other side.

Drive ownership
~~~~~~~~~~~~~~~

The ownership proof wires two copies of ``tk_redund_own`` (ID 0 and ID 1)
through the wired-OR of their claims and a ``tk_sync_voted`` each, on one
clock, as the Murphi model of the protocol does. The link is a one-frame
buffer per direction, which takes the sender's role and any pending offer or
accept when the frame starts and delivers it any number of cycles later or
loses it. A frame is delivered at its end, so a reset of its sender before
then cuts it and it is lost, as a short frame fails its check at the
receiver. Resets, microsecond ticks (at least two cycles apart), the
handover request and every other input of the state machines are free, and
the timing fields are small (holdoff 1, heartbeat timeout 2 and offer
time-out 2 ticks, ``release_periods`` 8, the smallest value that passes the
handover rule with an 8-bit period). The link layer, the mirror and the
scheduler are cut, together with the frame contents other than type, role
and set number, a clock difference between the twins, and a pad that
fails. The other payload bytes of a frame are free, so the period and the
``release_periods`` byte of the OFFER take any value, while the OFFER's stop
span is the one its sender computed. Each twin's dead time, minimum times
and duty clamp are free in every cycle, so a commit of them can fall into
any step of a handover.

In ``make formal`` the pair is checked to 40 cycles from reset. That covers
a claim race from reset to the confirm step of the winner and the owner's
handover steps up to the acknowledgement wait, and the cover task reaches
every state of the ownership machine from LISTEN to WAIT_ACK except ARMED.
It does not reach the OFFER, the armed standby, HANDING_OVER, the stop or
the drop, because the owner waits at least 656 cycles for the
acknowledgement.

The planned handover is checked by ``dv/formal/long/redund_own_handover.sby``
(``make formal-long``), on the same harness with the acknowledgement age and
the armed age of the ownership state made free in every cycle. Those two
timers only enable a transition, so freeing them adds behaviour and keeps
every trace of the real timers. Its ``bmc`` and ``meta`` tasks run 100
cycles from reset with ABC, with frames delivered within 4 cycles of their
start (``FLIGHT_MAX``). The small timing fields make the handover short. Bounded
checks of the negated states with the same settings (on a copy of the
harness, not kept as tasks) found the owner in HANDING_OVER
in cycle 28, its planned drop in cycle 55 and its stop in step 50, where the
drop limit cancels, in cycle 86. An armed standby that claims when the owner
is reset during the handover owns in cycle 36. So the 100 cycles hold the
OFFER, the armed standby, the stop up to its drop limit and the drop, but
not the old owner's reclaim, which comes 128 cycles after the drop. The
set's ``cover`` task, which must reach the same states with the SMT engine,
had reached only the OFFER when it was stopped after 15 minutes, so it has
no result yet.

The frame bound matters. With frames held in the link without bound, the
``bmc_any_delay`` task finds two owners in step 72. ID 1 owns from cycle 18
and stays in its OFFER step for three cycles, and because the scheduler is
cut, two OFFER frames leave in that time. The first arms ID 0 in cycle 29,
the second stays in the link. ID 0 disarms in cycle 50 (its count of the
release instant is free in the harness), ID 1 drops in cycle 57 and pulses
again by its heartbeat timeout from cycle 61, and the stale OFFER arms ID 0
in cycle 67, during that arbitration. ID 0 claims without a pulse while the
window of ID 1 reads the line released, and both own in cycle 72. On the
chip the scheduler sends the OFFER as exactly one frame, a frame lasts at
most 13.2 us, the handover rule puts the release instant after the OFFER's
arrival, and the heartbeat timeout is at least 15 us, so no OFFER can arrive
that late. The harness's small timing fields and free scheduler do not
carry those relations, so the task is a listed known failure of the long
set, and a check with the chip's timing remains open.

PDR did not converge on the pair in runs of 15 to 40 minutes (with frames
bounded and not, with and without the late sample, and after ABC's signal
correspondence), all of them made while ``release_periods`` was 4 and the
handover could not start. No PDR run was made on the harness as it is. A
full proof would need the invariants of the claim race written as
assertions of the harness (the step of each claimer against the
synchronizer contents and the other twin's state), which are not written.

The harness is built for the planned handover that derives the drop limit
from the configuration. The limit then arrives in a payload byte of the
OFFER, which is free here. When that change lands, the harness needs an
assumption that bounds that byte to the specification's range, and the
positions of the two free timers in ``TK_FREE_LSB`` and ``TK_FREE_BITS``
(and the state width in ``TK_FREE_W``) must follow the new layout of the
ownership state. The commit that cancels a handover arrives as a new input
of the state machine, which the harness leaves free. A changed state width
that is not followed frees nothing, and the long cover task then fails to
reach the handover, so the mistake shows.

The late synchronizer sample
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``meta`` task of ``redund_own`` lets either synchronizer see an edge of
the line one cycle late, which is what a first flop that resolves to the
old level does. With a 9-cycle pulse of ID 0 both controllers win: ID 0
starts its pulse, the sample of ID 1 that would show it resolves late, ID 1
starts its own claim four edges after ID 0 instead of three, and its window
then reads the line after ID 0's pulse has ended. The 10-cycle pulse of ID
0 closes that case, and the task passes to its depth of 40 cycles. The
Murphi model of the claim covers the same case on two clocks whose edge
order may change.

Known failures
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Task
     - Reason
   * - ``redund_own_handover_bmc_any_delay`` (long set)
     - Two owners in step 72 through a second OFFER frame held in the link
       longer than the chip's frame timing allows (see Drive ownership)

Assertions in simulation
------------------------

Every property above is also a concurrent assertion in a bound checker
under ``dv/sva``, which the unit testbenches run in the simulator.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Proof
     - Checker and assertions
   * - ``tmr_reg``
     - ``tk_tmr_reg_checker``: ``a_masked``, ``a_err_set``, ``a_err_clear``,
       ``a_repaired``
   * - ``dpwm_channel``
     - ``tk_dpwm_checker``: ``a_gate``, ``a_pwm_needs_en``, ``a_min_on``,
       ``a_min_off``, ``a_dead_before``, ``a_dead_after``
   * - ``drive_gate``
     - ``tk_dpwm_checker``: ``a_pin_allowed``. ``tk_phase_mgr_checker``:
       ``a_role_voted``, ``a_bias_follows_role``, ``a_fault_quiet``
   * - ``vloop_comp``
     - ``tk_vloop_comp_checker``: ``a_sum_s5_ref``, ``a_x0_next_ref``,
       ``a_x1_next_ref``, ``a_state_sum_ref``, ``a_ff_sum_ref``,
       ``a_commit_ref``, next to the ``*_no_wrap`` assertions of
       ``tk_vloop_checker``
   * - ``protect``
     - ``tk_protect_checker``: ``a_pending_kept``, ``a_raise_queued``,
       ``a_lost_counted``, ``a_grant_clears``, ``a_grant_logged``,
       ``a_log_from_grant``, ``a_log_time``, ``a_log_order``,
       ``a_slot_contents``
   * - ``protect_log``
     - ``tk_protect_log_checker``: ``a_read_bound``, ``a_host_answer``,
       and ``a_read_hold`` of ``tk_protect_checker``
   * - ``cfg_apb``
     - ``tk_cfg_apb_checker``: ``a_ready_bound``, and ``a_ready_in_access``
       of ``tk_apb_checker``
   * - ``redund_own``
     - ``tk_redund_pair_checker``: ``a_one_driver_0``, ``a_one_driver_1``,
       ``a_one_owning_0``, ``a_one_owning_1``, and for the strobe
       ``a_takeover_then_drive`` and ``a_drive_after_takeover`` of
       ``tk_top_checker`` in the top-level testbenches

In simulation the timestamp counts microseconds, so ``a_log_order`` allows
equal times, and the log's own testbench writes through the drain hold on
purpose, so ``a_read_bound`` excuses a request that such a write delayed.
The compensator's checker compares the sums of the simulated samples only,
while the proof covers every operand value.
