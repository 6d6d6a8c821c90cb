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
is run and reported but does not fail the target. A listed reason that
starts with "undecided" excuses only a time-out or an unknown result, so a
counterexample from that task still fails the target. ``make formal-long``
runs the tasks of ``dv/formal/long`` in the same way, with their own list.
A full proof uses the PDR engine of ABC, which finds an inductive invariant
by itself, or k-induction when the property relates each register to its
value one cycle earlier.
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
     - Bounded, 40 cycles, and 64 cycles with the shared line's delay
     - No counterexample, with synchronizer samples on time, with one
       late sample, and with a delay of the line of up to 8 cycles. The
       planned handover is not reached (see below)
   * - ``long/redund_own_handover``
     - The same properties through a planned handover, with the
       acknowledgement and armed ages free and frames delivered within 4
       cycles
     - Bounded, 170 cycles (``make formal-long``), and PDR
     - Undecided. No counterexample in cycles 0 to 120 when the 40-minute
       limit stopped the bounded check, PDR stopped after 21 minutes. One
       late sample checked to 100 cycles (see Drive ownership)

Run times
---------

The figures below come from ``make formal`` on this revision, with its
tasks run in parallel on 8 cores (wall time of each task, so a loaded
machine makes them longer). A cover task's depth is its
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
     - under 1
   * - ``tmr_reg_cover``
     - Reached
     - 20
     - under 1
   * - ``dpwm_channel_prove``
     - Proved
     - Full
     - 4
   * - ``dpwm_channel_cover``
     - Reached
     - 20
     - 1
   * - ``drive_gate_prove``
     - Proved
     - Full
     - 2
   * - ``drive_gate_fault``
     - Proved
     - Full
     - 2
   * - ``drive_gate_cover``
     - Reached
     - 12
     - 2
   * - ``vloop_comp_prove``
     - Proved
     - Full
     - 52
   * - ``vloop_comp_cover``
     - Reached
     - 12
     - 2
   * - ``protect_bmc``
     - No counterexample
     - 24
     - 13
   * - ``protect_cover``
     - Reached
     - 24
     - 2
   * - ``protect_log_prove``
     - Proved
     - Full
     - under 1
   * - ``protect_log_cover``
     - Reached
     - 20
     - under 1
   * - ``cfg_apb_prove``
     - Proved
     - Full
     - under 1
   * - ``cfg_apb_cover``
     - Reached
     - 20
     - under 1
   * - ``redund_own_bmc``
     - No counterexample
     - 40
     - 5
   * - ``redund_own_meta``
     - No counterexample
     - 40
     - 5
   * - ``redund_own_delay``
     - No counterexample
     - 64
     - 76
   * - ``redund_own_cover``
     - Reached
     - 38
     - 81

The times of the other tasks come from a run of ``make formal``, in which
all its tasks took 2 minutes 16 seconds of wall time, and 8 minutes 18
seconds on a machine loaded by other jobs. The four ``redund_own`` rows come
from single runs of each task with SymbiYosys on a machine loaded by other
jobs. The compensator's proof spends most of its time on the two
multipliers.

The long set's tasks were run one by one with SymbiYosys, at most two at a
time, on the same loaded machine (a load average of 60 to 80 on 8 cores).

.. list-table::
   :header-rows: 1
   :widths: 34 30 12 24

   * - Task
     - Result
     - Depth
     - Time (s)
   * - ``redund_own_handover_bmc``
     - Undecided, no counterexample to cycle 120
     - 170
     - 2,400 (limit)
   * - ``redund_own_handover_prove``
     - Undecided, stopped at frame 95
     - Full
     - 1,256 (stopped)
   * - ``redund_own_handover_meta``
     - No counterexample
     - 100
     - 458
   * - ``redund_own_handover_cover``
     - Reached
     - 40
     - 1,169
   * - ``redund_own_handover_cover_drop``
     - Reached
     - 72
     - 747
   * - ``redund_own_handover_bmc_any_delay``
     - Fails (known), two owners in step 72
     - 100
     - 141

