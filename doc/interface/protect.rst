Protection
----------

Protection (``tk_protect``) compares every filtered sample, the total current
and each stage temperature with its limit, and owns the response to a fault.
It holds the low side on for an overvoltage, retires an overheated stage
through the phase manager, and otherwise shuts the rail down with a hiccup
that the sequencer carries out. Consecutive hiccups are counted, and after
the retry limit the rail latches off until the host clears it. Every fault
event of the controller passes through protection, which writes the events
one per cycle into the fault log and keeps the sticky fault status and the
interrupt.

All outputs are registered. A condition seen in cycle t shows on the outputs
in cycle t + 1.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg_prot_cfg``
     - in
     - ``ov_mv``, ``uv_mv``, ``uv_count``, ``ov_hold_us``,
       ``oc_total_limit``, ``oc_total_count``, ``ot_limit``, ``ot_count``,
       ``retry_limit``, ``retry_clear_ms``, ``irq_mask``
   * - ``cfg_all_cmd``
     - in
     - Uses ``clear_latch``, ``clear_counters`` and ``fault_clear``
   * - ``tb_all_tick_us``, ``tb_all_timestamp``
     - in
     - Microsecond pulse and the 32-bit microsecond count
   * - ``vloop_all_err_s2``
     - in
     - Filtered sample ``{valid, seed, err}``
   * - ``seq_all_ctrl``
     - in
     - Uses ``state``, ``ramping`` and ``start_fail``
   * - ``seq_all_status``
     - in
     - Uses ``ref_mv`` and ``pgood``
   * - ``bal_all_itotal``, ``bal_all_temp``
     - in
     - Total current (50 mA per LSB) and the latest temperature per stage
   * - ``bal_prot_event[N]``, ``pm_prot_event``, ``cfg_prot_event``,
       ``scrub_prot_event``, ``xs_prot_event``
     - in
     - Fault events of the other units, one-cycle valid
   * - ``pm_prot_last_phase``, ``pm_all_role``
     - in
     - The rail is down to its last phase, and the role of each channel
   * - ``dpwm_all_switching``
     - in
     - Channels that produced a pulse in this or the previous period
   * - ``xs_all_ctrl``, ``xs_all_mirror``
     - in
     - Takeover and the mirrored retry count (see `Fault response`_)
   * - ``cfg_prot_log_rd``
     - in
     - Host read of a log word, ``{valid, slot, word}``, held until answered
   * - ``prot_cfg_log_rsp``
     - out
     - ``{ready, data}``, the answer to a host read, ``ready`` for one cycle
   * - ``scrub_prot_req``, ``scrub_prot_addr``
     - in
     - Scrub step request and its log slot
   * - ``prot_scrub_rsp``
     - out
     - Scrub step response, two cycles after the request
   * - ``prot_all_ctrl``
     - out
     - ``shutdown`` and ``ov_hold`` levels, ``hiccup`` and ``latch`` pulses
   * - ``prot_pm_phase_fault[N]``
     - out
     - One-cycle pulse that retires a stage for overtemperature
   * - ``prot_cfg_status``
     - out
     - ``log`` (write pointer, count, overflow count), ``lost`` (lost
       event count per source), ``retry_count``, ``latched``, ``ov_hold``,
       ``fault_sticky``, ``fault_raw``, ``timestamp``
   * - ``prot_xs_retry``
     - out
     - The voted retry count, for the state mirror
   * - ``irq``
     - out
     - Interrupt level
   * - ``prot_scrub_tmr_err``
     - out
     - OR of the disagreement flags of the voted registers, registered

Detection
~~~~~~~~~

The output voltage of a sample is ``vout = ref_mv - 2 * err`` in millivolts,
computed with the sequencer's current reference. The rail is active in
PREBIAS, RAMP, REGULATE and STOP. No check runs while ``shutdown`` is high, and
a count restarts from zero whenever its check is not armed or its condition
fails. A count of 0 acts as 1.

