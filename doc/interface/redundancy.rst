Redundancy and drive ownership
------------------------------

Two controllers (twins) share the power stages. Every ``stage_*`` output of a
controller is enabled by its ``drive_oe`` pad enable, and only one controller
may have ``drive_oe`` high. Ownership is decided on the shared drive-enable
line itself, which each controller pulls with ``drive_claim`` and reads back
through ``drive_line``. The cross-strap link carries heartbeats, the owner's
dynamic state and the handover token, so a lost or corrupted frame can delay a
takeover but can never give two owners.

The unit (``tk_redund``) contains the link layer (``tk_xs_phy_tx``,
``tk_xs_phy_rx``, ``tk_xs_frame_tx``, ``tk_xs_frame_rx``), the ownership state
machine (``tk_redund_own``), the transmit scheduler (``tk_redund_sched``) and
the state mirror (``tk_redund_mirror``). Its state machines and every timer
and counter that decides one of their transitions are voted.

Rules
~~~~~

A controller drives its stage pins only while it is owner, holds
``drive_claim`` and reads ``drive_line`` asserted. The owner keeps the line
claimed for as long as it owns, through hiccup, latch-off and a rail that is
off, and it keeps sending frames, so a twin that powers up while the owner is
in hiccup hears heartbeats and stays standby.

Every frame carries the sender's role, and any valid frame from an OWNER
sender is a heartbeat. A standby may claim only after it has seen no
heartbeat for the heartbeat timeout and has read the line released for its
holdoff. The two times are counted at once: the heartbeat timer from the end
of the last heartbeat, the holdoff timer from the first released sample, and
the claim starts when both have run out. A controller that has just powered
up, or left reset, listens for the heartbeat timeout plus the holdoff before
it may claim, and becomes standby at the first heartbeat.

``drive_claim`` and ``drive_oe`` are the voter outputs of voted registers,
so one upset in their flops never reaches the pads. The owner drops
``drive_oe`` only when it drops its own claim, or when its synchronized line
reads released in two consecutive samples, so one upset in the line's sample
register cuts no pulse. In the second case the pad has failed, and the owner
drops its claim too and becomes STANDBY with its holdoff restarted.

A controller leaves LISTEN for a claim when it has listened for
``hb_timeout_us`` + ``holdoff_us`` ticks and both the heartbeat timer and the
holdoff timer have run out. The unit takes the line through the voted
synchronizer at the top (``sync_all_drive_line``), two cycles behind the pad.

A claim is an arbitration on the line. The claimer asserts the line for a
pulse whose length depends on ``ctrl_id``, releases it, lets its synchronizer
drain, and then samples a window. It wins only if every sample in the window
reads the line released, then reasserts the line and enables ``drive_oe``
once it reads the line asserted. A claimer that reads the line asserted in
its window backs off to standby and starts its holdoff again.

A line edge reaches the state machine two cycles after it reached the pad, or
three when the first synchronizer flop goes metastable and resolves to the
old level (a late sample). We allow one late sample on every edge of the
line, independently in the two controllers.

The shared line may delay every edge by up to 100 ns (8 cycles). The delay
runs from a controller's ``drive_claim`` pad to the crossing of the input
threshold at the other controller's ``drive_line`` pad, and a release of the
line may also reach a controller's own pad that late, because the line rises
through the pull-up. The board must keep the line within this bound, which
includes the trace, any buffer and the pull-up's rise, and two more rules.
On every path a release must not cross the threshold earlier than an
assertion on the same path would (the release is never faster than the
assertion, as on an open-drain line with a pull-up), because a pulse that
arrives shortened by a skew s needs s more cycles of pulse. A controller's
own assertion must appear at its own pad within the cycle. The two
directions of the line may differ.

Three rules set the lengths. We count the delay in whole cycles (d = 8), and
the late sample covers the phase of the two clocks.

* The drain must cover the claimer's own release, which reaches its pad up
  to d cycles late and can then be read late once. It is the synchronizer
  depth plus one plus d, 11 cycles. With a shorter drain a lone claimer can
  read its own pulse in its window and back off again and again, and nobody
  drives.
* When ID 0 claims first, ID 1 can still start until a sample that shows the
  claim of ID 0 resets its holdoff, which is at most d + 4 cycles after ID 0
  started (the delay, the synchronizer depth, the late sample and one).
  The claim of ID 0 also ends d cycles late at ID 1's pad, so the delay
  drops out, and the first window sample of ID 1 must still read the pulse
  of ID 0. The pulse of ID 0 must therefore exceed the pulse of ID 1 by at
  least the drain plus the late sample plus two cycles (14). The window
  length does not enter.
* When ID 1 claims first and early enough that its window ends before the
  claim of ID 0 reaches its pad, ID 1 wins. ID 0 must then read ID 1's pulse
  or its reassertion after the window. Between the two the line reads
  released at ID 0's pad for the drain plus the window, and the window of
  ID 0 must not fit into that gap for any start, which needs the pulse of
  ID 0 plus the drain plus the window to be at least 2 d + 7 cycles (23).

The pulses are 20 cycles for ID 0 and 4 for ID 1. The second rule asks for
18. The claim model lets the order of the two clocks' edges swap and a lag
of the line move by a cycle within one race, each of which can make a pulse
look one cycle shorter at the other pad. On a board the phase moves by about
0.02 cycles over a pulse, so only one of these can act on it, but the model
does not follow the phase that finely, and it passes only from 20 (see
Models). The third rule then holds up to a delay of 13 cycles.

The examples below count cycles from the first pulse cycle of the controller
that claims first (cycle 0), on one clock, with the largest delay of 8
cycles and no late sample. "Reads a, b" means the window reads the line of
cycles a and b at the controller's own pad. The line of cycle t reaches the
state machine in cycle t + 2. ID 0 alone reads cycles 29 and 30 and enables
``drive_oe`` in cycle 36, ID 1 alone reads 13 and 14 and enables it in 20.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Claims start
     - ID 1
     - ID 0
   * - Same edge
     - Reads 13 and 14 inside the pulse of ID 0 (8 to 27 at its pad) and
       backs off
     - Reads 29 and 30 after the pulse of ID 1 (8 to 11), ``drive_oe`` in 36
   * - ID 1 first by 1 to 6 cycles
     - Reads 13 and 14, inside the pulse of ID 0, which arrives by cycle 14,
       and backs off
     - Wins as above
   * - ID 1 first by 7 to 12 cycles (12 only with a late sample)
     - Reads 13 and 14 before the claim of ID 0 arrives, ``drive_oe`` from
       cycle 18
     - Reads two cycles from 36 to 42, after the reassertion of ID 1 arrived in cycle 25, and
       backs off
   * - ID 0 first by up to 12 cycles (12 only with a late sample)
     - Reads two cycles from 13 to 26, inside the pulse of ID 0, and backs off
     - Reads 29 and 30, after the pulse of ID 1 at its pad, ``drive_oe`` in 36

With the values that hold only without a delay (pulse 10, drain 3), ID 1
wins on the same example when it claims 1 to 4 cycles first, because its
window (cycles 5 and 6) ends before the claim of ID 0 arrives, and ID 0 wins
too, because its window falls between ID 1's pulse (8 to 11 at its pad) and
the reassertion (from 17).

A late sample of a falling edge only makes the line look asserted one cycle
longer, which can make a claimer back off but never makes it win. Both
controllers can back off only when both see a pulse of the other in the
window, and they then retry after the holdoff.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Claim step
     - Cycles
     - Line
   * - Pulse
     - 20 (ID 0), 4 (ID 1)
     - ``drive_claim`` high for exactly these cycles
   * - Drain
     - 11
     - ``drive_claim`` low, samples ignored
   * - Window
     - 2
     - ``drive_claim`` low, every sample must read released
   * - Confirm
     - until asserted, at most 8
     - ``drive_claim`` high, ``drive_oe`` rises in the cycle after the
       synchronized line reads asserted. Not asserted after 8 cycles means
       the pad is faulty, and the claimer backs off as if it had lost.

The pulses, drain, window and confirm are constants of the ownership unit and
no configuration field holds them.

Link layer
~~~~~~~~~~

The link sends UART-style bytes: idle high, a start bit 0, eight data bits
LSB first and a stop bit 1. One bit is 8 cycles (10 Mb/s), one byte 80
cycles (1 us). Inside a frame the bytes follow each other with no idle, and
between two frames the line stays idle for at least 16 cycles.

The receiver samples ``xs_rx`` through a voted synchronizer. A falling edge
while it hunts starts a byte, and that first low sample is sample 0 of the
start bit. Samples 3, 4 and 5 of each bit are taken and their majority is the
bit. A start bit that does not read 0 is a glitch, and the receiver hunts
again. A stop bit that does not read 1 is a framing error. The receiver hunts
for the next falling edge right after the stop bit's decision, so it
resynchronizes on every start bit and follows a twin whose clock differs by a
few hundred ppm.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Byte
     - Field
     - Contents
   * - 0
     - SOF
     - 0x7E
   * - 1
     - ``type``, ``seq``
     - Frame type in [7:4], sender's frame sequence number in [3:0]
   * - 2
     - ``len``, ``role``
     - Payload length 0 to 9 in [7:4], sender's role in [3:0]
   * - 3 to 2 + ``len``
     - payload
     - See the frame types
   * - 3 + ``len``, 4 + ``len``
     - CRC
     - CRC-16-CCITT (polynomial 0x1021, initial value 0xFFFF, no reflection,
       no final XOR) over bytes 1 to 2 + ``len``, high byte first

A frame is 5 to 14 bytes long. The receiver hunts for the SOF byte and
ignores other bytes while it hunts. Inside a frame the next start edge must
come within 12 cycles of the previous stop-bit decision, otherwise the frame
was cut. A frame is dropped and counted when it was cut, a byte had a framing
error, ``len`` is above 9, the type or role is unknown, or the CRC does not
match. Only a complete frame with a good CRC is delivered, so nothing acts on
part of a frame.

The receiver stores each header and payload byte after the CRC has taken it,
and a frame waits up to 12 us in these registers before its strobe. They are
voted like the receiver's state, because an upset in a plain register there
would be delivered with a good CRC.