Sizes and what is cut
---------------------

The voted register is proved at 3 bits. The script inverts the output of
each copy flop, one bit at a time, under a free select input, which is what
an upset between two clock edges does to every reader of the copy.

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
handover request and every other input of the state machines are free. The
link layer, the mirror and the scheduler are cut, together with the frame
contents other than type, role, set number and stop span, a clock
difference between the twins, and a pad that fails. The other payload bytes
of a frame are free, so the period and the ``release_periods`` byte of the
OFFER take any value, while the OFFER's stop span is the one its sender
computed at the acknowledgement.

The timing fields are held to these values and ranges:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Field
     - Harness
     - Why
   * - ``period``
     - 96 to 255, free in every cycle (``a_period_min``)
     - The unit passes a lower register value on as 96
   * - ``dead_time``, ``min_on``, ``min_off``, ``duty_min``, ``duty_max``
     - Any value of the field, free in every cycle
     - A commit can fall into any step of a handover
   * - ``holdoff_us``, ``hb_timeout_us``, ``offer_timeout_us``
     - 1, 2 and 2 ticks
     - Below the chip's smallest safe heartbeat timeout of 19 us, to keep
       the traces short. Frames may be lost anyway, and ticks come at least
       two cycles apart, so the heartbeat timeout can run out at any time
       from four cycles after the last heartbeat
   * - ``release_periods``
     - 8
     - Passes the handover rule from a period of 130 counts
   * - Stop span, drop limit L
     - 16 to 253, L = 20 to 257
     - Follow from the period and dead time. The smallest span has a period
       of 96, dead time 15 and ``min_off`` 63

The handover rule is checked at the request, so a trace can request at a
period of 130 and commit a period of 96 before the acknowledgement, which
gives the smallest drop limit of 20.

Inside this harness each voted register of the ownership machine (the state
``u_ctrl``, ``u_claim``, ``u_oe`` and ``u_takeover``) is a single flop per
bit (``tk_tmr_reg_single.sv``, a module of the same name), which keeps its
state a third of the size. This is sound because the harness injects no
upsets, so the three copies of a voted register always agree and the
voter's output equals any one of them, and the ``tmr_reg`` proof shows in
full that one upset in a copy never changes the voter's output. The line
synchronizers keep their three copies, because the late sample is modelled
at their input.

In ``make formal`` the ``bmc`` and ``meta`` tasks check the pair to 40
cycles from reset and the ``delay`` task to 64 (see The late synchronizer
sample). The cover task runs to 38 cycles and reaches every state of the
ownership machine from LISTEN to WAIT_ACK except ARMED.
It does not reach the OFFER, the armed standby, HANDING_OVER, the stop or
the drop, because the owner waits at least 656 cycles for the
acknowledgement.

Planned handover
^^^^^^^^^^^^^^^^

The planned handover is checked by ``dv/formal/long/redund_own_handover.sby``
(``make formal-long``) on the same harness, with the acknowledgement age and
the armed age of the ownership state made free in every cycle (bits 134 to
153 of the 216-bit state, named by ``TK_FREE_W``, ``TK_FREE_LSB`` and
``TK_FREE_BITS``). Those two timers only enable a transition, so freeing
them adds behaviour and keeps every trace of the real timers. Frames are
delivered within 4 cycles of their start (``FLIGHT_MAX``). The cover task
reaches both ages at values that its 40 cycles cannot count to
(``c_ack_free``, ``c_armed_free``), so a layout of the state that the free
bits no longer follow fails that task.