.. list-table::
   :header-rows: 1
   :widths: 14 30 22 34

   * - Fault
     - Condition
     - Armed
     - Detected
   * - OV
     - ``vout > ov_mv``
     - Rail active, no OV hold
     - On the 2nd sample in a row (see `OV discharge`_ for the case with
       nothing switching)
   * - UV
     - ``vout < uv_mv``
     - REGULATE with ``ramping`` low
     - On the ``uv_count``-th sample in a row
   * - OC_TOTAL
     - ``itotal > oc_total_limit`` (signed)
     - Rail active
     - On the ``oc_total_count``-th sample in a row
   * - OT
     - ``temp[k] > ot_limit``
     - Rail active, role WAKING, JOINING, ACTIVE or SHED
     - On the ``ot_count``-th ``tb_all_tick_us`` pulse in a row
   * - STORE_DED
     - ``cfg_prot_event`` or ``scrub_prot_event`` with code STORE_DED,
       value[15:14] = STORE_COEF and value[13] = 1
     - Rail active
     - At once
   * - Start time-out
     - ``seq_all_ctrl.start_fail`` (PREBIAS took ``prebias_max_us``)
     - Rail active
     - At once

Total current is checked at the sample rate. The temperature is checked once
per microsecond, which is the rate of the stage temperature samples.

Fault response
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Fault
     - Response
   * - OV, a channel switching
     - ``ov_hold`` rises. It ends at the first sample with ``vout`` below
       ``ref_mv``, or when ``ov_hold_us`` microsecond pulses have been
       counted since it rose, and either way a hiccup is requested. It also
       ends, with no hiccup, when the rail leaves the active states
   * - OV, no channel switching
     - With a channel ACTIVE or JOINING, the same hold runs as a discharge
       (see `OV discharge`_), and its hiccup request comes with a START_FAIL
       event. With none, a hiccup is requested at once and a START_FAIL
       event is raised with the OV event
   * - UV, OC_TOTAL
     - Hiccup requested
   * - OT
     - ``prot_pm_phase_fault[k]`` pulses, or a hiccup is requested when
       ``pm_prot_last_phase`` is high (then no phase fault)
   * - STORE_DED in the active bank
     - Hiccup requested. A double error anywhere else is only logged
   * - Start time-out
     - A hiccup is requested at once and a START_FAIL event is raised with
       ``vout_sensed`` of the sequencer's status as its value

OV discharge
~~~~~~~~~~~~

An output that is left above ``ov_mv`` with nothing switching, such as a
pre-bias above the threshold or an output parked there by an overvoltage
at no load, must be discharged before a start can succeed. Protection does
it through the low sides, the same way as the hold while switching.

When ``dpwm_all_switching`` is zero in PREBIAS, OV detection waits while
any channel's role is WAKING, so that the stages that a start wakes can take
part. In the other active states it never waits. The
count goes on meanwhile, and OV is detected in the first cycle with no
WAKING channel if the latest two samples were above ``ov_mv``, without
waiting for a new sample. A stage that never raises ready is retired by the
phase manager's ``ready_timeout_us``, and the PREBIAS time limit of the
sequencer bounds the wait as a whole. If a channel is then ACTIVE or JOINING,
``ov_hold`` rises. The DPWM turns on the low side of every ACTIVE or JOINING
channel whose gate is open (role, ready, bias and drive ownership), whether
it switches or not, so a retired, unpowered or unready stage is never
driven. Each channel is tri-stated for the rest of its period when its
current passes the negative limit (``OCP.neg_limit``) and turned on again at
its next period start. The sequencer stays in PREBIAS while ``ov_hold`` is
high.