After a dropped frame the receiver does not hunt at once. It discards the
bytes that follow, without counting them, until no start edge has come for
more than 12 cycles after the last stop-bit decision, as for a cut frame, and
then hunts again. The rest of a dropped frame is therefore never taken for a
new frame, even where a payload byte equals the SOF. While the receiver keeps
the sender's byte timing, the 16-cycle gap between frames ends the discard
before the next SOF. A framing error can leave it sampling from an edge inside
a byte, and its last byte of the frame then ends late in the gap, so the next
frame is discarded as well and one bit error costs two frames. Two lost
frames discard at most two sets, which spaces two adoptions by three set times
(213 us, 223 us with an OFFER), still inside the 350 us image age. Only bytes
other than the SOF that arrive while the receiver hunts are counted as stray
bytes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 60

   * - Type
     - Name
     - ``len``
     - Payload
   * - 1
     - STATUS
     - 3
     - Byte 0: adopted set number in [3:0], ``set_valid`` in [4], ``crc_valid``
       in [5]. Bytes 1 and 2: the sender's configuration CRC, low byte first
   * - 2
     - MIRROR
     - 9
     - Byte 0: set number in [7:4], part 0 to 4 in [3:0]. Bytes 1 to 7:
       bytes 7p to 7p + 6 of the mirror image for part p. Byte 8: retired
       mask
   * - 3
     - OFFER
     - 5
     - Byte 0: the set number the standby acknowledged. Byte 1: the owner's
       DPWM period. Byte 2: ``release_periods``. Byte 3: the stop span
       (``on_max`` plus the dead time, 0 to 253, see Drop limit). Byte 4:
       retired mask
   * - 4
     - ACCEPT
     - 1
     - Byte 0: the set number of the offer
   * - 5
     - RETIRE
     - 7
     - Bytes 0 to 2: channel roles, as image bytes 12 to 14. Byte 3:
       ``n_active`` in [3:0], spare demand in [7:4]. Byte 4: phase faults.
       Byte 5: retirement number in [3:0], [7:4] zero. Byte 6: retired mask

Every frame that a controller sends in the role OWNER or HANDING_OVER ends
with its retired mask, one payload byte after the payload of its type, and
its ``len`` counts that byte. Bit k of the mask is high while channel k is
RETIRED in the sender's phase manager. A STATUS frame that an owner sends
while it has no part ready therefore has ``len`` 4, and the table gives the
lengths of MIRROR, OFFER and RETIRE with the mask included. The receiver
takes the mask from payload byte ``len`` - 1 of any frame from such a
sender.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Role
     - Meaning
   * - 0
     - LISTEN
     - After power-up or reset, not yet allowed to claim
   * - 1
     - STANDBY
     - Not owner, may claim by the timeout rules
   * - 2
     - ARMED
     - Standby that accepted a token offer
   * - 3
     - CLAIMING
     - In the claim pulse, drain, window or confirm
   * - 4
     - OWNER
     - Owns the drive. Its frames are heartbeats
   * - 5
     - HANDING_OVER
     - Owns the drive but has offered it. Its frames are not heartbeats

Transmit schedule
~~~~~~~~~~~~~~~~~

Both controllers transmit without pause, one frame after the other with the
16-cycle gap between them. The owner (OWNER or HANDING_OVER) sends the five
MIRROR parts of a set in order and then the next set. A RETIRE goes out as
the next frame when it is due, then an OFFER when one is due, both between
two parts if need be, and the set continues after them, because frames of
other types between two parts do not break a set. Every other role sends
STATUS frames, with an ACCEPT sent as the next frame after an accepted
offer. The ``seq`` field counts every frame a controller sends, modulo 16.

The longest frame is a MIRROR part of 14 bytes, so the end of one OWNER
frame follows the end of the previous one within 14 * 80 + 16 = 1,136 cycles
(14.2 us). A HANDING_OVER owner starts every frame at one of its period
starts (see Alignment of the standby), so its frames wait up to P - 1 cycles
more, and the end of one follows the end of the previous one within
1,136 + P - 1 cycles, 1,390 cycles (17.4 us) at the longest period of 255.
For example, at P = 192 an OFFER of 800 cycles starts at count 0 and the
next MIRROR part starts at the first period start after the 16-cycle gap,
960 cycles after the OFFER, so the two frame ends lie 1,280 cycles apart.
At the receiver a gap grows by at most 2 cycles of synchronizer and clock
difference.

The heartbeat timer and the peer timer behind ``XS_STATUS.peer_alive`` and
the XS_LINK event both count ``tb_all_tick_us`` pulses against
``hb_timeout_us``. The peer timer restarts on every valid frame, those of a
HANDING_OVER owner included, and up to 18 ticks fall into 1,392 cycles, so
``hb_timeout_us`` = 19 is the smallest value that never reports a peer lost
while its frames arrive, at any period from 96 to 255. It is the reset value.
The heartbeats alone would need 16, because the frames of a HANDING_OVER
owner are not heartbeats and an OWNER frame waits at most for the OFFER's
period start (16 + 254 + 800 cycles). A single lost OWNER frame can
therefore start the timeout, but a lost heartbeat alone never causes a
claim, because the owner holds the line and the holdoff never runs out.
The reset ``holdoff_us`` of 7 keeps a controller that leaves reset listening
for 26 us, and it stays longer than the stages' bias hold-up (see Unplanned
takeover).

State mirror
~~~~~~~~~~~~

The owner takes a consistent snapshot of its dynamic state in one cycle in
which the voltage loop is idle (``vloop_cfg_idle``), right before it sends
part 0 of a set. It refreshes the snapshot in every idle cycle until the
scheduler takes part 0, except in the cycle of that take, so the set carries
the state of the last idle cycle before part 0 left. It sends the snapshot
as the mirror image of 35 bytes in the five MIRROR parts of the set, and
numbers the set (modulo 16). A full set takes 5 * 14.2 = 71 us. An adopted
image is normally at most two set times (142 us) old. One lost frame discards
its set and ages the image to three set times, and an OFFER between two sets
adds up to 10.2 us, so the bound with one lost frame is about 223 us. The
RETIRE frames of a retirement add 12.2 us each, and a retirement can discard
the set in flight at the standby as a lost frame does (see Retirements
below).

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bytes
     - Field
     - Contents
   * - 0 to 2
     - ``x0``
     - Integrator state of the compensator, 24-bit two's complement, low byte
       first
   * - 3 to 5
     - ``x1``
     - First-order branch 1 state, as ``x0``
   * - 6 to 8
     - ``x2``
     - First-order branch 2 state, as ``x0``
   * - 9
     - flags
     - [0] active coefficient bank, [3:1] sequencer state, [5:4] margin
       state, [6] tracking enabled, [7] loop mode SKIP
   * - 10, 11
     - ``ref_mv``, ``pgood``, ``crc_valid``
     - Reference in [9:0] of the 16-bit field, low byte first, the owner's
       ``pgood`` in [15], ``crc_valid`` of ``cfg_crc`` in [14], [13:10] zero
   * - 12 to 14
     - roles
     - Channel k role in bits [3k+2:3k] of the 24-bit field, low byte first.
       Channels at and above ``NUM_CH`` read OFF
   * - 15
     - counts
     - [3:0] ``n_active``, [7:4] hiccup retry count
   * - 16
     - phase faults
     - Bit k: channel k has a phase fault reported and not yet cleared
   * - 17 to 29
     - trims
     - Channel k trim, 13-bit two's complement, in bits [13k+12:13k] of the
       104-bit field, low byte first. A period's trim update shows from
       ``dpwm_count`` 6, so a snapshot whose count is 0 to 5 holds the trims
       from before that period's update
   * - 30
     - ``dpwm_count``
     - The owner's DPWM master count in the snapshot cycle
   * - 31, 32
     - ``cfg_crc``
     - The owner's configuration CRC from its scrub engine, meaningful only
       with ``crc_valid``
   * - 33, 34
     - ``demand``, ``join_duty``
     - The phase manager's spare demand in [3:0] and its join ramp duty in
       [15:4] of the 16-bit field, low byte first

A set number is used once. It advances after part 4 of a set has been taken,
and also when the owner gives up a set, because ``own_mirror_send`` fell or
its snapshot failed the parity check after part 0 had gone.

A controller that is not owner adopts a set only when all five parts of it
arrived valid, in order, from a sender in the role OWNER or HANDING_OVER, and
with the same set number. Part 0 always starts a new set. A missing part, a
part out of order, a repeated part or a change of set number discards the
partial set, so two sets are never mixed. Frames of other types and from
other roles leave a partial set as it is, so a set continues across an
OFFER. The adopted image replaces the previous one in one cycle, and
``set_valid`` is then high. The snapshot and the staging and adopted images
carry one parity bit per byte. A parity error in the owner's snapshot skips
that set, one in the standby's staging image skips the set being completed,
and one in the adopted image clears ``set_valid`` until the next set is
adopted. An image that no new set has replaced for 350 us is dropped the
same way, so an acknowledgement of an old image cannot match again when the
set number has wrapped, which needs 16 sets (1.14 ms). Two discarded sets
between adoptions, for lost frames or retirements, do not drop it. They
space two adoptions by three set times (213 us), the four RETIRE frames of
two retirements add 49 us and an OFFER 10 us, and each frame that waits for
the owner's period end adds up to a period, so the gap stays below about
340 us even at the longest period. The standby acknowledges the set in every STATUS
frame. The owner takes an acknowledgement only from a STATUS frame with
``set_valid`` high whose receive strobe came at least 656 cycles (8.2 us)
after the last stop bit of the set's part 4. A STATUS frame takes 640 cycles,
so that frame was started after the adoption.

While it is not owner, a controller uses the adopted image as follows.

* The compensator's three states are loaded from every adopted image. While
  the image shows REGULATE and not SKIP, the compensator then runs on the
  controller's own ADC samples from the loaded states, in step with the
  owner's, so that its fast branches ``x1`` and ``x2`` are current at a
  takeover and not as old as the image. A load while it runs keeps its own
  ``x1`` and ``x2``, and ``x0`` is always loaded with the loop's own
  movement since the snapshot added (see the voltage-loop part, Standby and
  takeover). The sample in flight at a load is dropped. Otherwise the
  compensator is held.
* The sequencer stays in STANDBY (or OFF when the rail is not requested) and
  drives ``adc_ref_code`` from the adopted ``ref_mv`` while ``set_valid`` is
  high, and 512 mV otherwise.
* The phase manager ignores ready faults and keeps its roles. It takes the
  mirrored roles, spare demand and join ramp only at a takeover, together
  with the sticky retired mask (see Retirements on the link).
