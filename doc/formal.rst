Formal proofs
=============

We prove with SymbiYosys the properties that a simulation reaches only by
luck: two controllers owning the drive at once, an upset that gets past the
voter, an event that vanishes from the fault path, a pulse one count short,
and a bus transfer that never completes. Each proof is a small harness
module in ``dv/formal`` that instantiates one unit with free inputs, states
what the environment guarantees with ``assume`` and checks the property with
immediate ``assert`` statements, next to a ``.sby`` file with its tasks. The
harnesses read the RTL with the slang front end of Yosys. They see the units
through their ports and through the internal signals that the specification
names (the copies of a voted register and the log write port of protection).

``make formal`` runs every task of every ``.sby`` file through
``scripts/formal.py``. A task that fails, ends undecided, times out or cannot
run because a tool is missing fails the target. The one exception is a task
listed with its reason in ``dv/formal/known_failures.txt``, which is run and
reported but does not fail the target. A full proof uses the PDR engine of
ABC, which finds an inductive invariant by itself. Where PDR did not
converge in the time it was given, the task is a bounded model check, and
its depth is given below. A ``cover`` task runs next to every proof and must reach
each cover statement, so that no property holds only because its trigger
never occurs.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 17 43 14 26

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
   * - ``protect``
     - A followed event is logged at most once, never before it was raised,
       with its contents unchanged, and never after its loss was counted.
       Until it is logged or counted, the drain idles in no cycle except
       after a hold. Every entry carries the time of its drain cycle, in
       order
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
       late sample (see below)

The results above are those of ``make formal`` on this revision. Its 13
tasks ran in parallel in 11 minutes on 8 cores that other jobs kept loaded
(a load average of 60 to 78), and the two bounded checks took most of it.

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

Protection runs in the small build (4 channels, a 16-entry log) with the
RAM of the log replaced by its port list, so its read data is free and a
double error can be found on any read. The followed event comes from one
outside source (a balance channel, the phase manager, configuration, scrub
or the cross-strap unit), picked freely, and it is the only event with the
code OWNER. Since protection raises no event with that code itself, the log
entry with that code is the followed event. The timestamp counts cycles so
that order is strict, and ``CMD.clear_counters`` stays low so that the lost
count shows a loss two cycles after it. The 24 cycles cover a burst from
every source (19 in the small build) behind the followed event. PDR was
stopped after seven minutes without a result, and k-induction to depth 24
failed its induction step, which needs invariants on the event slots that
the harness cannot see.

The APB front end and the log port are proved with a bus that follows APB4
and a host read that holds its request until the answer. Their other inputs
are free. The log's proof relies on the drain keeping to the hold, which
the ``protect`` proof checks from the other side.

The ownership proof wires two copies of ``tk_redund_own`` (ID 0 and ID 1)
through the wired-OR of their claims and a ``tk_sync_voted`` each, on one
clock, as the Murphi model of the protocol does. The link is a one-frame
buffer per direction, which takes the sender's role and any pending offer or
accept when the frame starts and delivers it any number of cycles later or
loses it. Resets, microsecond ticks (at least two cycles apart), the
handover request and every other input of the state machines are free, and
the timing fields are small (holdoff 1, heartbeat timeout 2 and offer
time-out 2 ticks). The link layer, the mirror and the scheduler are cut,
together with the frame contents other than type, role and set number, a
clock difference between the twins, and a pad that fails. PDR ran for 15
minutes on this harness and did not converge, so it is checked to 40
cycles, which covers a claim race from reset to the confirm step of the
winner.

The late synchronizer sample
----------------------------

The ``meta`` task of ``redund_own`` lets either synchronizer see an edge of
the line one cycle late, which is what a first flop that resolves to the
old level does. With the earlier 9-cycle pulse of ID 0 it found two owners
at step 23. ID 0 started its pulse, the sample of ID 1 that would show it
resolved late, ID 1 started its own claim four edges after ID 0 instead of
three, and its window then read the line after ID 0's pulse had ended. Both
controllers won and enabled ``drive_oe``. The redundancy part now gives ID 0
a 10-cycle pulse, and with it the task passes to its depth of 40 cycles.
The Murphi model of the claim covers the same case on two clocks whose edge
order may change.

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
   * - ``protect``
     - ``tk_protect_checker``: ``a_pending_kept``, ``a_raise_queued``,
       ``a_lost_counted``, ``a_grant_clears``, ``a_grant_logged``,
       ``a_log_from_grant``, ``a_log_time``, ``a_log_order``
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