The discharge ends as the hold does: at the first sample with ``vout``
below ``ref_mv``, which is 512 mV in PREBIAS, or after ``ov_hold_us``
microsecond pulses. Either way a hiccup is requested together with a
START_FAIL event that carries ``vout``, so the discharge counts as one
failed start, and the restart after the hiccup delay begins from the
discharged output. It also ends, with no request, when the rail leaves the
active states. With no ACTIVE or JOINING channel left once nothing wakes, the
start fails at once as before.

For example, a start into 950 mV at no load with the reset settings wakes
the six phases, discharges the output for the full 50 us to about 550 mV,
counts one retry and reaches power-good about 1.1 ms after the hiccup. An
overvoltage in regulation that leaves the output parked above ``ov_mv``
costs two retries: the hiccup of the overvoltage and the discharge in the
following start.

A request is answered with a ``hiccup`` pulse while the retry count is below
``retry_limit``, and the count rises by one (saturating at 15). When the count
has reached ``retry_limit`` the request is answered with a ``latch`` pulse
instead, and ``latched`` rises. Either pulse raises ``shutdown``, which
tri-states every phase at once. Each hiccup raises a HICCUP event with the new
count as its value, and each latch a LATCHED event with the count. With the
reset ``retry_limit`` of 3, three hiccups are followed by a latch-off on the
fourth request.

``shutdown`` stays high until the sequencer has shown HICCUP or LATCHED and
then left it, which is when it enters PREBIAS after the hiccup delay or OFF
after ``clear_latch``. While ``shutdown`` is high no new request is made.

``clear_latch`` clears ``latched`` and the retry count. A request in the same
cycle is then treated as the first of a new series. The retry count is also
cleared once ``pgood`` has been high without a break for ``retry_clear_ms``
milliseconds, counted as 1,000 microsecond pulses each. A hiccup request in
that cycle wins over the clearing.

A controller that takes over the drive continues the owner's series. In the
cycle of ``xs_all_ctrl.takeover`` with ``resume_ok`` the count is replaced by
``xs_all_mirror.retry`` before the rules above apply, so a request in that
cycle is decided against the mirrored count, and a mirrored count at or above
``retry_limit`` latches at the next request. When the image shows the
sequencer in LATCHED, ``latched`` and ``shutdown`` rise at the takeover as
the sequencer enters LATCHED, with no new event, and ``clear_latch`` ends
them as after any latch-off.

Event path
~~~~~~~~~~

Every event source has one slot, a pending flag with the held event. The
sources, in drain order, are these.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Order
     - Source
     - Codes
   * - 0 to 2
     - Own detectors
     - OV, UV, OC_TOTAL
   * - 3 to N + 2
     - Own OT detector of stage 0 to N - 1
     - OT, channel k, value the temperature
   * - N + 3 to N + 5
     - Own fault response
     - HICCUP, LATCHED, START_FAIL
   * - N + 6 to 2N + 5
     - ``bal_prot_event[0]`` to ``[N-1]``
     - As raised (OC_PHASE, NEG_CURRENT and others)
   * - 2N + 6
     - ``pm_prot_event``
     - As raised
   * - 2N + 7
     - ``cfg_prot_event``
     - As raised
   * - 2N + 8
     - The fault log itself
     - STORE_DED of a log word (see `Fault log`_)
   * - 2N + 9
     - ``scrub_prot_event``
     - As raised
   * - 2N + 10
     - ``xs_prot_event``
     - As raised (cross-strap unit)

Own events carry channel 15 unless the table gives one. OV, UV and START_FAIL
carry ``vout`` (for a start time-out ``vout_sensed``) and OC_TOTAL carries
``itotal``, sign-extended to 16 bits.

In each cycle the lowest-numbered pending slot is drained, except in a cycle in
which the fault log holds a host read back (see `Fault log`_). Its event is written
to the log port in the next cycle, with ``tb_all_timestamp`` of the draining
cycle, and sets bit ``code`` of the sticky status. An event raised in a cycle
fills its slot if the slot is empty or is being drained in that cycle. A burst
with one event from every source (2N + 11 events) therefore drains in 2N + 11
consecutive cycles with nothing lost when no host read comes in between, and
an event waits at most as many cycles as there are pending slots ahead of it
and host reads held back, when its source raises no second event meanwhile.