* The DPWM's offset table is laid out from the mirrored roles and
  ``n_active``, so that every channel's period start is the owner's when the
  drive changes hands.

The takeover strobe (``xs_all_ctrl.takeover``) comes in the cycle in which
the claimer, in the confirm step, reads its own claim on the line. That is
one cycle before ``drive_oe`` rises, and every unit loads the image in that
cycle. The strobe is an output of the ownership state machine. It is the
confirm step's decision to become owner, taken from the voted state and the
voted synchronized line, and the same decision loads the voted ``drive_oe``
register. Only a state compare and an AND lie between the voters and the
units that read it, and no other unit decodes the claim steps. The new
owner's roles, bias, ``N`` and sequencer state are therefore the loaded ones
from its first cycle of ``drive_oe``, in a planned handover
and in an unplanned takeover alike, and a channel that the image or the
sticky retired mask shows RETIRED is never biased by the new owner. We load early rather than mask
bias and drive in the first drive cycle, because in a planned handover the
running phases must keep their bias through that cycle.

At the takeover the balance unit loads the trims and protection the retry
count. A new owner whose image shows LATCHED enters LATCHED and stays there
until ``clear_latch``, so a rail that latched off on the owner does not start
again into the fault. A new owner that resumes in REGULATE with the owner's
``pgood`` high in the image and its last sample inside the window is in
REGULATE with ``pgood`` high from its first cycle of ``drive_oe``. The unit
parts give the cycle rules.

The owner keeps the compared fields of the last completely sent set (roles,
sequencer state, phase faults, spare demand and the SKIP flag). They are
frozen while ``own_mirror_keep`` is high, and ``mirror_own_same`` is high
while the live values equal them. The comparison is combinational on the
live inputs, so it shows a change in the cycle after the unit's register
changed.

Each controller compares the peer's configuration CRC, from its last STATUS
frame or adopted image, with its own from its scrub engine. It keeps the
peer's last CRC after the peer has gone silent, so a commit on a new owner
after an unplanned takeover raises CFG_MISMATCH. A difference
refuses a planned handover, but it never blocks an unplanned takeover,
because a rail with a differently configured controller is better than no
rail at all.

The scrub engine has no CRC from reset until its first pass is done, within
51 us, and it marks its CRC valid (``scrub_xs_crc_valid``) from the end of
that pass. Each controller sends the flag with its CRC, as ``crc_valid`` in
its STATUS frames and in the image. ``XS_STATUS.cfg_mismatch`` and the
CFG_MISMATCH event count a difference only when both CRCs are valid, so a
controller that has just powered up reports no mismatch, while a
configuration whose CRC happens to be 0 is compared like any other. The
handover check refuses a handover when either CRC is not valid or they
differ.

The mirror (``tk_redund_mirror``) connects to the rest of the unit as below.
Outputs are registered unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``vloop_cfg_idle``
     - in
     - Loop idle, the snapshot is taken in such a cycle
   * - ``vloop_xs_state``, ``seq_xs_state``, ``pm_xs_state``,
       ``bal_xs_trim``, ``prot_xs_retry``, ``dpwm_xs_count``,
       ``scrub_xs_crc``, ``scrub_xs_crc_valid``
     - in
     - Live state of the owner
   * - ``own_mirror_send``
     - in
     - Level, this controller is OWNER or HANDING_OVER and sends sets
   * - ``own_mirror_keep``
     - in
     - Level, freeze the compared fields of the last completely sent set
   * - ``sched_mirror_take``
     - in
     - One cycle, the scheduler took ``mirror_sched_part``
   * - ``mirror_sched_part``
     - out
     - Combinational. Valid while ``own_mirror_send`` is high, a snapshot
       exists and its parity is good. Payload byte 0 holds the set number
       in [7:4] and the part in [3:0], bytes 1 to 7 the image bytes 7p to
       7p + 6
   * - ``mirror_own_set_id``
     - out
     - Set number of the last set whose part 4 was taken, voted
   * - ``mirror_own_set_done``
     - out
     - One cycle, in the cycle after the take of part 4
   * - ``mirror_own_same``
     - out
     - Combinational, the live compared fields equal the kept ones
   * - ``sched_mirror_frame_take``
     - in
     - One cycle, the scheduler took a frame of any type
   * - ``mirror_sched_retire``
     - out
     - Combinational. Valid while a RETIRE is due, with its payload bytes 0
       to 5 as the frame table gives them
   * - ``mirror_sched_mask``
     - out
     - Combinational, the live retired mask for the last payload byte of
       every OWNER and HANDING_OVER frame
   * - ``rx_frame_valid``, ``rx_frame_type``, ``rx_frame_role``,
       ``rx_frame_len``, ``rx_frame_payload``
     - in
     - A good frame from the receiver, one cycle
   * - ``xs_all_mirror``
     - out
     - The adopted image with ``set_valid`` and ``set_id``, the sticky
       retired mask applied, and the mask as ``retired``
   * - ``mirror_adopt``
     - out
     - One cycle, two cycles after the frame that completed the set, in the
       first cycle in which ``xs_all_mirror`` holds it
   * - ``mirror_peer_frame``, ``mirror_set_start``
     - out
     - One cycle, in the cycle after a valid frame from a sender in OWNER or
       HANDING_OVER while ``own_mirror_send`` is low, and with it when that
       frame was a MIRROR part 0. The voltage loop marks its x0 on them
   * - ``mirror_parity_err``
     - out
     - One cycle, a parity error skipped a set or cleared ``set_valid``
   * - ``mirror_tmr_err``
     - out
     - OR of the disagreement flags of the mirror's voted registers

The mirror's send position and set number, the last sent set number with the
compared fields, the staging position with its set number, ``set_valid``
with the adopted set number, the age timer, the retirement number with the
RETIRE copies due, the standby's sticky mask, its mask collected from part
0 on and its last retirement number are voted. The three images
are plain registers with their parity bits.

Retirements on the link
~~~~~~~~~~~~~~~~~~~~~~~

The image alone reaches the standby up to two set times after the state it
holds, which is far too late for a retirement. A new owner that took its
roles from such an image would bias and drive a phase that the old owner had
retired a moment before it died. So the owner tells the standby about every
retirement at once and in every frame, and the standby keeps what it was told
until an image catches up.

The owner's retired mask has bit k high while channel k is RETIRED in its
phase manager. A retirement is a bit of that mask rising while the
controller sends sets, whatever its cause (a phase fault, a ready timeout or
the host retire mask). At a retirement the owner

* advances its retirement number (modulo 16),
* makes a RETIRE frame due, which the scheduler sends as its next frame,
  ahead of an OFFER and of the next part,
* sends a second RETIRE, the repeat, as the frame after the next one, so
  that one other frame lies between the two copies,
* drops its held snapshot when no set is in flight and the snapshot was not
  taken in the retirement cycle itself, so that the next part 0 waits for a
  snapshot of an idle cycle after the retirement.

Each copy carries the retirement number and the owner's roles, phase faults,
``n_active``, spare demand and retired mask as they are in the cycle in which
the scheduler takes it. A second retirement before the repeat has gone
advances the number again and starts both copies afresh. A set in flight at
the retirement is sent to its end, and the standby discards it (see below).
When the controller stops sending sets, a pending RETIRE is dropped.

The standby keeps a sticky retired mask, voted, and updates it from every
valid frame of a sender in OWNER or HANDING_OVER while it does not send sets
itself:

* Any such frame ORs its retired mask into the sticky mask.
* A RETIRE whose number differs from the last one taken, or the first one
  after reset, discards a partial set. The number is then remembered.
* Every RETIRE, repeat or not, replaces in the adopted image, when
  ``set_valid`` is high, the roles, ``n_active``, phase faults and spare
  demand together in one cycle. The age timer and every other field stay.
* An adoption sets the sticky mask to the RETIRED channels of the adopted
  image OR the masks of every frame taken from that set's part 0 on.

The adopted image is read with the sticky mask applied. Every channel in the
mask reads RETIRED in ``xs_all_mirror.pm.role`` and as a phase fault, and the
mask itself is ``xs_all_mirror.retired``, which is valid with or without
``set_valid``. In the takeover cycle the phase manager makes every channel in
the mask RETIRED, whether the rail is on or off, the image is valid or not,
and the takeover is planned or not, as for the host retire mask. A new owner
therefore never biases or drives a channel in the sticky mask, not even in
its first cycle of ``drive_oe``. While a controller sends sets, its sticky
mask follows its own retired mask, and the channels it collects from a part
0 on and its last retirement number are cleared. A controller that stops
sending sets (after its drop in a planned handover, or when it steps down on
a failed pad) thus keeps its own retired channels until it adopts a set of
the new owner that shows them cleared. Should the new owner die before its
first frame has arrived, the old owner takes the drive back with them.

A partial set at the standby is always older than a RETIRE it is followed
by, because the owner takes a RETIRE before any part once it is due. Every
part 0 taken after the first copy carries a snapshot of an idle cycle after
the retirement, because a set in flight keeps its parts and the snapshot
between sets is dropped at the retirement. Hence no image that the standby
adopts after a RETIRE predates its retirement, and a stale set can never
return the roles and demand that a RETIRE replaced. The mask is protected
even where the RETIRE is lost: the remaining parts of a stale set carry the
retired mask, which the adoption ORs in from part 0 on.

A sticky bit clears only at an adoption, and only when neither the set's
snapshot nor any frame from its part 0 on shows the channel RETIRED. Because
the snapshot is taken before part 0 leaves, this is exactly a set whose
snapshot was taken after the owner cleared the channel (host
``clear_retired``), and the frames from part 0 on show that the owner has not
retired it again since. A channel cleared on the owner thus stays in the
standby's mask for up to about two set times. A new owner that claims in that
time keeps the channel RETIRED, and the host clears it again.

For example, the owner retires channel 2 for a short while part 2 of set 7 is
on the line. Part 2 goes out without the bit. The first RETIRE (number 3)
follows part 2, and the standby sets bit 2, discards set 7 and replaces the
roles and the demand of its image, so the spare that the owner woke shows
WAKING. Parts 3 and 4 of set 7 find no partial set and are ignored. The
repeat follows part 3. Set 8 has a snapshot with channel 2 RETIRED and the
spare awake. If the first RETIRE is lost instead, part 3 sets bit 2, the
repeat (a new number for the standby) discards set 7 and replaces the roles
and demand, and part 4 is ignored. Had part 4 of set 7 come before the
repeat, set 7 would be adopted with bit 2 ORed in, and the repeat would
replace its roles and demand after it.

