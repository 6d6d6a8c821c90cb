Redundancy and drive ownership
------------------------------

The cross-strap unit is not built in this release, and the controller acts as
the sole owner (see Drive ownership above). The ownership protocol below is
fixed already, because it was model-checked before any of its RTL is written.
``make model`` runs the two Murphi models in ``model/`` outside CI.

Rules
~~~~~

A controller drives its stage pins only while it is owner, holds
``drive_claim`` and reads ``drive_line`` asserted. The owner keeps the line
claimed for as long as it owns, through hiccup and latch-off too, and it keeps
sending frames, so a twin that powers up while the owner is in hiccup hears
heartbeats and stays standby.

Every frame carries the sender's role, and any valid frame from an OWNER sender
is a heartbeat. A standby may claim only after it has seen no heartbeat for the
heartbeat timeout and has read the line released for its whole holdoff. A
controller that has just powered up listens for the heartbeat timeout plus its
holdoff before it may claim.

A claim is an arbitration on the line. The claimer asserts the line for a pulse
whose length depends on ``ctrl_id``, releases it, lets its synchronizer drain,
and then samples a window. It wins only if every sample in the window reads
the line released, then reasserts the line and enables ``drive_oe`` once it
reads the line asserted. A claimer that reads the line asserted in its window
backs off and starts its holdoff again.

The pulse of ID 0 must be longer than the pulse of ID 1 by at least the
synchronizer depth plus the window length plus one cycle. The cycle-level model
fails with the difference one cycle shorter: ID 0 starts its claim and ID 1
starts its own three edges later, before its synchronizer shows the line
asserted, ID 0's pulse ends before ID 1's window is over, and both win. With a
two-flop synchronizer and a two-sample window the checked values are 9 cycles
for ID 0 and 4 for ID 1.

Planned handover
~~~~~~~~~~~~~~~~

The host asks the owner for a handover. The owner sends a fresh mirror and a
token offer, and a standby that receives the offer answers with a token accept
and arms. The owner then changes its role to HANDING_OVER, so its frames stop
being heartbeats, waits one heartbeat timeout, stops starting pulses at the
release instant and releases the line when its running pulses have ended. The
armed standby claims without an arbitration pulse once it has read the line
released for several consecutive samples (two in the model). The consecutive
samples keep a single upset in its synchronizer from letting it claim while the
owner still drives.

A heartbeat (an OWNER frame) disarms an armed standby. So when the offer or the
accept is lost, the owner returns to OWNER after its offer timeout, its next
heartbeat disarms the standby, and the owner stays owner. A late accept that
reaches an owner which has already returned to OWNER is ignored. A controller
that is still listening after power-up ignores a token offer.

The owner must also cancel the handover, and stay OWNER, when its channel
roles, sequencer state or faults differ from the state that the standby last
acknowledged. Otherwise a phase retired just before the release instant would
be driven again by the new owner from a stale mirror.

Unplanned takeover
~~~~~~~~~~~~~~~~~~

When the owner dies, its pins go high-impedance and the standby claims after
the heartbeat timeout and its holdoff. Stage bias is lost during that time if
the stage hold-up is shorter, so the new owner ignores ready faults while it is
not owner, moves every mirrored ACTIVE, JOINING and SHED channel to WAKING on
an unplanned claim, and starts regulation only when each of them is ready or
has timed out. It resumes from the mirrored state only inside the power-good
window and otherwise restarts through PREBIAS.

What the models check
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Model
     - Contents
     - Properties
   * - ``model/ownership.m``
     - Two controllers, a link that drops any frame, heartbeat timeout,
       holdoff, claim arbitration at tick level, planned handover with offer
       and accept, either controller dying or powering up at any moment. A
       frame that a state does not expect is an error.
     - At most one controller drives. Drive only while claiming and owning.
       A dead controller releases its pins. From every state a live
       controller can come to drive. Every handover can complete or fall back.
   * - ``model/claim.m``
     - Two controllers on independent clocks that never drift more than one
       edge apart, two-flop synchronizers on the line, the ID-dependent
       pulse, the drain and the window, a claim started at any edge, and an
       owner that dies.
     - At most one controller drives. At most one controller wins a race.
       Every race ends with an owner.

The models leave out the frame contents (mirror data, CRC, sequence numbers),
more than one frame in flight per direction, the rail state (hiccup and
latch-off do not change the protocol), and single upsets, which the voted
synchronizers and the consecutive-sample rule handle. The heartbeat timeout,
holdoff and pulse values are the smallest at which the requests collide.

Test cases for the redundancy unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample found while the models were written becomes a directed
test when the unit is built:

* Claim race with ID 1 starting three edges after ID 0 and the pulse
  difference one cycle short of the rule. The test uses the shipped pulse
  lengths and expects exactly one winner.
* Claim race with both controllers starting on the same edge.
* Lost token accept: the owner must stay owner and the standby must disarm on
  the next heartbeat.
* Owner death while the standby is armed: the standby claims after the line
  reads released for the confirm count, with no arbitration pulse.