If the slot still holds an event that is not drained in that cycle, the new
event cannot be stored. The held one is kept and the lost count of that
source rises by one. Every source has its own 3-bit lost count, which
saturates at 7 and is cleared by ``CMD.clear_counters`` (a lost event in the
cycle of the clear counts after the clear, so it reads 1). The host reads the
counts at 0x604 to 0x60C (see `Fault log`_), so a count of 7 means seven or
more lost events. A lost event does not set LOG_OVERFLOW, which means only
that the log itself was full. For example, when balance channel 3 raises an
event in each of three cycles while slots ahead of it are pending, the first
is logged and the lost count of source N + 9 reads 2.

The log write port is the registered group ``log_wr_valid_q`` and
``log_wr_entry_q`` (a ``log_entry_t``) inside the unit, which the testbench
reads through hierarchy. The entry is stored in the fault log in the cycle
after the drain.

Status and interrupt
~~~~~~~~~~~~~~~~~~~~

``fault_sticky`` is FAULT_STATUS. A bit is set by a drained event of its code
and cleared by the matching ``fault_clear`` bit. A set in the same cycle as
its clear wins, so no event is missed by a clear. ``irq`` is high while any
bit of ``fault_sticky & irq_mask[20:0]`` is set, and follows the sticky bits
in the same cycle.

``fault_raw`` shows live conditions: OV and UV of the latest sample, OC_TOTAL
of the current total, OT when any stage is above ``ot_limit``, HICCUP while
the sequencer is in HICCUP and LATCHED while ``latched`` is high. Its other
bits are 0. ``timestamp`` is ``tb_all_timestamp`` registered.

Fault log
~~~~~~~~~

The fault log (``tk_protect_log``) keeps the last ``LOG_DEPTH`` drained
events, 64 in the large build and 16 in the small one. Each entry is a
``log_entry_t`` (timestamp, code, channel and value, 57 bits) stored as a
64-bit SECDED word in ``tk_ram_1p``. The large build's 4,096 bits sit in one
SG13G2 SRAM macro and the small build's 1,024 bits in flops (see the library
part). The write pointer, the fill count and the overflow count sit
in one voted register.

The buffer is circular. An entry goes to slot ``wr_ptr`` and the pointer
moves on by one, wrapping at ``LOG_DEPTH``. The count rises with each write
until it reaches ``LOG_DEPTH``. A write to a full log overwrites the oldest
entry, raises the overflow count (16 bits, saturating) and sets the
LOG_OVERFLOW sticky bit. The newest entry is in slot ``wr_ptr - 1`` and the
oldest in slot ``(wr_ptr - count) mod LOG_DEPTH``. For example, after 70
writes to a 64-entry log ``wr_ptr`` is 6, ``count`` is 64, the overflow count
is 6, and the oldest entry (the seventh written) is in slot 6.

The host reads the log through the configuration unit:

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Address
     - Name
     - Contents
   * - 0x400 + 8 i
     - slot i, word 0
     - Timestamp in microseconds (``tb_all_timestamp`` of the draining cycle)
   * - 0x404 + 8 i
     - slot i, word 1
     - [31] the stored word has a double error, [24:20] code, [19:16]
       channel, [15:0] value. Other bits read 0.
   * - 0x600
     - ``LOG_STATUS``
     - [7:0] ``wr_ptr``, [15:8] ``count``, [31:16] overflow count
   * - 0x604 + 4 w
     - ``LOST_EVENTS`` w
     - Lost event counts of sources 10 w to 10 w + 9, w = 0 to 2. The
       count of source 10 w + f is in bits [3 f + 2 : 3 f], and a source
       that does not exist in the build reads 0.

