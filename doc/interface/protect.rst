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
     - Uses ``clear_latch`` and ``fault_clear``
   * - ``tb_all_tick_us``, ``tb_all_timestamp``
     - in
     - Microsecond pulse and the 32-bit microsecond count
   * - ``vloop_all_err_s2``
     - in
     - Filtered sample ``{valid, seed, err}``
   * - ``seq_all_ctrl``
     - in
     - Uses ``state`` and ``ramping``
   * - ``seq_all_status``
     - in
     - Uses ``ref_mv`` and ``pgood``
   * - ``bal_all_itotal``, ``bal_all_temp``
     - in
     - Total current (50 mA per LSB) and the latest temperature per stage
   * - ``bal_prot_event[N]``, ``pm_prot_event``, ``cfg_prot_event``,
       ``scrub_prot_event``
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
     - ``log`` (write pointer, count, overflow count), ``retry_count``,
       ``latched``, ``ov_hold``, ``fault_sticky``, ``fault_raw``,
       ``timestamp``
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
     - On the 2nd sample in a row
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
     - A hiccup is requested at once and a START_FAIL event is raised with
       the OV event
   * - UV, OC_TOTAL
     - Hiccup requested
   * - OT
     - ``prot_pm_phase_fault[k]`` pulses, or a hiccup is requested when
       ``pm_prot_last_phase`` is high (then no phase fault)
   * - STORE_DED in the active bank
     - Hiccup requested. A double error anywhere else is only logged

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

Own events carry channel 15 unless the table gives one. OV, UV and START_FAIL
carry ``vout`` and OC_TOTAL carries ``itotal``, sign-extended to 16 bits.

In each cycle the lowest-numbered pending slot is drained. Its event is written
to the log port in the next cycle, with ``tb_all_timestamp`` of the draining
cycle, and sets bit ``code`` of the sticky status. An event raised in a cycle
fills its slot if the slot is empty or is being drained in that cycle. If the
slot still holds an event that is not drained in that cycle, the new event is
dropped, the held one is kept and the LOG_OVERFLOW sticky bit is set. A burst
with one event from every source (2N + 10 events) therefore drains in 2N + 10
consecutive cycles with nothing lost, and an event waits at most as many
cycles as there are pending slots ahead of it when its source raises no
second event meanwhile.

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
64-bit SECDED word in ``tk_ram_1p``, so the large build holds 4,096 bits and
stays in flops. The write pointer, the fill count and the overflow count sit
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

Slot i exists for i below ``LOG_DEPTH``. In the small build the slots from
0x480 to 0x5FC answer PSLVERR, as do 0x604 to 0x6FC and every write to the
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
       ``data``) follows two cycles after the RAM read.
   * - 3
     - Scrub step
     - Uses only cycles that neither a log write nor a host read takes
       (below).

A host read on a free port therefore completes with three wait states:
decided in cycle S, requested in S + 1, read in S + 1, answered in S + 3 and
``pready`` in S + 4. Each cycle of log writes in front of the RAM read adds
one wait state, so a burst of k entries delays a read by at most k cycles.

A scrub step names a slot with ``scrub_prot_req`` and ``scrub_prot_addr`` in
cycle t and holds the port for t and t + 1:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Response in cycle t + 2
   * - The slot holds no entry, or is at or above ``LOG_DEPTH``
     - ``done``, no access
   * - A log write or a host read issues in t, or the previous step is in
       its second cycle
     - ``dropped``, no access
   * - The word is read in t, and a log write or a host read issues in t + 1
     - ``dropped``, nothing written back
   * - The word is read in t and t + 1 is free
     - ``done``. The corrected word is written back re-encoded at the end of
       t + 1 unless it has a double error. ``corrected`` or
       ``uncorrectable`` tell what was found.

``data`` is always zero in the log's response. A double error found by a host
read or a scrub step raises ``FLT_STORE_DED`` from the log (source 2N + 8),
channel 15, value [15:14] ``STORE_LOG`` (2), [13:6] zero, [5:0] the slot. The
event is raised in the cycle of the answer. The word keeps its double error
until a new entry overwrites it, and the host sees it through word 1 bit 31.
The scrub engine also raises its own event for a step that it finds
uncorrectable (see the library part).

A reset empties the log: pointer, count and overflow count return to zero,
and the RAM keeps its contents, which read as empty slots. A host read or a
scrub step in flight is lost with the reset.

Voted state and reset
~~~~~~~~~~~~~~~~~~~~~

The flags ``shutdown``, ``latched`` and ``ov_hold``, the shutdown release
flag, the retry count, the OV sample count, the UV and OC counts, the OV hold
timer, the retry-clear timers and each stage's OT count are held in
``tk_tmr_reg`` instances that reload every cycle. The event slots and the
sticky bits are plain registers. During reset every output is low and every
slot is empty.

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
pending slot clears only through its grant, that a dropped event sets
LOG_OVERFLOW, and the interrupt rule.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Case
   * - ``protect_ov``
     - One sample above the limit ignored, OV hold ended below target, OV
       hold time-out, both followed by a hiccup
   * - ``protect_ov_start_fail``
     - OV in PREBIAS with nothing switching: no hold, hiccup counted,
       OV, HICCUP and START_FAIL logged in order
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
       cycle, a raise in the draining cycle kept, an overrun flagged
   * - ``protect_sticky_irq``
     - Sticky set and clear, masked code, unmasking, set winning over clear
   * - ``protect_upset``
     - One-copy upsets in every voted register during counts and timers,
       compared cycle by cycle with an undisturbed run
   * - ``protect_events_random_1``, ``_2``
     - 8,000 cycles of random events from every outside source at 4 % and
       60 % per source and cycle, compared entry by entry with the model,
       and LOG_OVERFLOW set exactly when the model drops an event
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
   * - ``protect_log_scrub_write``, ``_small``
     - A scrub step dropped by a write in each of its two cycles and by a
       host read in the second, retried on a free port, empty slots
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

An event is dropped, and LOG_OVERFLOW set, when its source raises a second
event before the first has drained. This can happen when a source raises
events in consecutive cycles while slots ahead of it are pending. The event
slots and the sticky bits are not voted, so an upset there can lose or
invent one event.