The table counts the shortest planned handover of the harness, with its drop
and the old owner's reclaim. Cycle 0 is the reset cycle. ID 1 wins the first
claim, because its pulse is the shorter one, and hands over to ID 0. The
cycles follow from the rules of the redundancy part, with the old owner's
release instant in cycle 43 and L = 20.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Step
     - Rule
     - Cycle
   * - Listen
     - ``hb_timeout_us`` + ``holdoff_us``, 3 ticks, from cycle 1
     - Pulse from 7
   * - Claim of ID 1
     - Pulse 4, drain 11, window 2, confirm until the line reads asserted
     - OWNER in 26
   * - Request
     - CHECK for a cycle, then a fresh set from part 0 to its end
     - WAIT_ACK in 34
   * - Acknowledgement
     - STATUS frame of the standby naming the set
     - OFFER in 35
   * - OFFER
     - Starts at a period start, and the owner is HANDING_OVER
     - 36
   * - Armed standby
     - OFFER delivered, ACCEPT and an ARMED STATUS back
     - ARMED in 37
   * - Release instant
     - 8 period starts after the OFFER's
     - STOP in 44
   * - Drop
     - 18 cycles of settling, then no channel high
     - Pads released in 63
   * - Stop limit
     - Step L - 1 of the stop, where a channel still high cancels
     - 63
   * - Armed claim
     - Two released samples, then confirm, a drive gap of 7 cycles
     - OWNER in 70
   * - Disarm
     - L + 21 after the release instant, when the standby has not claimed
     - 84
   * - Reclaim
     - Decision in cycle W - 1 after the drop, W = L + 77 = 97, then the
       pulse of ID 1 (``drive_oe`` in W + 20)
     - Pulse from 160, OWNER in 180

The drop limit at the harness's fields lies between 20 and 257 cycles. A
handover with a larger L reaches its stop limit and its disarm L - 20 cycles
later, and its reclaim up to 2 (L - 20) cycles later, when the drop comes
at the limit. A depth of 170 holds the handover up to the reclaim's pulse
at the smallest L, but not the reclaim's confirm in cycle 180.

The ``bmc`` task checks the pair for 170 cycles from reset with ABC's
``bmc3``, the depth that holds the shortest handover with its reclaim and
the old owner's new ``drive_oe``. The task stops itself after 40 minutes. In
its run on this revision it found no counterexample in cycles 0 to 120 and
was stopped there by that limit, with the machine's 8 cores loaded by other
jobs (a load average of 70 to 80), so it is undecided and listed in the long
set's ``known_failures.txt``. Cycles 0 to 120 hold the handover up to the
armed claim, the standby's disarm and the reclaim wait up to its cycle 65,
but not the reclaim decision in its cycle 96.

The ``prove`` task runs ABC's PDR on the same harness, also with a 40-minute
limit. Its run on this revision was stopped after 21 minutes, to free a core
for the cover tasks, with no invariant found and its deepest frame at 95, so
it is undecided and listed as well. A full proof by k-induction would need
the invariants of the claim race and the handover written as assertions of
the harness (the step of each claimer against the synchronizer contents and
the other twin's state, and the armed standby against the old owner's stop
and reclaim), which are not written. So on this revision the ownership
property has neither a full proof nor a bounded check that holds a complete
handover with its reclaim.

The ``meta`` task lets either synchronizer take an edge of the line a cycle
late (see below) and finds no counterexample in 100 cycles from reset,
which hold the handover up to the armed claim, the disarm and the reclaim
wait up to its cycle 44.