Slot i exists for i below ``LOG_DEPTH``. In the small build the slots from
0x480 to 0x5FC answer PSLVERR, as do 0x618 to 0x6FC and every write to the
log window. A slot that holds no entry reads zero in both words. A single
error is corrected on every read. ``LOG_STATUS`` is taken from
``prot_cfg_status.log``, which follows a write two cycles later.

The RAM has one port, shared in this order in every cycle:

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Order
     - Access
     - Rule
   * - 1
     - Log write
     - Never waits. It takes the port in the cycle after the drain.
   * - 2
     - Host read
     - Issued in the first cycle of a pending request (``cfg_prot_log_rd``)
       without a log write. The answer (``ready`` high for one cycle with
       ``data``) follows two cycles after the RAM read. A request that
       finds the port taken by a log write holds the drain back for that
       cycle, so the next cycle is free for it.
   * - 3
     - Scrub step
     - Uses only cycles that neither a log write nor a host read takes
       (below).
   * - 4
     - Clearing write
     - After a reset only (below). Uses only cycles that no other access
       takes, and no cycle in which a scrub step is in its second cycle.

A host read on a free port therefore completes with three wait states:
decided in cycle S, requested in S + 1, read in S + 1, answered in S + 3 and
``pready`` in S + 4. A log write in S + 1 delays the RAM read to S + 2, and
the drain is held back in S + 1 so that no write comes in S + 2. A host read
of the log therefore has three or four wait states however many events are
pending, and a stream of log writes loses one cycle to it.

A scrub step names a slot with ``scrub_prot_req`` and ``scrub_prot_addr`` in
cycle t and holds the port for t and t + 1:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Response in cycle t + 2
   * - The slot is at or above ``LOG_DEPTH``, or it holds no entry and the
       clearing walk has not passed it
     - ``done``, no access
   * - A log write or a host read issues in t, or the previous step is in
       its second cycle
     - ``dropped``, no access
   * - The word is read in t, and a log write or a host read issues in t + 1
     - ``dropped``, nothing written back
   * - The slot holds an entry, the word is read in t and t + 1 is free
     - ``done``. The corrected word is written back re-encoded at the end of
       t + 1. A word with a double error is written back as it was read, so
       it is left as it was. ``corrected`` or ``uncorrectable`` tell what was
       found.
   * - The slot holds no entry, the word is read in t and t + 1 is free
     - ``done``. A word with a single error is written back corrected, and
       a word with a double error is replaced by the empty word (the
       all-zero entry, encoded). Either way ``corrected`` is high, and
       ``uncorrectable`` is never set.

Empty slots are scrubbed like the others once the clearing walk (below) has
passed them, so an upset in one is repaired within one scrub pass and counted
in the scrub engine's ``corrected`` count. An empty slot has no entry to lose,
so a double error there is repaired by the empty word rather than reported
as a fault.

``data`` is always zero in the log's response. A double error found by a host
read or by a scrub step of a slot that holds an entry raises
``FLT_STORE_DED`` from the log (source 2N + 8),
channel 15, value [15:14] ``STORE_LOG`` (2), [13:6] zero, [5:0] the slot. The
event is raised in the cycle of the answer. The word keeps its double error
until a new entry overwrites it, and the host sees it through word 1 bit 31.
The scrub engine also raises its own event for a step that it finds
uncorrectable (see the library part).

A reset empties the log: pointer, count and overflow count return to zero. A
host read or a scrub step in flight is lost with the reset. The RAM has no
reset, so after a reset the log walks over the slots from slot 0 upward and
writes the empty word into each slot that holds no entry, one slot in each
cycle that the port order leaves to it. A slot that already holds a new entry
is passed over. The walk position and its done flag are voted with the
pointers. With no other traffic the walk takes ``LOG_DEPTH`` cycles, and
afterwards every word of the RAM is a valid code word.