The bounds below count from the cycle in which the retirement shows in the
owner's roles to the first cycle in which the standby's ``xs_all_mirror``
holds it. The worst case is a retirement right after the take of a 14-byte
part. A frame lost means one frame corrupted or cut on the link. A bit
error that also costs the next frame (see Link layer) delays the mask to
the repeat, within the 4,230 cycles of the second row. Each frame that the
owner sends while it is HANDING_OVER or has an OFFER due waits for its period
end, which adds up to one DPWM period per frame to the bounds.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Reaches the standby
     - No frame lost
     - One frame lost
     - Carried by
   * - Sticky retired mask
     - 2,110 cycles (26.4 us)
     - 3,250 cycles (40.6 us)
     - First RETIRE, else the next frame
   * - Roles, phase faults, ``n_active`` and spare demand
     - 2,110 cycles (26.4 us)
     - 4,230 cycles (52.9 us)
     - First RETIRE, else the repeat

An owner that dies later than the mask bound after a retirement leaves a
new owner that neither biases nor drives the retired channel. When its image
is valid, it also wakes a spare for the channel: after the roles bound the
image shows the spare that the old owner woke and its demand, and before it
the channel owes its spare through the demand rule below. One that dies
earlier may leave the retirement unknown to the standby. The new owner then
wakes the phase with the others, and only the rules for a waking phase
retire it again (phase manager and balance parts). These are far slower than
the detection of a phase that switches, so the phase stays biased for tens
of microseconds, and a shorted phase can pull the rail down in that time.

A channel that the sticky mask retires while the image still shows it
WAKING, JOINING, ACTIVE or SHED adds one to the spare demand that
``xs_all_mirror`` shows (saturating at 15), as its retirement did on the
owner. A RETIRE or a later set shows the channel RETIRED with the owner's own
demand, and it then adds nothing, so no spare is woken twice.

Resets can come at any moment.

* A reset of the owner before a RETIRE has left loses that retirement as a
  death does. A reset of the owner otherwise changes nothing for the
  standby's mask, which it keeps until it adopts a set from a new owner.
* A reset of the standby clears its sticky mask, its last retirement number
  and its image. The first complete frame from the owner after the release
  gives the mask again, within 3,400 cycles (42.5 us) of the release. A
  frame already on the line is missed, and a receiver that leaves reset
  inside a byte can lose the frame after it as well while it falls into
  step (see Link layer). The frame that gives the mask is the one that ends
  its LISTEN, because the mask is taken from every OWNER frame whatever the
  receiver's role. It listens for ``hb_timeout_us`` + ``holdoff_us`` (26 us
  with the reset fields) before it may claim, and it
  becomes standby at that first frame, so with a live owner it never claims
  without the mask. When the owner dies before that frame, the standby has
  no mask and no image and starts as in the Reset section below.
* A standby that becomes owner loads its sticky mask in the takeover cycle.
  From the next cycle it sends sets, its own roles go into every frame and
  its sticky mask follows them.

The drop in a planned handover is cancelled by any difference of the roles
or phase faults from the acknowledged set (see Planned handover), and that
compare reads the roles of the drop cycle itself. The phase manager decides
a retirement one cycle before its role reads RETIRED, so a retirement decided
in the cycle in which the owner decides to drop is neither cancelled nor
sent. The new owner then drives that channel until its own detectors retire
it. The window is one cycle per handover.

Planned handover
~~~~~~~~~~~~~~~~

The host asks the owner for a handover by writing ``CMD.handover``. The
owner starts it only when it is OWNER, the sequencer is in REGULATE, it has
received a STATUS frame from a STANDBY peer within the heartbeat timeout,
both configuration CRCs are valid and the peer's equals its own, and ``release_periods`` times
the period is at least (``hb_timeout_us`` + ``offer_timeout_us`` + 9) * 80
cycles (an 8 by 8 bit product against a count, no divide). Otherwise the
request is refused and ``XS_STATUS.handover_result`` shows it. A request that
reaches a controller in any other role, or an owner already in a handover, is
refused as well (OWNER event 5) and leaves a running handover and its result
alone. The peer's CRC is the
one in its last STATUS frame or adopted image.

1. The owner takes a fresh snapshot at the next set boundary and sends that
   set. When that set has not been sent 255 us after the request (no
   loop-idle cycle for the snapshot, for example), the handover is given up
   with result 4.
2. When a STATUS frame acknowledges the set, the owner sends an OFFER as its
   next frame, starting at one of its own DPWM period starts. The release
   instant is the owner's period start ``release_periods`` periods after the
   one at which the OFFER started. When the acknowledgement does not arrive
   within ``offer_timeout_us`` after the set was sent, the handover is
   cancelled.