The cover tasks reach every state of the ownership machine and the steps of
the handover, at the cycles below (the first cycle in which some trace
reaches the state, with cycle 0 the reset cycle). Both use the BMC of
``btormc``. The ``cover_drop`` task looks from cycle 50 on only
(``skip``), which saves the solver calls of the cycles before any drop can
come. Its disarm comes before cycle 68 of the table above, because the
harness leaves the standby's count of the release instant free (the OFFER's
``release_periods`` byte and the alignment inputs).

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Cover
     - State or step
     - Task
     - Cycle
   * - ``c_ack_free``, ``c_armed_free``
     - Both free ages at values a trace this short cannot count to
     - ``cover``
     - 0
   * - ``c_listen``
     - LISTEN, both out of reset
     - ``cover``
     - 1
   * - ``c_pulse``
     - PULSE
     - ``cover``
     - 7
   * - ``c_drain``
     - DRAIN
     - ``cover``
     - 11
   * - ``c_window``
     - WINDOW
     - ``cover``
     - 14
   * - ``c_standby``
     - STANDBY
     - ``cover``
     - 15
   * - ``c_confirm``
     - CONFIRM
     - ``cover``
     - 16
   * - ``c_owner_state``
     - OWNER
     - ``cover``
     - 18
   * - ``c_check``
     - CHECK
     - ``cover``
     - 19
   * - ``c_send_set``
     - SEND_SET
     - ``cover``
     - 23
   * - ``c_wait_ack``
     - WAIT_ACK
     - ``cover``
     - 26
   * - ``c_offer``
     - OFFER
     - ``cover``
     - 27
   * - ``c_handing``
     - HANDING_OVER
     - ``cover``
     - 28
   * - ``c_armed``
     - ARMED
     - ``cover``
     - 29
   * - ``c_stop``
     - STOP
     - ``cover``
     - 36
   * - ``c_armed_claim``
     - OWNER by an armed claim (the owner reset in its handover)
     - ``cover``
     - 36
   * - ``c_dropped``
     - STANDBY after a planned drop
     - ``cover_drop``
     - 55
   * - ``c_stop_limit``
     - Step L - 1 of the stop
     - ``cover_drop``
     - 55
   * - ``c_disarm``
     - The armed standby's disarm step
     - ``cover_drop``
     - 63

The frame bound matters. With frames held in the link without bound, the
``bmc_any_delay`` task finds two owners in step 72. ID 1 owns from cycle 18
and stays in its OFFER step for three cycles, and because the scheduler is
cut, two OFFER frames leave in that time. The first arms ID 0 in cycle 29,
the second stays in the link. ID 0 disarms in cycle 40, when its
``set_valid`` falls (a free input here), ID 1 drops in cycle 57 and pulses
again by its heartbeat timeout from cycle 61, and the stale OFFER arms ID 0
in cycle 67, during that arbitration. ID 0 claims without a pulse while the
window of ID 1 reads the line released, and both own in cycle 72. On the
chip the scheduler sends the OFFER as exactly one frame, a frame lasts at
most 13.2 us, the handover rule puts the release instant after the OFFER's
arrival, and the heartbeat timeout is at least 15 us, so no OFFER can arrive
that late. The harness's small timing fields and free scheduler do not
carry those relations, so the task is a listed known failure of the long
set, and a check with the chip's timing remains open.

The late synchronizer sample
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``meta`` task of ``redund_own`` lets either synchronizer see an edge of
the line one cycle late, which is what a first flop that resolves to the
old level does. ID 1 can then start its own claim one edge later than it
could otherwise, and its window must still read the pulse of ID 0, which is
the second rule of the claim in the redundancy part.

The ``delay`` task adds the shared line (``LINE_DELAY`` = 8). Each twin's pad
reads the other's claim after a lag of its own, and a release of the line a
rise later still, its own release included. The four are chosen freely at
the start, with a lag plus the rise at one pad of at most 8 cycles, and
stay fixed for the trace. Late samples are allowed as in ``meta``. The task
runs to 64 cycles, which holds a race in which ID 1 leaves LISTEN first and
ID 0 starts 12 cycles later, up to ID 0's window and confirm. The ``bmc``
and ``meta`` tasks stop at 40 cycles, before ID 0's window in that race, so
the ``delay`` task, whose lags may be 0, is the one that covers a whole race.
With a pulse of 10 and a drain of 3 it finds two owners in step 24. A
release that reaches a pad before the assertion would is not modelled,
because the board must not do that (redundancy part, Rules). The Murphi model
of the claim covers the same cases on two clocks whose edge order may
change.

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
   * - ``redund_own_handover_bmc`` (long set)
     - Undecided. Stopped by its 40-minute limit with no counterexample in
       cycles 0 to 120 of the 170 (see Planned handover)
   * - ``redund_own_handover_prove`` (long set)
     - Undecided. PDR found no invariant of the pair (see Planned handover)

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