Voted state and reset
~~~~~~~~~~~~~~~~~~~~~

The flags ``shutdown``, ``latched``, ``ov_hold`` and its discharge flag, the shutdown release
flag, the retry count, the OV sample count, the UV and OC counts, the OV hold
timer, the retry-clear timers and each stage's OT count are held in
``tk_tmr_reg`` instances that reload every cycle. So are the pending flag,
code and channel of every event slot (``u_slot_reg``), the lost counts
(``u_lost_reg``) and the sticky bits (``u_sticky_reg``), because an upset in
any of them would lose, invent or misfile an event, or raise or drop a
status bit and the interrupt with it. ``prot_pm_phase_fault`` comes from a
voted register too (``u_phase_fault_reg``), because a false pulse would
retire a healthy stage. During reset every output is low and
every slot is empty.

The 16-bit value held in each slot is voted as well (``u_held_reg``), and
so is the log write port (``log_wr_valid_q`` and ``log_wr_entry_q``, in
``u_log_port_reg``). The same holds on the other side of the event inputs.
Every unit's event output register and every register in which an event
waits for its turn are voted: the balance events and the stored detector
value (``u_balance.u_event``, ``u_balance.u_detect.u_pending_value``), the
phase manager's READY and SPARE_EXHAUSTED slots and its output
(``u_phase_mgr.u_events``), the configuration port's held events
(``u_cfg.u_scrub_port.u_events``), the scrub engine's event
(``u_scrub.u_event``), the cross-strap unit's held events
(``u_redund.u_events``) and the log's own double-error event
(``u_log.u_event_reg``). One upset can therefore neither drop, add nor
change a log entry, and it is reported in the unit's nibble of
``TMR_STATUS`` like any other voted register. The interrupt output and the
status word are loaded again in every cycle and are not voted, so an upset
there lasts one cycle and changes no entry.

Verification
~~~~~~~~~~~~

The log storage has a testbench of its own (``tb_tk_protect_log``) with a
cycle model of the port rules, and a bound checker
(``tk_protect_log_checker``) asserts the port order, the answer latencies and
the fill level in the unit and top-level tests.