3. A STANDBY (not LISTEN) controller that receives an OFFER naming the set
   it acknowledged in its last STATUS frame, with ``set_valid`` high, a
   period equal to its own and both configuration CRCs valid and equal (the
   owner's from its last STATUS frame or adopted image), sends an ACCEPT as
   its next frame and becomes ARMED. Its STATUS frames then carry the role ARMED. It aligns its DPWM master counter to the
   owner's, to within 2 cycles, from the OFFER's arrival (the OFFER started
   at the owner's count 0 and its length and the receive latency are fixed),
   and finds the release instant in its own count (see the alignment below).
4. After the OFFER the owner is HANDING_OVER, so its frames stop being
   heartbeats, but it keeps regulating and sending sets. Each of its frames
   then starts at one of its period starts, and the armed standby aligns its
   master counter again on every one of them, so the clock difference
   (up to 1,000 ppm between two twins) never adds up to more than a cycle.
   Without an ACCEPT within ``offer_timeout_us`` after the OFFER ended, the
   owner returns to OWNER.
5. The owner releases only when it has received the ACCEPT, a STATUS frame
   with role ARMED and ``set_valid`` high has arrived within the last 10 us,
   no STATUS frame with another role has arrived since the ACCEPT, and its
   period and configuration CRC are those it had at the OFFER. From the
   release instant it compares, in every cycle until the drop, its channel
   roles, sequencer state, phase faults, spare wake-ups and loop mode with
   the acknowledged set. Any failed condition or difference cancels the
   handover (see Cancel below). Otherwise it stops starting pulses
   (``xs_dpwm_ctrl.stop``) from the cycle after the release instant. The
   channel whose period starts in the release instant itself (offset 0)
   still takes its pulse from the owner. That pulse reaches the pins up to
   the dead time plus 2 cycles later, so the owner waits 18 cycles in STOP
   (the longest dead time of 15 plus 3) and then, in the first cycle in
   which no channel is in its high-side interval, drops ``drive_claim`` and
   ``drive_oe`` together and becomes STANDBY. When a channel is still in its
   high-side interval at the drop limit, the owner cancels instead (see
   Drop limit below). It claims again after the reclaim wait when nobody
   holds the line then (see the reclaim below).
6. Once armed, and until its disarm, the standby claims as soon as the line
   reads released in two consecutive synchronized samples, normally right
   after the release instant and earlier only if the owner dies. The disarm
   comes at the drop limit of the OFFER plus 13 cycles after the standby's
   release instant, which keeps it clear of the old owner's reclaim. It
   asserts ``drive_claim`` with no arbitration pulse, enables ``drive_oe``
   once it reads the line asserted, and becomes OWNER. Its roles, trims,
   retry count, compensator and reference come from the adopted image, and
   each channel resumes on the owner's schedule at its own next period
   start, or late within the gap when the claim was pending at it (see
   below).

An OWNER frame disarms an armed standby. So when the offer or the accept is
lost, or the owner cancels, the owner's next frame disarms the standby and
the old owner stays owner. An armed standby also disarms when it has not
claimed by its disarm and when its ``set_valid`` falls. A disarmed standby
is STANDBY again and follows the ordinary timeout rules. A late accept that
reaches an owner which has already returned to OWNER is ignored. A
controller that is still listening ignores an offer.

The release instant must leave the heartbeat timeout between the end of the
OFFER and the release, so ``release_periods`` times the period must be at
least ``hb_timeout_us`` + ``offer_timeout_us`` + 9 us, which the owner checks
before it starts. The reset values (32 periods of 2.4 us against 19 + 20 +
9 us) meet it, and at the shortest period (96 counts) it takes 40 periods.

The drive is off from the owner's drop until the new owner's ``drive_oe``
(see Drop limit below), and no pulse starts from the
release instant until then.
The gap spans the longest running on-time plus those cycles, so at full load
one or two channels have their period start inside it. To lose no pulse, the
armed standby treats the claim as pending (``xs_dpwm_ctrl.pending``) from
the cycle after its release instant, as the owner's stop, until its disarm
or three cycles
after ``drive_oe`` has risen, by when the gates have opened. While the
claim is pending, a channel whose period starts keeps the start due and
takes it in the first cycle in which its gate is open, its role switches and
the sequencer runs. Its first pulse then comes late by the rest of the gap,
with its full on-time, and its next period start is its own again. The
on-time comes from the standby's duty registers, into which the mixer
writes the tracked duty updates while the claim is pending (see the DPWM
part). A lost pulse is expensive, because the phase current then falls
by Vout T / L for the whole period (8.7 A at 0.8 V, 2.4 us and 220 nH), and
the output capacitors supply that current for the several microseconds the
loop needs to raise the duty. In the
same cycle every switching channel of the new owner turns its low side on,
so no inductor current runs through the body diodes until the channel's
first pulse. A phase left tri-stated for up to a period would lose most of
its current through the diode. A planned handover between two of these
controllers keeps the rail within ±1 % and loses no pulse (top-level tests
``top_xs_handover_*``).

The standby's loop follows the owner's linear loop only, and the transient
path's all-on or blank with its hold and handback would move the owner's
loop state away from it. The owner's transient path is therefore disarmed
from the start of the OFFER until it drops the drive or cancels (transient
path part, Detection), and an override that is running when the OFFER starts
ends at once without a handback. A load step in the handover then gets the
linear loop alone, on the owner as on the standby. The drop limit covers
the longest on-time, so such a step does not cancel the handover. After
any cancel the owner keeps the drive and arms its transient path again
through the rearm window. An override that ends
before the OFFER is not followed by the standby until it adopts a set whose
snapshot was taken after the handback.

The standby's compensator runs from the loaded states on its own samples of
the same rail. The two ADCs sample within a cycle or two of each other, so in
steady regulation both loops see the same codes and run the same arithmetic,
and at the release instant the standby's duty word is the owner's. Each
load brings the snapshot's ``x0`` up to date, so this also holds after a
load step shortly before the release (``top_xs_handover_load_step``). In a
handover from a quiet rail, every channel whose first pulse from the new
owner comes before the rail moves takes the old owner's last word to within
a duty LSB or two of trim.

The new owner's first duty word of a channel can still differ from the old
owner's last one, for three reasons that lie outside the compensator.

* The drive gap moves the rail. Every stage is tri-stated for about eight
  cycles from the old owner's drop until the new owner's low sides are on,
  so each inductor current runs through a body diode. A phase with positive
  current then sees about 0.7 V more across its inductor and loses about
  0.3 A, and one with negative current sees about Vin more and gains until
  its current reaches zero, up to about 2 A. The difference stays until the
  loop answers it, so the rail moves by up to about 3 mV in the period
  after the drop (``handover_gap_vout_move_mv`` in the handover tests).
  Once the rail crosses an ADC code, the loop moves the word by about 20
  duty LSB per ADC LSB at once and by up to 40 within a microsecond. The old owner's loop
  would have answered the same samples in the same way, so this step comes
  from the gap and not from the state transfer.
* The image carries no mixer corrections and the standby's mixer does not
  learn them, so the new owner starts with zero corrections, and with its
  own trims until the mirrored trims are loaded. The corrections follow the
  word's movement over the last period or two, so a mirrored copy would be
  as stale as the image. They reach about 15 duty LSB while the word moves.
* The old owner's last pulse of a channel can lie up to a period before the
  release, and its own word moves in that time when the rail crosses an ADC
  code. Its own step between two turn-ons of a channel is reported as
  ``handover_old_owner_duty_step``.

Drop limit
~~~~~~~~~~

The drop must come early enough for the armed standby to claim before it
disarms, and the standby must not disarm before the longest pulse the owner
can still be running has ended. Both follow from one number that the owner
computes and sends, because a limit derived on each side from its own
configuration moves apart when only one side commits a new one.

When the owner takes the acknowledgement (step 2) it latches its DPWM
timing fields (``period``, ``dead_time``, ``min_on``, ``min_off``) and the
duty clamp (``duty_min``, ``duty_max``), and from them the stop span

.. code-block:: text

   on_max    = max(0, P - 2 D - max(min_off, D) - 2)
   span      = on_max + D                  (0 to 253)
   L         = max(19, span + 4)           (19 to 257 cycles)

with P the period (96 when set lower) and D the dead time. ``on_max`` is the
DPWM's own on-time limit, the longest on-time any channel can latch, with
trims and mixer corrections included. ``duty_max`` does not bound it,
because trims and corrections are added after the loop's clamp. The span
goes out in byte 3 of the OFFER, and both sides use the same L.

We count the cycles of the old owner from the release instant (cycle 0). The
owner is in STOP from cycle 1, and the earliest cycle in which it can decide
to drop is cycle 19, so its pads read released from cycle 20 at the
earliest. A channel whose period starts in the release instant keeps its
latched on-time t_on (at most ``on_max``), and its high-side interval ends
by cycle D + t_on + 2. The owner therefore decides to drop in the first of
cycles 19 to L in which no channel is in its high-side interval, which is
always there, because the latched on-time is at most ``on_max``. When a
channel is still in its high-side interval in cycle L, the owner cancels the
handover in cycle L. That cancel is kept as a guard against a fault that
stretches a pulse and is not reached otherwise. The drop, the first cycle
with the pads released, lies in cycles 20 to L + 1.

The armed standby reads the line released through its synchronizer two
cycles after the release of a drop in cycle Q reaches its pad, which is up
to 8 cycles later on the longest line. It decides to claim on its second
released sample in cycle Q + 3 after that, or up to two cycles later with a
late sample and the phase of the two clocks. With the alignment error of up
to 2 cycles it decides no later than its cycle L + 16. It disarms in cycle
L + 21 of its own count, which leaves 5 cycles of margin.

For example, at the reset period of 192 counts with dead time 15 and
``min_off`` 15, ``on_max`` is 145, the span 160 and L 164, so a handover at
48 A completes. In ``top_xs_verify_drop_48a`` (``make test``, 48 A, dead
time 15) the on-time at the release instant is 35.7 counts, the drop comes
in cycle 54 and the drive gap is 6 cycles, and in
``top_xs_drop_limit_steady`` (12 A) the on-time is 25.6 counts and the drop
comes in cycle 43. At the shortest period of 96 with dead time 15,
``on_max`` is 49 and L 68. At 96 counts with dead time 0 and ``min_off`` 0,
``on_max`` is 94 and L 98, which is past the next period start of the
channel at offset 0. That start is held like every other start in the stop
(see Cancel), and only that channel can have a second period start in cycles
1 to L, because every other channel's offset is at least P / 8.

The values and their ranges are:

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Value
     - Range
     - Counted
   * - Stop span (OFFER byte 3)
     - 0 to 253 counts
     - ``on_max`` + D of the owner at the acknowledgement
   * - Drop limit L
     - 19 to 257 cycles
     - From the release instant, owner and standby
   * - Standby disarm
     - L + 21, 40 to 278 cycles
     - From the standby's release instant
   * - Reclaim wait W
     - L + 77, 96 to 334 cycles
     - From the old owner's drop

The drive gap from the drop to the new owner's ``drive_oe`` does not depend
on L. It is 7 cycles when no sample is late (three cycles to the standby's
decision, one for its claim register, two for the line to read asserted and
one for ``drive_oe``). A late sample on each of the two edges and the phase
of the two clocks add up to a cycle each, so the gap is at most 10 cycles
plus the delay of the line, 18 cycles on the longest line.

Cancel
~~~~~~

A cancel returns the owner to OWNER, clears ``xs_dpwm_ctrl.stop`` if set,
shows result 5 in ``XS_STATUS.handover_result`` (4 when it gives up for a
missing ACCEPT) and records OWNER event 4. Its next frame is a heartbeat and
disarms the standby. The owner cancels, from the OFFER state to its drop,
when

* one of its latched timing fields or its duty clamp differs from the live
  value, because a commit changed it (checked in every cycle),
* a STATUS frame with a role other than ARMED arrives after the ACCEPT,
* its configuration CRC changes, or the offer and release conditions of
  steps 4 and 5 fail,
* from the release instant, a compared field differs from the acknowledged
  set,
* a channel is still in its high-side interval in cycle L.

The armed standby latches its own timing fields and duty clamp at the
ACCEPT. A commit that changes one of them, its period included, while it is
armed makes it withdraw: its STATUS frames carry the role STANDBY from the
next one on, so the owner cancels when it receives one before its drop.
The withdrawn standby keeps its claim duty until its disarm, because a
commit less than about 17 us (two STATUS frames) before the release instant
can reach the owner only after the drop, and a standby that stepped back
then would leave the stages undriven until the old owner's reclaim. In that
case the handover completes and the new owner runs with its new fields. The
release instant is counted on a count of the ownership unit that runs at
the period of the ACCEPT and is loaded by the alignments, which are also
computed at that period, so a changed period moves neither the release
instant nor the disarm. The DPWM master counter takes the new period at
once, so after such a commit the new owner's channels start on its own
count at the new period, off the old owner's schedule, and a pending start
is still taken when the gate opens. An OWNER frame disarms a withdrawn
standby like an armed one.

Pulses at a cancel
~~~~~~~~~~~~~~~~~~

In the stop, a channel whose period starts keeps the start due and takes no
pulse. When the owner cancels, every channel with a start due takes it in
the first cycle after the cancel, in which ``stop`` is low, with its full
on-time (the DPWM part gives the rule, Handover controls). A cancel
therefore loses no pulse however long the stop was, and the first late
pulse of a channel comes at most L - (its offset) + 1 cycles late. A channel
whose duty stays at ``on_max`` stays late by that delay until its on-time
falls. When the owner drops instead, the held starts are taken in the cycle
after the drop, with the gate closed and no pulse.

Reclaim
~~~~~~~

The old owner counts the cycles from its drop (cycle 0) and decides once, in
cycle W - 1 of the reclaim wait W = L + 77 (96 to 334 cycles). When its
synchronized line reads released in cycles W - 2 and W - 1, it starts the
arbitration pulse in cycle W without the heartbeat timeout or the holdoff.
Otherwise it stays STANDBY and follows the ordinary timeout rules. Only
these two samples decide. A claim of the peer that has ended before them,
such as the short claim of an armed standby that is reset right after it
claimed, does not stop the reclaim, while a peer that has become owner holds
the line through both samples and does.

The reclaim keeps one owner because it is an ordinary arbitration. The armed
standby, which claims without a pulse, has disarmed by then, because the
drop comes at least 20 cycles after the release instant, the standby disarms
L + 21 cycles after it, and 20 + W exceeds L + 21 by 76 cycles, of which
the line's delay and the synchronizer take at most 11. A peer that
was reset listens for the heartbeat timeout plus the holdoff. Any other
claim of the peer is an arbitration pulse, and the claim rule above settles
two arbitrations at every offset. Two released samples are needed, as for
the armed standby, so that a single wrong sample never starts a reclaim
beside a new owner.

For example, in ``top_xs_reset_claim_planned`` the armed standby asserts
``drive_claim`` about 3 cycles after the drop and is reset one cycle later.
The old owner reads that claim once, around cycle 6, then reads the line
released again, and in cycles W - 2 and W - 1 as well. It pulses from cycle
W and enables ``drive_oe`` in cycle W + 36 as ID 0 (W + 20 as ID 1), so the
stages are undriven for W + 36 cycles, 3.76 us at the reset fields (W = 265,
``drop_to_reclaim_oe_us`` in the test's log). Had the short claim stopped
the reclaim, the old owner would have waited for its heartbeat timeout, 19
us with the reset fields, and the reset standby listens for 26 us. When the
standby is reset after it has become owner and before cycle W - 4, the line
again reads released at the decision, and the old owner takes the drive back
the same way. When the new owner keeps the line, the old owner reads it
asserted and stays STANDBY.

Alignment of the standby
~~~~~~~~~~~~~~~~~~~~~~~~

The owner hands an OFFER, and every frame while it is HANDING_OVER, to its
transmitter two cycles before its master count wraps, so the frame's start
bit leaves in the cycle in which the owner's count is 0. The receiver's
strobe for a good frame of n bytes comes 80 n + 1 cycles after that cycle:
two cycles of synchronizer, the stop-bit decision at sample 5 of bit 9 of the
last byte, and one register. The standby requests the alignment one cycle
later and starts with the remainder 80 n + 3, the owner's count in that
cycle before it is reduced to one period. It subtracts the period once per
cycle while the remainder also runs on by one, which takes at most 12
cycles at the shortest period, and then raises ``xs_dpwm_ctrl.align`` with
the owner's count of the next cycle, which the master counter holds in that
cycle. For example, an OFFER (10 bytes) at the reset period of 192 counts
starts at 803 and is done after four subtractions, in the cycle where the
owner's count is 39, so ``count`` is 40. The sampling of the twin's line
leaves the standby up to one cycle behind, and the clock difference adds at
most one cycle between two frames.

The number of subtractions at the OFFER's alignment is the number of the
owner's period starts since the OFFER started (plus one when the loaded
count is 0), so the standby knows how many period starts remain to the
release instant. It counts them on its release count, a count of the
ownership unit that runs from 0 to the period of the ACCEPT minus one and
takes the alignment's ``count`` with every alignment, as the master counter
does. A re-alignment moves the count by a cycle or two, so only a jump of
more than half a period across the end of the period counts as a period
start, forward or back. The release instant is the standby's period start
at which none remain, and it disarms L + 21 cycles after it.

``xs_dpwm_ctrl.stop`` holds every period start due (see Pulses at a
cancel). It never cuts a high-side interval, and retirement, protection and
the negative current limit keep their priority over it.
``xs_dpwm_ctrl.pending`` only delays a period start and never starts a pulse
at a closed gate. When the claim fails, the pending claim ends at the
disarm at the latest, and the delayed starts are taken without a pulse.
``xs_dpwm_ctrl.align`` loads the master counter, and the channels follow it at
their next period starts as for an offset change. It comes only while the
controller is not owner.

Unplanned takeover
~~~~~~~~~~~~~~~~~~

When the owner dies, its pins go high-impedance and the standby claims after
the heartbeat timeout and the holdoff, with the arbitration pulse. Stage bias
is lost during that time, because the stage hold-up (5 us in the testbench
model) is shorter than the holdoff, so the new owner moves every mirrored
ACTIVE, JOINING and SHED channel to WAKING, keeps SPARE, RETIRED and OFF
channels as mirrored, and starts regulation only when the phase manager
reports the phases ready (each ready, or retired on its ready timeout). An
image with no powered channel, from an owner whose rail was off, gives the
configured start roles instead, with the image's RETIRED channels kept, so
the new owner does not wait for phases that nobody wakes.

A phase that failed on the old owner too late for the standby to know of it
is woken with the others. The woken phases become ACTIVE while ``run`` is
low and a ramp from the measured output runs in CCM, so the stuck or open
count of such a phase can start in the period after its first pulse, and it
is retired within the bound given under Reset.

When the phases are ready the sequencer decides from the last sample, which
it has taken against the adopted reference all along. If the adopted state
was REGULATE and the sample is inside the power-good window, it resumes in
REGULATE from the adopted reference and compensator states. If the adopted
state was REGULATE and the output has fallen below the window, which is what
a loaded rail does during the claim, it ramps from the measured output to
the target without the PREBIAS average, and the ramp waits for the output
and backs off near the overcurrent limit (see the sequencer part, Ramp from
the measured output). Otherwise it starts through PREBIAS. A new owner whose
image shows LATCHED stays in LATCHED until the host clears it, so a takeover
never restarts a rail that protection had latched off. With no valid adopted
image the new owner starts as a controller that was never standby, through
PREBIAS with its configured roles. Into a loaded rail that start backs off
and is paced by the output like any other (see the sequencer part, Ramp under
load).

Only the owner drives ``pgood`` high, and a controller that is not owner
holds it low. When the drive is lost, ``pgood`` falls one cycle after
``drive_oe``. A new owner that resumes in REGULATE with the mirrored
power-good high and its first sample inside the window starts with ``pgood``
high, so a handover does not drop power-good for the power-good delay.

With the reset configuration the new owner claims between about 6 us (the
holdoff of 7 microsecond ticks after the line was released) and 19.2 us
(heartbeat timeout after the last heartbeat) after the owner died. Its first
pulse comes after the stages' ready delay (10 us in the testbench model), the
phase manager's period decision for the woken phases and the sequencer's
decision, which adds no sample average. The output falls by about I t / C in
that time (16 mV per us at 48 A, 0.33 mV per us at 1 A), so at 12 A and above
the new owner ramps from the measured output.

The takeover tests report the time from the death to the first pulse of the
new owner, the lowest output after the death against the target (the dip),
and the time from the death until the output stays within +-1 % of the target
for good (the recovery). These are measured results and not limits. The
figures below come from ``make test``, with the reset ``XS`` fields, in the
test named in each row (``death_to_claim_us``, ``death_to_first_pulse_us``,
``death_dip_mv`` and ``death_recovery_to_1pct_us`` in the test's log).
They move by a cycle or two of claim time, and the recovery by up to about
1 us, with the phase between the two clocks that the testbench draws, so a
change to the testbench alone can move them that much.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Test
     - Claim
     - First pulse
     - Dip
     - Recovery to +-1 %
   * - ``top_xs_death_1a``
     - 14.8 us
     - 27.6 us
     - 8.9 mV
     - 37.8 us
   * - ``top_xs_death_12a``
     - 14.7 us
     - 27.5 us
     - 109.4 mV
     - 52.0 us
   * - ``top_xs_death_48a``
     - 14.8 us
     - 27.6 us
     - 406.0 mV
     - 159.6 us
   * - ``top_xs_death_small`` (12 A)
     - 9.8 us
     - 22.5 us
     - 91.7 mV
     - 56.6 us

Registers
~~~~~~~~~

The timing fields are in ``XS`` (configuration register 23, see the register
part). Every time is counted in ``tb_all_tick_us`` pulses.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 60

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``release_periods``
     - [7:0]
     - 32
     - Periods from the OFFER's start to the release instant
   * - ``offer_timeout_us``
     - [15:8]
     - 20
     - Time the owner waits for an acknowledgement or an ACCEPT
   * - ``hb_timeout_us``
     - [23:16]
     - 19
     - Heartbeat timeout
   * - ``holdoff_us``
     - [31:24]
     - 7
     - Line released time before a claim

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Register
     - Field (bits)
     - Meaning
   * - ``XS_STATUS`` (0x038)
     - ``owner`` [0]
     - This controller drives (``own_all_drive``)
   * -
     - ``role`` [3:1]
     - This controller's role, coded as on the link
   * -
     - ``peer_alive`` [4]
     - A valid frame arrived within the heartbeat timeout
   * -
     - ``peer_role`` [7:5]
     - Role in the last valid frame
   * -
     - ``set_valid`` [8]
     - An adopted image is valid
   * -
     - ``cfg_mismatch`` [9]
     - Both configuration CRCs are valid and the peer's differs from this
       controller's
   * -
     - ``handover_result`` [12:10]
     - 0 none, 1 completed (this controller released), 2 taken over
       (this controller claimed as armed standby), 3 refused, 4 no
       acknowledgement or accept, 5 cancelled for a state change or
       at the drop limit, 6 taken over unplanned
   * -
     - ``ctrl_id`` [13]
     - The ``ctrl_id`` strap
   * -
     - ``tmr_count`` [19:16]
     - Disagreements of the unit's voted registers, saturating
   * - ``XS_ERRORS`` (0x610)
     - [7:0], [15:8], [23:16], [31:24]
     - Dropped frames with a CRC error, a framing error or cut, a bad length
       or type, and stray bytes outside a frame, each 8 bits saturating
   * - ``XS_COUNTS`` (0x614)
     - [15:0], [23:16], [31:24]
     - Good frames received (16 bits), sets adopted and takeovers (8 bits
       each), saturating

``CMD.clear_counters`` clears ``XS_ERRORS``, ``XS_COUNTS`` and
``tmr_count``.

Events
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Code
     - Raised when
     - Value
   * - XS_LINK
     - The peer was alive and no valid frame arrived for the heartbeat
       timeout
     - Last peer role
   * - OWNER
     - This controller became owner or released the drive
     - 1 claimed unplanned, 2 claimed as armed standby, 3 released in a
       handover, 4 handover cancelled or without accept, 5 handover refused
   * - CFG_MISMATCH
     - ``cfg_mismatch`` rises
     - The peer's CRC

Events raised in the same cycle are held and reported one per cycle, OWNER
first, then XS_LINK, then CFG_MISMATCH, so none is lost.

Interfaces between the unit and the others
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Signal
     - Dir
     - Meaning
   * - ``vloop_xs_state``, ``seq_xs_state``, ``pm_xs_state``,
       ``bal_xs_trim``, ``prot_xs_retry``, ``dpwm_xs_count``,
       ``scrub_xs_crc``, ``scrub_xs_crc_valid``
     - in
     - The owner's snapshot sources, taken in one idle cycle of the loop
   * - ``xs_all_mirror``
     - out
     - The adopted image (``xs_mirror_t``) with ``set_valid``, and the
       sticky retired mask (``retired``), valid with or without an image
   * - ``xs_all_ctrl``
     - out
     - ``standby`` (not owner), ``adopt`` (one cycle, an image was adopted),
       ``peer_frame`` (one cycle, a frame from a sender in OWNER or
       HANDING_OVER arrived while this controller does not send sets),
       ``set_start`` (with ``peer_frame``, the frame was a MIRROR part 0),
       ``takeover`` (one cycle, the claim is won and ``drive_oe`` rises in
       the next cycle),
       ``planned`` (with ``takeover``, from an armed standby),
       ``resume_ok`` (with ``takeover``, a valid image is in use)
   * - ``xs_dpwm_ctrl``
     - out
     - ``stop`` (start no new pulse), ``pending`` (a planned claim is
       pending, delay period starts until the gate opens), ``align`` (one
       cycle) with ``count`` (the master count to load), ``layout`` (not
       owner with a valid image) with the mirrored ``role`` and ``n_active``
       for the offset table
   * - ``own_all_drive``
     - out
     - Owner, claiming and line read asserted, which is ``drive_oe``
   * - ``own_all_drive_next``
     - out
     - The value that ``drive_oe`` takes at the next edge, for the DPWM's
       pin flops
   * - ``xs_prot_event``
     - out
     - Fault events
   * - ``xs_cfg_status``
     - out
     - The ``XS_STATUS``, ``XS_ERRORS`` and ``XS_COUNTS`` fields
   * - ``sync_all_drive_line``
     - in
     - The drive line through the top's voted synchronizer
   * - ``stage_xs_high``
     - in
     - Per channel, ``stage_pwm`` and ``stage_pwm_en`` both high (the
       high-side interval)
   * - ``dpwm_all_period_tick``
     - in
     - The owner's period start, high while the master count is 0
   * - ``cfg_xs_cfg``, ``cfg_xs_period``
     - in
     - The ``XS`` fields and the DPWM period (96 when set lower, as in the
       DPWM)

Reset
~~~~~

While ``rst_n`` is low ``drive_claim`` and ``drive_oe`` are low and ``xs_tx``
is high. After release a controller is LISTEN, so a reset of the owner drops
its drive, and the twin takes over by the unplanned rules. A reset of the
standby alone changes nothing for the owner except that the peer's STATUS
frames stop until it listens again.

A reset clears the channel roles with every other control state, RETIRED
included. With a live twin no retirement is lost. When the owner is reset,
the twin takes over with the mirrored roles and its sticky retired mask,
which keep RETIRED channels RETIRED, and the reset controller adopts the new owner's image as soon as it
is standby, so a later handover back carries them again. A reset of the
standby alone loses nothing, because it takes its roles from the image.

Retirements are lost from the roles when the controller that is reset has
no twin to take them from: a controller running alone, both controllers
reset together, or a new owner that claims without a valid image. It then
starts with the configured roles, so the host must write the failed phases
into the retire mask (``RETIRE``, see the phase manager part, Host retire
mask) and commit it before it enables the rail again. A masked channel is
RETIRED from the cycle after the mask reaches the phase manager and is never
biased or driven. Without the mask the controller wakes the faulted phase
with the others, and only its detectors or the rules for a waking phase
retire it again (see the phase manager and balance parts). A shorted phase
is found while it wakes, before its first pulse, and loses its bias at most
58 cycles after the takeover, and a spare then covers as after any
retirement. A stuck or open phase is driven until its detectors decide,
within the bound below. The
mask is not mirrored. Each controller
applies its own at a takeover on top of the image, whose RETIRED channels
are kept.

A phase that a new owner or a restarted controller wakes in this way, or
that a takeover wakes before the standby knew of its retirement (see
Retirements on the link), is retired again by the stuck and open counts,
which run only in regular periods of the channel (balance part, Phase fault
detectors). We bound the time from the channel's first high-side pulse after
the takeover or restart to the first cycle in which its role reads RETIRED,
which is also the first cycle with its bias low. The count cannot start
before the latest of these events, which we call S:

* the channel's first pulse,
* the end of the diode emulation of an up-ramp, the first cycle with
  ``seq_all_ctrl.diode_emul`` low after it was high. Only a start through
  PREBIAS below the target has one (a lone restart, or a takeover without a
  valid image). A ramp from the measured output runs in CCM and has none,
* the end of a join ramp, the first cycle in which the channel is ACTIVE,
  when the channel joins a running rail as a spare,
* for an open phase, the tick that ends the last period in which the other
  ACTIVE phases were not loaded (their samples of the period averaged below
  ``open_current``), or in which the channel's duty word was below
  ``open_duty`` in some cycle.

The count reaches n (``stuck_periods`` or ``open_periods``, 0 counting as 1)
at the n-th tick after the period that holds S, which is at most
(n + 1) P - 1 cycles after S for a period of P cycles. The pending fault is
released at the end of the channel's next high-side interval, or at the next
tick when the channel has none, so at most P + ``on_max`` + 1 cycles after
that tick (``on_max`` as in the DPWM part, and one count of dither). The role
reads RETIRED two cycles after the release. The channel is therefore RETIRED
at most

   (n + 2) P + ``on_max`` + 2 cycles

after S. Every period in between that a transient override touches holds the
count and adds P. A period that is not regular for another reason (pulse
skipping, a shed of the channel) clears the count, and S moves to its tick.

.. list-table::
   :header-rows: 1
   :widths: 30 14 28 28

   * - Fault
     - n
     - Bound after S
     - With P = 192, ``on_max`` = 182
   * - Stuck sensor (frozen)
     - 4
     - 6 P + ``on_max`` + 2
     - 1,336 cycles (16.7 us)
   * - Open phase, or a sensor stuck within ``open_band``
     - 8
     - 10 P + ``on_max`` + 2
     - 2,104 cycles (26.3 us)

Counted from the first pulse, S adds the following, and here the load
enters.

* An up-ramp in diode emulation lasts ``ramp_div`` (V_target - V_start)
  cycles, with the voltages in millivolts, and the first pulse comes after
  its start. V_start is the sensed output at the restart, so it depends on
  how far the output fell while the controller was reset and the stages
  woke, that is on the load, the output capacitance and the stages' ready
  delay, which this specification does not give. A restart from 0 V to
  800 mV with the reset ``ramp_div`` of 100 adds 80,000 cycles (1 ms).
* A join ramp adds ceil((u - d) / ``join_rate``) + 1 periods, with u the
  common duty and d the pre-bias duty (4 periods in the example of the phase
  manager part, Join ramp). u - d grows with the load.
* An open phase is found only while the other ACTIVE phases average at
  least ``open_current`` and its own duty word stays at ``open_duty`` or
  above. Below that load it is not found at all. Above it, the loop's
  recovery from a ramp can still take the others' share below
  ``open_current``, and a ramp from the measured output that backs off near
  the overcurrent limit can take the duty below ``open_duty``, each for some
  periods. How long that lasts depends on the load and the loop, and this
  specification gives no figure for it.

The two-controller tests measure on the shared stage pins, in cycles of
12.5 ns, from the first high-side interval of the channel driven by the new
owner to the first cycle with its bias low. They take S from the same pins
and from the new owner's ``dpwm_all_period_tick``,
``seq_all_ctrl.diode_emul``, ``trans_all_ctrl``, ``pm_all_role``,
``dpwm_all_chan_duty`` and current samples, with the loaded condition
computed by the testbench from the samples as the balance part defines it.
Apart from the first pulse, only events at least n P + 4 cycles before the
retirement count toward S, because the deciding tick comes at least n
periods after S and at least four cycles before the retirement. The bound is
applied with no tolerance.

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
       holdoff, claim arbitration at tick level, planned handover with the
       set and its acknowledgement, offer and accept, a drop at any tick up
       to the drop limit or a cancel, the armed standby's disarm, the old
       owner's reclaim after its drop, either controller dying or powering
       up at any moment. The drop limit is taken from the owner's
       configuration at the acknowledgement and carried in the OFFER, and a
       commit that changes it can come on either controller at any moment.
       A frame that a state does not expect is an error, and so is a disarm
       after the drop.
     - At most one controller drives. Drive only while claiming and owning.
       A dead controller releases its pins. From every state a live
       controller can come to drive. Every handover can complete or fall back.
   * - ``model/claim.m``
     - Two controllers on clocks of the same frequency, with an edge order
       that may change in any cycle, the unit's cycle timing (registered
       claim, two-flop synchronizers, pulse, drain, window and confirm), a
       line that delays each direction and the rise of a release, late
       samples as described below, a claim started at any edge, and an owner
       that dies.
     - At most one controller drives. At most one controller wins a race.
       Every race ends with an owner, and a controller backs off only on
       the other's claim.
   * - ``model/retire.m``
     - One owner sending RETIRE copies, MIRROR parts of three-part sets and
       STATUS frames, each with its retired mask, over a link that loses up
       to three frames, two channels that retire (three times in a run) and
       are cleared by the host (twice) at any moment, loop-idle cycles at
       any moment, and a standby that stages parts, adopts sets, takes
       RETIRE copies by number and is reset at any moment.
     - A channel that the owner has kept retired since a frame showing it
       reached the standby is in the standby's sticky mask. No set whose
       snapshot predates a retirement that a RETIRE told the standby of is
       adopted.

The retirement model leaves out time (each rule fires one frame or one
event), the roles other than the retired mask, the image's other fields and
the owner's death, which ends its frames without changing the standby's
state. The models leave out the frame contents (mirror data, CRC, sequence numbers),
more than one frame in flight per direction, the rail state (hiccup and
latch-off do not change the protocol), and single upsets, which the voted
synchronizers and the consecutive-sample rule handle. The heartbeat timeout,
holdoff and pulse values of the ownership model are the smallest at which the
requests collide. The drop limit L is 1 to 3 ticks after the release
instant, the armed standby disarms L + 2 ticks after it and the reclaim wait
is L + 3 ticks, which keeps the order of the unit's L, L + 21 and L + 77
cycles. The set number is one bit, which is enough because a new request
needs a set acknowledged by a STANDBY controller. A commit is one event that
changes the limit, and the model leaves out the pulses at a cancel, which
the DPWM testbench checks.

The claim model counts the holdoff in cycles and lets it run out after one
released read, which allows more claim starts than the microsecond holdoff
does. The order of the two clocks' edges may change twice in a run. At 1,000
ppm the edges pass each other once every 1,000 cycles, so a race of about 50
cycles sometimes holds a change, and at a smaller difference the edges can
stay close for a whole race. The claim of each controller reaches the other
pad after a lag of its own edges, which a run takes from a base b or b + 1
for each direction, and which stands for a delay from b to b + 1 cycles at
any phase. When the edge order changes, the lag that the new first
controller reads may fall by one and the other rise by one, as they do when
the delay is not whole cycles, and one more step of a lag in a run stands
for the phase passing the fraction of the delay. At each pad a release of
the line reads asserted for the rest of the 8 cycles, or not at all, the
controller's own release included. A first flop may take the level from
before the latest arrival at its pad (a late sample), at any edge, and may
read a release as asserted once more. A late sample and a slower rise only
make an edge look later. ``make model`` runs the model at every base from 0
to 7 in both directions alike and at bases 0 and 7 apart, and runs as
variants that must fail the values that hold only without a delay, a pulse
of 19, a drain of 10 and a release that reaches the other pad 2 cycles
before the assertion would. The model also leaves out the pad failure and
the owner's consecutive-sample rule.

.. list-table::
   :header-rows: 1
   :widths: 24 38 18 20

   * - Run of ``make model``
     - Values
     - Must
     - Result
   * - ``claim``, ``claim_lag1`` to ``claim_lag7``
     - ID 0 pulse 20, drain 11, lags from 0 to 8 alike in both directions
     - pass
     - pass, 0.96 to 1.39 million states, 35 to 165 s each
   * - ``claim_lag0_7``, ``claim_lag7_0``
     - lags 0 or 1 one way, 7 or 8 the other
     - pass
     - pass, 1.16 and 1.44 million states, 35 and 36 s
   * - ``claim_old_values``
     - ID 0 pulse 10, drain 3, lags 5 or 6
     - find two winners
     - two winners
   * - ``claim_pulse19``
     - ID 0 pulse 19, lags 3 or 4
     - find two winners
     - two winners
   * - ``claim_drain10``
     - drain 10, lags 0 or 1 and a rise of 7 or 8
     - fail the liveness
     - liveness violated
   * - ``claim_skew2``
     - a release that reaches the other pad 2 cycles before the assertion
       would, lags 7 or 8
     - find two winners
     - two winners
   * - ``ownership``
     - drop limit 1 to 3 ticks, disarm L + 2, reclaim wait L + 3
     - pass
     - pass, 483,750 states, 18 s
   * - ``ownership_drop_late``
     - disarm at L
     - find a disarm after the drop
     - disarm after the drop
   * - ``ownership_own_limit``
     - the standby disarms on its own live limit
     - find a disarm after the drop
     - disarm after the drop
   * - ``ownership_withdraw_disarm``
     - a commit on the armed standby disarms it at once
     - find a disarm after the drop
     - disarm after the drop
   * - ``retire``
     - the rules of Retirements on the link
     - pass
     - pass, 1,877,921 states, under 1 min
   * - ``retire_no_discard``
     - a new RETIRE leaves a partial set
     - find a stale set adopted
     - stale set adopted
   * - ``retire_no_since``
     - an adoption keeps only the set's own retired channels
     - find a told channel missing from the mask
     - channel missing
   * - ``retire_keep_snapshot``
     - a retirement between sets keeps the held snapshot
     - find a stale set adopted
     - stale set adopted

Test cases for the redundancy unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample of the models is a directed test:

* Claim races over a delayed line, in the two-controller unit testbench,
  with either controller released first by 0 to 16 cycles: 100 ns both ways
  with the clocks 400 ppm apart (``xs_core_claim_race_delay100``), in phase
  (``_same_clock``) and half a cycle apart (``_half_cycle``), 100 ns one way
  and none the other (``_from0``, ``_from1``), and 68.75 ns half a cycle
  apart (``xs_core_claim_race_delay69``). Exactly one controller must own
  after each race and keep the drive.
* Claim race with ID 1 starting three edges after ID 0 and the pulse
  difference one cycle short of the rule. The test uses the shipped pulse
  lengths and expects exactly one winner.
* Claim race with both controllers starting on the same edge.
* Lost token accept: the owner must stay owner and the standby must disarm on
  the next heartbeat.
* Owner death while the standby is armed: the standby claims after the line
  reads released for the confirm count, with no arbitration pulse.
* Claim race with ID 1 four edges behind ID 0 and a late sample of ID 0's
  claim at ID 1's first flops (``top_xs_race_id1_late_sample``). ID 1 must
  start its claim 4 cycles after ID 0 and back off, and ID 0 must win.
* Planned handover with the reset XS fields at P = 192 and 255
  (``xs_core_handover_peer_alive_p192``, ``_p255``). The standby's
  ``peer_alive`` must stay high from the OFFER to the drop, and neither
  controller may log XS_LINK.
* Planned handover at the largest dead time of 15, in steady state at 12 A
  (``top_xs_drop_limit_steady``) and with a load step to 48 A 1.5 us before
  the release instant (``top_xs_drop_limit_step``). Both must drop within
  the drop limit L of the owner's fields with a drive gap of at most 10
  cycles, because a latched on-time never exceeds ``on_max``. Either test
  judges the drop against the on-time latched at the release instant, with
  2 cycles of margin for the frame timing that gives the release instant.
* The armed standby reset right after its claim
  (``top_xs_reset_claim_planned``): the old owner must start its reclaim
  pulse W cycles after its drop.
* Commits during a handover in the two-controller unit testbench: ``min_off``
  on the armed standby 12 periods before the release instant, which the
  owner must cancel (``xs_core_standby_commit_early``), ``min_off`` 2 periods
  and the period 3 periods before it, which must complete with a drive gap
  of at most 11 cycles (``xs_core_standby_min_off_late``,
  ``xs_core_standby_period_commit``), and ``min_off`` on the owner in its
  stop, which must cancel (``xs_core_owner_commit_stop``). The drop limit
  itself is checked one cycle inside and at L (``xs_core_drop_limit_inside``,
  ``xs_core_drop_limit_at``), and the held starts at a cancel in the DPWM
  testbench (``dpwm_stop_cancel``, ``dpwm_stop_cancel_small``).
* Upsets on the armed standby's planned-claim path at a planned handover
  at 12 A (``top_xs_upset_planned_strobe``, ``_takeover``,
  ``_takeover_late``, ``_hold``, ``_due`` and ``_align``): one copy of the
  ownership state in the cycle before the takeover strobe and in its cycle,
  one copy of the registered strobe in its cycle and 1,000 cycles into the
  new owner's drive, one copy of the first-drive hold in each of its
  cycles, one copy of a channel's due start while the claim is pending,
  and one copy of the alignment count at every alignment and of the master
  count when the claim turns pending and at the strobe. One controller
  drives throughout, the old owner does not reclaim, every high-side width
  lies between ``min_on`` and ``on_max`` and every off-time between
  ``min_off_eff`` and 1.5 periods, with one count of margin, over the 30 us
  around the drop, and ``tmr_count`` rises by the disagreements of the
  unit's own registers. A lost pulse would leave an off-time of about two
  periods. In ``_takeover_late`` ``XS_COUNTS`` must still show one
  takeover.

The link layer has a unit testbench with a transmitter and a receiver on
clocks of their own. Besides clean, corrupted, cut and glitched frames and
resets it flips single copies of the voted registers, and one test
(``xs_link_frame_upset``) flips single copies of the stored header and
payload of 300 frames between the store and the strobe, all of which must
arrive as sent.

The state mirror has a unit testbench (dv/unit/xs_mirror) with an owner and a
standby instance joined by a link model that drops, swaps and repeats frames
and slips in frames of other types and roles. The testbench packs the image
from its own copy of the table above, keeps every snapshot that the owner
should have taken (the live state of the last idle cycle before part 0), and
checks every part sent against it. Its model of the receiving rule predicts
each adoption to the cycle, and every adopted image must equal the snapshot
of the one set whose five parts completed it. In every test it also predicts
``mirror_peer_frame`` and ``mirror_set_start`` from the frames it delivers.
The x0 marks themselves are tested in the voltage-loop testbench
(``vloop_xs_mark``).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``xs_mirror_clean``
     - 80 sets on a clean link, and no part without an idle cycle
   * - ``xs_mirror_link``
     - Drops, swaps, repeats and foreign frames on 300 sets
   * - ``xs_mirror_roles``
     - The standby ignores frames while it sends itself
   * - ``xs_mirror_parity``
     - Snapshot upsets in a set and before part 0, staging upsets, adopted
       image upsets
   * - ``xs_mirror_keep``
     - Kept fields frozen while ``own_mirror_keep`` is high, a change of
       demand, mode and role seen by ``mirror_own_same``
   * - ``xs_mirror_age``
     - ``set_valid`` drops 350 us after the last adoption and returns with
       the next set
   * - ``xs_mirror_upset``
     - One-bit upsets in one copy of each voted register, all flagged, no
       change
   * - ``xs_mirror_random_1``, ``_2``
     - Random link faults, upsets, pauses of the owner and idle rates
   * - ``xs_mirror_retire_1``, ``_2``
     - Frequent retirements and clears on a lossy link, with the standby
       sending sets now and then

The mirror testbench also models the retirement rules. It predicts, in every
cycle, when a RETIRE is due and checks its payload against the live state,
appends the owner's mask to every frame it passes on, and keeps its own
sticky mask, masks since part 0 and retirement number, so that the adopted
image it expects carries the RETIRE's replaced fields, the sticky mask and
the demand that the mask adds.
Retirements come and go rarely in the other tests, so that sets still
complete.

The two-controller testbench of the unit (dv/unit/xs_core) checks the bounds
of Retirements on the link with the real link between two units. Its
testbench stands in for the owner's phase manager: a channel retires, a spare
wakes, ``n_active`` falls and the demand rises in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``xs_core_retire``, ``_m300``
     - Eight retirements spread over the parts of a set and the frame
       timing. The mask and the roles must reach the standby within 2,110
       cycles, hold through at least two adoptions, and leave the sticky
       mask only at an adoption within two set times and a frame of the
       host clear
   * - ``xs_core_retire_lost_retire``
     - The same with the first RETIRE lost: the mask within 3,250 cycles,
       the roles within 4,230
   * - ``xs_core_retire_lost_part``
     - The same with the part after the first RETIRE lost
   * - ``xs_core_retire_death``, ``_death_lost``, ``_owner_reset``
     - The owner dies (or is reset) after the bound, with and without the
       first RETIRE lost. In the takeover cycle the new owner's image shows
       the channel RETIRED and the spare WAKING
   * - ``xs_core_retire_death_mask_only``
     - Both RETIRE copies lost, and the owner dies once the mask has come
       with a later frame. In the takeover cycle the channel is in the mask
       and the demand shown is 1 for its spare
   * - ``xs_core_retire_standby_reset_death``
     - The standby is reset, the owner retires a channel 5 us after the
       release and dies after the bound. The new owner has no image and
       holds the channel in its mask
   * - ``xs_core_retire_standby_reset``
     - Twelve resets of the standby at spread moments with a retired channel
       on the owner. The mask is back within 3,400 cycles of each release
   * - ``xs_core_retire_twice``
     - Two retirements a set apart. ``set_valid`` stays high
   * - ``xs_core_retire_handover_death``
     - A planned handover with a retired channel on the old owner, and the
       new owner dies 5 us later. The old owner takes the drive back with
       the channel in its mask
   * - ``pm_xs_retired_large``, ``_small``
     - The phase manager makes every channel in ``xs_all_mirror.retired``
       RETIRED at a takeover without an image, at a planned takeover whose
       image shows it ACTIVE, and with the rail off