The unit testbench (dv/unit/protect) runs protection with a sequencer model
that follows the hiccup and latch pulses, and reads the log port through
hierarchy. The event burst is compared entry by entry with an event path
model written from the rules above. A bound checker (``tk_protect_checker``)
asserts in every test that ``shutdown`` is high whenever the sequencer is in
HICCUP or LATCHED, that the grant goes to the lowest pending slot, that a
pending slot clears only through its grant, that an event that is not stored
raises its source's lost count, and the interrupt rule.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Case
   * - ``protect_ov``
     - One sample above the limit ignored, OV hold ended below target, OV
       hold time-out, both followed by a hiccup
   * - ``protect_ov_start_fail``
     - OV in PREBIAS with nothing switching and no ACTIVE or JOINING
       channel: no hold, hiccup counted, OV, HICCUP and START_FAIL logged in
       order
   * - ``protect_ov_discharge``
     - OV in PREBIAS with nothing switching: held back while two stages
       wake, a discharge in the cycle after the last one turns ACTIVE, ended
       below the reference and, in a second start, by ``ov_hold_us``, each
       time with a hiccup counted and OV, HICCUP and START_FAIL logged. Then
       in REGULATE a waking stage does not hold the OV back
   * - ``protect_start_timeout``
     - Start time-outs counted as hiccups up to the retry limit, then a
       latch, HICCUP and START_FAIL logged with the sensed output, and a
       pulse during shutdown ignored
   * - ``protect_uv``
     - UV masked in RAMP and while ramping, count restarted by a good
       sample, detected on the 8th sample
   * - ``protect_oc_total``
     - Total current at the limit ignored, above it detected on the 4th
       sample
   * - ``protect_ot``
     - Unpowered spare ignored, phase fault after 8 ticks in REGULATE, RAMP
       and PREBIAS, hiccup at the last phase
   * - ``protect_retry_latch``
     - Three hiccups, latch on the fourth request, latch held, host clear,
       new series after the clear
   * - ``protect_retry_clear``
     - Retry count kept after 0.9 ms of power-good and cleared after 1 ms
   * - ``protect_xs_retry``
     - Exported count, takeover without an image, a loaded count continued
       by a hiccup and a latch, a loaded count above the limit, a latched
       image
   * - ``protect_store_ded``
     - Double errors outside the active bank logged only, in the active bank
       from configuration and from scrub a hiccup
   * - ``protect_events_all``
     - One event from every source in one cycle, drained in order one per
       cycle, a raise in the draining cycle kept, an overrun counted
   * - ``protect_events_lost``, ``protect_small_events_lost``
     - Repeated raises from balance, configuration and the cross-strap source
       while their slots wait: counts per source, saturation at 7,
       LOG_OVERFLOW low with the log not full, ``clear_counters``
   * - ``protect_sticky_irq``
     - Sticky set and clear, masked code, unmasking, set winning over clear
   * - ``protect_upset``
     - One-copy upsets in every voted register during counts and timers,
       compared cycle by cycle with an undisturbed run
   * - ``protect_upset_events``, ``protect_small_upset_events``
     - An event burst with lost events, run undisturbed and then with one
       upset in one copy of the slot, lost count and sticky registers while
       events wait. Every logged entry, the lost counts, the sticky bits and
       ``irq`` must equal the undisturbed run, no phase fault may pulse for
       an upset in the phase fault register, and the upsets must be
       reported. A third run flips one bit of a held value and must log the
       same entries with that one value changed
   * - ``protect_events_random_1``, ``_2``
     - 8,000 cycles of random events from every outside source at 4 % and
       60 % per source and cycle, compared entry by entry with the model,
       and every lost count equal to the model's
   * - ``protect_small_*``
     - OT, event burst, upsets and random events in the small build
       (4 channels)
   * - ``protect_log``, ``protect_small_log``
     - Eight drained events read back with their timestamps through the log
       port, a double error in a stored word flagged and logged as
       STORE_DED from the log, a single error repaired by a scrub step
   * - ``protect_log_wrap``, ``_small``
     - 2 x ``LOG_DEPTH`` + 5 entries: count, overflow count and pulses,
       pointer, and every slot read back oldest first
   * - ``protect_log_read_wait``, ``_small``
     - A read behind 12 back-to-back writes waits 13 cycles, a free port
       answers two cycles after the request, an empty slot reads zero
   * - ``protect_log_read_stream``, ``protect_small_log_read_stream``
     - Host reads during an event stream that writes the log in every cycle,
       each answered at most three cycles after its request, and every
       event of the stream either logged in order or counted as lost
   * - ``protect_log_scrub_write``, ``_small``
     - A scrub step dropped by a write in each of its two cycles and by a
       host read in the second, retried on a free port, empty slots
   * - ``protect_log_scrub_empty``, ``_small``
     - The clearing walk after a reset, then single and double errors
       struck in empty slots, each repaired by one scrub step and answered
       ``corrected``, no event raised, and the slots then clean
   * - ``protect_log_ecc``, ``_small``
     - Single and double errors struck by force and release: corrected on
       read, repaired by scrub, flagged in word 1, raised, left as read, and
       cleared by a new entry
   * - ``protect_log_random_1``, ``_small``
     - 20,000 cycles of writes, host reads, scrub requests and upsets,
       compared every cycle with a model of the port rules
   * - ``protect_log_reset``, ``_small``
     - Reset in mid-traffic empties the log

Limitations
~~~~~~~~~~~

An event is not stored when its source raises a second event before the
first has drained, which can happen when a source raises events in
consecutive cycles while slots ahead of it are pending. Such an event is only
counted, so its code, value and time are not kept.
