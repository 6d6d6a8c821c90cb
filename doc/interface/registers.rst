Configuration and host interface
--------------------------------

The configuration unit (``tk_cfg``) is the APB4 slave of the controller. The
host writes shadow registers, and a commit copies all of them into the active
registers in one cycle, in a cycle in which the voltage loop is idle. The
active registers are decoded into one config struct per unit, registered
every cycle. The two coefficient banks of the compensator are written
directly. Shadow words, active words and coefficient words are all SECDED
protected (32-bit words with 7 check bits, 18-bit words with 6), each word has
its own decoder, and the scrub engine repairs them through a scrub port. The
unit also returns status from the other units through read-only registers.

Unit ports
~~~~~~~~~~

Besides the APB4 pins of the top level, the unit has these ports towards the
other units.

.. list-table::
   :header-rows: 1
   :widths: 34 6 60

   * - Port
     - Dir
     - Meaning
   * - ``cfg_vloop_cfg``, ``cfg_trans_cfg``, ``cfg_bal_cfg``,
       ``cfg_dpwm_cfg``, ``cfg_pm_cfg``, ``cfg_seq_cfg``, ``cfg_prot_cfg``,
       ``cfg_telem_cfg``
     - out
     - Decoded active configuration of each unit, registered every cycle
   * - ``cfg_all_cmd``
     - out
     - One-cycle command pulses from ``CMD`` and ``FAULT_STATUS`` writes
   * - ``vloop_cfg_coef_rd``, ``vloop_cfg_coef_addr``
     - in
     - Coefficient read of a word of the active bank
   * - ``cfg_vloop_coef_data``
     - out
     - Corrected coefficient, in the cycle after the read
   * - ``vloop_cfg_idle``
     - in
     - High in cycles in which a commit may copy
   * - ``scrub_cfg_req``, ``scrub_cfg_addr``
     - in
     - Scrub step request and its word
   * - ``cfg_scrub_rsp``
     - out
     - Scrub step response, in the cycle after the request
   * - ``cfg_prot_event``
     - out
     - ``FLT_STORE_DED`` events
   * - ``cfg_telem_rd``, ``cfg_telem_addr``
     - out
     - Telemetry read of window word ``paddr[6:2]``, registered, one cycle
       after the read is decided
   * - ``telem_cfg_data``
     - in
     - The telemetry word, in the cycle after ``cfg_telem_rd``
   * - ``cfg_prot_log_rd``
     - out
     - Fault log read ``{valid, slot, word}`` (slot ``paddr[8:3]``, word
       ``paddr[2]``), registered, high from the cycle after the read is
       first decided until the cycle after the answer
   * - ``prot_cfg_log_rsp``
     - in
     - ``{ready, data}``, the log's answer
   * - ``*_status``, ``bal_all_itotal``, ``bal_all_iavg``, ``bal_all_temp``,
       ``pm_all_role``, ``own_all_drive``
     - in
     - Status of the other units for the read-only registers
   * - ``cfg_scrub_tmr_err``
     - out
     - Registered OR of the disagreement flags of the unit's voted
       registers (APB state and commit state)

Cycle numbers below count clock cycles. "At the end of cycle k" means the
clock edge that closes cycle k, and a register written there shows its new
value in cycle k + 1.

APB transfers
~~~~~~~~~~~~~

The slave is a 32-bit APB4 slave with a 12-bit byte address. Address bits
[1:0] are ignored, so every access is a word access. ``pprot`` is accepted and
ignored, and no register is restricted by privilege or security level.
``pready``, ``pslverr`` and ``prdata`` come from flops.

The slave decides a transfer in the first cycle in which ``psel`` is high and
no earlier transfer is completing, which is normally the setup cycle. A write
takes effect at the end of that deciding cycle, and a read returns the value
that the register holds in that cycle. ``pready`` is high in the next cycle,
so a transfer normally completes with zero wait states:

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Cycle
     - Bus
     - Slave
   * - S
     - setup
     - Decides the transfer. A write changes its register at the end of S.
   * - S + 1
     - access
     - ``pready`` high, with ``prdata`` or ``pslverr``
   * - S + 2
     - next setup or idle
     - Decides the next transfer, if any

``pready`` is low in every cycle that does not complete a transfer.
``prdata`` is zero for writes and for transfers that end with ``pslverr``.

APB wait states
~~~~~~~~~~~~~~~

Four cases insert wait states, and no other transfer ever waits.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Wait
   * - Write to a shadow register or a coefficient word while a commit is
       pending (``STATUS.commit_pending``)
     - The transfer is decided again in every cycle until the copy is done.
       If the copy happens at the end of cycle C, the write is decided in
       cycle C + 1 and ``pready`` rises in C + 2.
   * - Read of the telemetry window (0x300 to 0x37C)
     - Two wait states. The read is decided in S, ``cfg_telem_rd`` is high in
       S + 1, the word arrives in S + 2 and ``pready`` rises in S + 3.
   * - Read of a fault log slot
     - Decided again in every cycle until ``prot_cfg_log_rsp.ready`` is high,
       which is three wait states, or four when a fault log write takes the
       log's port in the first cycle of the request (see the fault log in the
       protection part)
   * - Logic in reset
     - ``pready`` stays low and no transfer is decided (see `Configuration reset`_)

Other reads never wait, also not while a commit is pending, and a write to
``COMMIT``, ``CMD`` or ``FAULT_STATUS`` never waits.

APB errors
~~~~~~~~~~

A transfer ends with ``pslverr`` high, and changes nothing, in these cases:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Addresses
   * - Read or write of an unmapped address
     - 0x0B0 to 0x0BF, channel status of channels k >= ``NUM_CH``, 0x1B0 to
       0x1FF, 0x220 to 0x23F, 0x260 to 0x2FF, 0x380 to 0x3FF, fault log slots
       i >= ``LOG_DEPTH`` (0x480 to 0x5FF in the small build), and 0x618 to
       0xFFF
   * - Write to a read-only register
     - 0x000 to 0x03C except ``COMMIT``, ``CMD`` and ``FAULT_STATUS``,
       channel status, the active view 0x140 to 0x1AC, the telemetry window,
       the fault log slots, ``LOG_STATUS``, ``LOST_EVENTS``, ``XS_ERRORS``
       and ``XS_COUNTS``
   * - Write to the active coefficient bank while the rail runs
     - Bank ``STATUS.active_bank`` while the sequencer is in PREBIAS, RAMP,
       REGULATE, STOP or HICCUP

An error write sends no command pulse, starts no commit and changes no word.
A write that waits behind a commit is checked for errors when it is decided,
after the copy, so a committed bank switch already applies to it.

Byte strobes
~~~~~~~~~~~~

``pstrb`` selects the bytes that a write changes. For a shadow register or a
coefficient word the slave reads the word through its decoder, merges the
written bytes into the corrected word and writes the result re-encoded, so an
upset in a byte that is not written is repaired as well. A write with
``pstrb`` zero therefore rewrites the corrected word unchanged. Bits that the
register does not define (see the write masks) are stored as zero. For
``COMMIT``, ``CMD`` and ``FAULT_STATUS`` a bit in a byte that is not strobed
counts as a written zero. ``pstrb`` is ignored on reads.

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Address
     - Block
     - Contents
   * - 0x000 to 0x03C
     - Global registers
     - Identification, status, commit and commands
   * - 0x040 + 4 i
     - Shadow registers
     - Configuration register i, i = 0 to 27, read and write
   * - 0x0C0 + 4 k
     - Channel status
     - Channel k, k = 0 to ``NUM_CH`` - 1, read only
   * - 0x140 + 4 i
     - Active registers
     - Active copy of configuration register i, read only
   * - 0x200 + 0x40 b + 4 w
     - Coefficient banks
     - Bank b = 0 or 1, word w = 0 to 7, read and write
   * - 0x300 + 4 w
     - Telemetry
     - Window word w, w = 0 to 31, read only (see the telemetry part)
   * - 0x400 + 8 i + 4 j
     - Fault log
     - Slot i, i = 0 to ``LOG_DEPTH`` - 1, word j = 0 or 1, read only (see
       the fault log in the protection part)
   * - 0x600
     - ``LOG_STATUS``
     - Write pointer, count and overflow count of the fault log, read only
   * - 0x604 + 4 w
     - ``LOST_EVENTS``
     - Lost fault event counts, w = 0 to 2, read only (see the event path in
       the protection part)
   * - 0x610
     - ``XS_ERRORS``
     - Frames dropped by the cross-strap receiver, read only
   * - 0x614
     - ``XS_COUNTS``
     - Good frames, adopted sets and takeovers of the cross-strap unit, read
       only

Global registers
~~~~~~~~~~~~~~~~

Status registers show their sources as they are in the deciding cycle of the
read, so they have no reset value of their own. Every bit that a table does
not list reads zero.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - Address
     - Register
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - Identification
   * - 0x004
     - ``STATUS``
     - RO
     - Commit and rail state
   * - 0x008
     - ``COMMIT``
     - WO
     - Writing 1 to bit 0 requests a commit. Reads return zero.
   * - 0x00C
     - ``CMD``
     - WO
     - Command pulses. Reads return zero.
   * - 0x010
     - ``FAULT_STATUS``
     - R/W1C
     - Sticky fault bits, write 1 to clear
   * - 0x014
     - ``FAULT_RAW``
     - RO
     - Fault conditions as they are now
   * - 0x018
     - ``STORE_STATUS``
     - RO
     - Scrub counts
   * - 0x01C
     - ``TMR_STATUS``
     - RO
     - Voted-register disagreement counts
   * - 0x020
     - ``ROLES``
     - RO
     - Channel roles
   * - 0x024
     - ``LOOP_STATUS``
     - RO
     - Voltage loop
   * - 0x028
     - ``VOUT_STATUS``
     - RO
     - Reference and sensed output
   * - 0x02C
     - ``IOUT_STATUS``
     - RO
     - Total current and transient events
   * - 0x030
     - ``PROT_STATUS``
     - RO
     - Hiccup and latch state
   * - 0x034
     - ``TIMESTAMP``
     - RO
     - Protection timestamp, 1 us per count
   * - 0x038
     - ``XS_STATUS``
     - RO
     - Drive ownership, roles and handover result
   * - 0x03C
     - ``CFG_CRC``
     - RO
     - Configuration CRC and scrub passes

ID
^^

.. list-table::
   :header-rows: 1
   :widths: 18 10 22 50

   * - Field
     - Bits
     - Value
     - Meaning
   * - ``log_depth``
     - [3:0]
     - 6 (small 4)
     - log2 of the fault log depth (``LOG_DEPTH``)
   * - ``num_ch``
     - [7:4]
     - 8 (small 4)
     - Number of channels (``NUM_CH``)
   * - ``version``
     - [15:8]
     - 1
     - Register map version
   * - ``magic``
     - [31:16]
     - 0x544B
     - "TK"

The large build reads 0x544B0186 and the small build 0x544B0144.

STATUS
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``commit_pending``
     - [0]
     - A commit was requested and its copy has not happened yet
   * - ``commit_error``
     - [1]
     - The last commit was abandoned because a shadow word was uncorrectable.
       Cleared by the next commit that copies.
   * - ``rail_running``
     - [2]
     - The sequencer is in PREBIAS, RAMP, REGULATE, STOP or HICCUP
   * - ``pgood``
     - [3]
     - Power-good
   * - ``owner``
     - [4]
     - This controller owns the phase drive
   * - ``seq_state``
     - [7:5]
     - Sequencer state: 0 OFF, 1 PREBIAS, 2 RAMP, 3 REGULATE, 4 STOP,
       5 HICCUP, 6 LATCHED, 7 STANDBY
   * - ``n_active``
     - [11:8]
     - Number of ACTIVE and JOINING channels
   * - ``loop_mode``
     - [13:12]
     - 0 off, 1 linear, 2 pulse skipping, 3 transient override
   * - ``active_bank``
     - [14]
     - Coefficient bank selected by the active ``CTRL.bank_sel``
   * - ``latched``
     - [15]
     - The rail is latched off by protection
   * - ``retry_count``
     - [19:16]
     - Consecutive hiccups
   * - ``spares_left``
     - [21:20]
     - Spares not yet used
   * - ``allon``
     - [22]
     - Transient all-on override running
   * - ``blank``
     - [23]
     - Transient blanking override running
   * - ``ov_hold``
     - [24]
     - Overvoltage low-side hold running

After reset ``STATUS`` reads ``commit_pending`` and ``commit_error`` as zero,
``active_bank`` as the reset ``CTRL.bank_sel``, and the other fields as their
sources show them.

COMMIT, CMD and FAULT_STATUS
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every written 1 in ``CMD`` and ``FAULT_STATUS`` gives a one-cycle pulse on the
matching bit of ``cfg_all_cmd`` in the cycle after the write is decided (the
access cycle of the transfer). Written zeros do nothing.

.. list-table::
   :header-rows: 1
   :widths: 18 18 10 54

   * - Register
     - Field
     - Bits
     - Effect of a written 1
   * - ``COMMIT``
     - ``commit``
     - [0]
     - Request a commit (see `Commit`_)
   * - ``CMD``
     - ``clear_latch``
     - [0]
     - Leave the LATCHED state
   * - ``CMD``
     - ``handover``
     - [1]
     - Ask for a planned handover to the twin
   * - ``CMD``
     - ``clear_counters``
     - [2]
     - Clear the scrub and voted-register counts and the lost event counts
   * - ``CMD``
     - ``clear_telem``
     - [3]
     - Clear the telemetry averages, extremes, sums and sample count
   * - ``CMD``
     - ``clear_retired``
     - [8 + k]
     - Return retired channel k to service, k < ``NUM_CH`` (bits above are
       ignored). A channel whose ``RETIRE.mask`` bit is set stays RETIRED.
   * - ``FAULT_STATUS``
     - ``fault_clear``
     - [21:1]
     - Clear sticky fault bit c (fault code c)

``FAULT_STATUS`` reads the sticky fault bits [21:1] that protection keeps
(bit c for fault code c), and ``FAULT_RAW`` the raw conditions in the same
positions. Bit 0 reads zero in both.

Status registers
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 18 18 12 52

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``STORE_STATUS``
     - ``corrected``
     - [15:0]
     - Words the scrub engine corrected, saturating
   * - ``STORE_STATUS``
     - ``uncorrectable``
     - [31:16]
     - Uncorrectable words the scrub engine found, saturating
   * - ``TMR_STATUS``
     - ``tmr_counts``
     - [4u+3:4u]
     - Disagreements of the voted registers of unit u, 4-bit saturating,
       u = 0 configuration, 1 voltage loop, 2 transient path, 3 balance,
       4 DPWM, 5 phase manager, 6 sequencer, 7 protection
   * - ``ROLES``
     - ``role``
     - [4k+2:4k]
     - Role of channel k: 0 OFF, 1 SPARE, 2 WAKING, 3 JOINING, 4 ACTIVE,
       5 SHED, 6 RETIRED
   * - ``LOOP_STATUS``
     - ``duty``
     - [11:0]
     - Last duty word of the loop
   * - ``LOOP_STATUS``
     - ``clamp_hi``
     - [12]
     - Duty at ``duty_max``
   * - ``LOOP_STATUS``
     - ``clamp_lo``
     - [13]
     - Duty at ``duty_min``
   * - ``LOOP_STATUS``
     - ``busy``
     - [14]
     - A sample is in the loop
   * - ``LOOP_STATUS``
     - ``bank_active``
     - [15]
     - Bank the compensator uses
   * - ``LOOP_STATUS``
     - ``sat_count``
     - [31:16]
     - Saturation count of the compensator
   * - ``VOUT_STATUS``
     - ``ref_mv``
     - [9:0]
     - Reference, mV
   * - ``VOUT_STATUS``
     - ``vout_mv``
     - [25:16]
     - Sensed output voltage, mV
   * - ``IOUT_STATUS``
     - ``itotal``
     - [12:0]
     - Total current, two's complement, 50 mA
   * - ``IOUT_STATUS``
     - ``transient_events``
     - [31:16]
     - Overrides started by the transient path
   * - ``PROT_STATUS``
     - ``retry_count``
     - [3:0]
     - Consecutive hiccups
   * - ``PROT_STATUS``
     - ``latched``
     - [4]
     - Latched off
   * - ``PROT_STATUS``
     - ``ov_hold``
     - [5]
     - Overvoltage low-side hold running
   * - ``TIMESTAMP``
     - ``timestamp``
     - [31:0]
     - Timestamp kept by protection
   * - ``XS_STATUS``
     - ``owner``
     - [0]
     - This controller owns the phase drive (``drive_oe``)
   * - ``XS_STATUS``
     - ``role``
     - [3:1]
     - This controller's role, coded as on the cross-strap link
   * - ``XS_STATUS``
     - ``peer_alive``
     - [4]
     - A valid frame arrived within the heartbeat timeout
   * - ``XS_STATUS``
     - ``peer_role``
     - [7:5]
     - Role in the peer's last valid frame
   * - ``XS_STATUS``
     - ``set_valid``
     - [8]
     - An adopted mirror image is valid
   * - ``XS_STATUS``
     - ``cfg_mismatch``
     - [9]
     - Both configuration CRCs are valid (a scrub engine has none before
       its first pass) and the peer's differs from this controller's
   * - ``XS_STATUS``
     - ``handover_result``
     - [12:10]
     - Outcome of the last handover, coded as in the redundancy part
   * - ``XS_STATUS``
     - ``ctrl_id``
     - [13]
     - The ``ctrl_id`` strap
   * - ``XS_STATUS``
     - ``tmr_count``
     - [19:16]
     - Disagreements of the unit's voted registers, saturating, cleared by
       ``CMD.clear_counters``
   * - ``CFG_CRC``
     - ``crc``
     - [15:0]
     - CRC-16-CCITT of the active words, from the last complete scrub pass
   * - ``CFG_CRC``
     - ``passes``
     - [31:16]
     - Completed scrub passes

Cross-strap counters
~~~~~~~~~~~~~~~~~~~~

``XS_ERRORS`` and ``XS_COUNTS`` count what the cross-strap unit received and
did. Every field saturates at its top value and is cleared by
``CMD.clear_counters``.

.. list-table::
   :header-rows: 1
   :widths: 18 16 10 56

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``XS_ERRORS``
     - ``crc``
     - [7:0]
     - Frames dropped for a CRC error
   * - ``XS_ERRORS``
     - ``framing``
     - [15:8]
     - Frames dropped for a framing error or cut
   * - ``XS_ERRORS``
     - ``length_type``
     - [23:16]
     - Frames dropped for a bad length, type or role
   * - ``XS_ERRORS``
     - ``stray``
     - [31:24]
     - Bytes received outside a frame
   * - ``XS_COUNTS``
     - ``frames``
     - [15:0]
     - Good frames received
   * - ``XS_COUNTS``
     - ``sets``
     - [23:16]
     - Mirror sets adopted
   * - ``XS_COUNTS``
     - ``takeovers``
     - [31:24]
     - Times this controller became owner

Channel status
~~~~~~~~~~~~~~

Channel k reads at 0x0C0 + 4 k.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``iavg``
     - [9:0]
     - Average phase current, two's complement, 50 mA
   * - ``temp``
     - [23:16]
     - Last temperature sample, degC
   * - ``role``
     - [26:24]
     - Channel role, coded as in ``ROLES``

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

Register i has its shadow at 0x040 + 4 i and its active copy at
0x140 + 4 i. The host reads and writes the shadow. The active copy is what the
units use, it is read only, and only a commit changes it. Both hold the reset
value after reset. The write mask lists the bits that exist, and every other
bit reads zero and ignores writes. The consuming unit's part of this
specification defines how each field acts.

.. list-table::
   :header-rows: 1
   :widths: 6 16 10 10 14 14 30

   * - Index
     - Register
     - Shadow
     - Active
     - Reset, large
     - Reset, small
     - Used by
   * - 0
     - ``CTRL``
     - 0x040
     - 0x140
     - 0x00000C80
     - 0x00000CA0
     - sequencer, loop, balance, DPWM, phase manager, transient path
   * - 1
     - ``VOUT``
     - 0x044
     - 0x144
     - 0x00000320
     - same
     - sequencer
   * - 2
     - ``RAMP``
     - 0x048
     - 0x148
     - 0x01F40064
     - same
     - sequencer
   * - 3
     - ``PGOOD``
     - 0x04C
     - 0x14C
     - 0x00006418
     - same
     - sequencer
   * - 4
     - ``VIN``
     - 0x050
     - 0x150
     - 0x00009D49
     - same
     - sequencer, phase manager
   * - 5
     - ``LOOP``
     - 0x054
     - 0x154
     - 0x0003203C
     - same
     - voltage loop
   * - 6
     - ``DUTY``
     - 0x058
     - 0x158
     - 0x00000600
     - same
     - voltage loop
   * - 7
     - ``AVP``
     - 0x05C
     - 0x15C
     - 0x00000000
     - same
     - voltage loop
   * - 8
     - ``TRANS``
     - 0x060
     - 0x160
     - 0x00480401
     - 0x00460401
     - transient path
   * - 9
     - ``TRANS_TIME``
     - 0x064
     - 0x164
     - 0x004040A0
     - same
     - transient path
   * - 10
     - ``DPWM``
     - 0x068
     - 0x168
     - 0x040402C0
     - same
     - DPWM
   * - 11
     - ``PHASE``
     - 0x06C
     - 0x16C
     - 0x0C810826
     - 0x0C810413
     - phase manager
   * - 12
     - ``PHASE_THR``
     - 0x070
     - 0x170
     - 0x006400A0
     - same
     - phase manager
   * - 13
     - ``SKIP``
     - 0x074
     - 0x174
     - 0x20106028
     - same
     - phase manager
   * - 14
     - ``JOIN``
     - 0x078
     - 0x178
     - 0x00000008
     - same
     - phase manager
   * - 15
     - ``BAL``
     - 0x07C
     - 0x17C
     - 0x000040B3
     - same
     - balance
   * - 16
     - ``OCP``
     - 0x080
     - 0x180
     - 0x03202118
     - same
     - balance
   * - 17
     - ``OCT``
     - 0x084
     - 0x184
     - 0x000405A0
     - 0x000402D0
     - protection
   * - 18
     - ``OVUV``
     - 0x088
     - 0x188
     - 0x02D00370
     - same
     - protection
   * - 19
     - ``PROT_TIME``
     - 0x08C
     - 0x18C
     - 0x00320008
     - same
     - protection
   * - 20
     - ``OT``
     - 0x090
     - 0x190
     - 0x0000087D
     - same
     - protection
   * - 21
     - ``HICCUP``
     - 0x094
     - 0x194
     - 0x002303E8
     - same
     - sequencer, protection
   * - 22
     - ``IRQ_MASK``
     - 0x098
     - 0x198
     - 0x00007E7E
     - same
     - protection
   * - 23
     - ``XS``
     - 0x09C
     - 0x19C
     - 0x07131420
     - same
     - redundancy
   * - 24
     - ``TELEM``
     - 0x0A0
     - 0x1A0
     - 0x00000014
     - same
     - telemetry
   * - 25
     - ``DETECT``
     - 0x0A4
     - 0x1A4
     - 0x1E0A2210
     - same
     - balance
   * - 26
     - ``DETECT_TIME``
     - 0x0A8
     - 0x1A8
     - 0x71000804
     - same
     - balance
   * - 27
     - ``RETIRE``
     - 0x0AC
     - 0x1AC
     - 0x00000000
     - same
     - phase manager

CTRL (shadow 0x040, active 0x140)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Rail control and feature enables.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``transient_en``
     - [11]
     - 1
     - dv/dt transient path on
   * - ``dither_en``
     - [10]
     - 1
     - Sigma-delta dither of the duty fraction on
   * - ``skip_en``
     - [9]
     - 0
     - Pulse skipping at light load on
   * - ``shed_en``
     - [8]
     - 0
     - Phase shedding and adding on
   * - ``trim_en``
     - [7]
     - 1
     - Current balance trims on
   * - ``avp_en``
     - [6]
     - 0
     - AVP load line on
   * - ``bank_sel``
     - [5]
     - 0 large, 1 small
     - Coefficient bank used by the loop (bank 1 holds the three-phase design)
   * - ``margin``
     - [4:3]
     - 0
     - Margining: 0 none, 1 up 5 %, 2 down 5 %
   * - ``track_en``
     - [2]
     - 0
     - Follow the tracking input while it is valid
   * - ``en_pin_sel``
     - [1]
     - 0
     - 1: the ``rail_en`` pin enables the rail, 0: ``sw_en`` does
   * - ``sw_en``
     - [0]
     - 0
     - Rail enable when ``en_pin_sel`` is 0

VOUT (shadow 0x044, active 0x144)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Output target.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``target_mv``
     - [9:0]
     - 800
     - Target output voltage, mV

RAMP (shadow 0x048, active 0x148)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Soft-start ramp and pre-bias time limit.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``prebias_max_us``
     - [31:16]
     - 500
     - Longest PREBIAS before the start counts as failed, us, 0 for no limit
   * - ``ramp_div``
     - [15:0]
     - 100
     - Cycles per 1 mV reference step during a ramp

PGOOD (shadow 0x04C, active 0x14C)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Power-good.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``pg_delay_us``
     - [23:8]
     - 100
     - Time inside the window before power-good rises, us
   * - ``pg_window_mv``
     - [7:0]
     - 24
     - Half width of the power-good window, mV

VIN (shadow 0x050, active 0x150)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Input voltage.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``vin_recip``
     - [15:0]
     - 40265
     - Reciprocal of the input voltage for the preload duty, duty LSB per mV, Q0.16

LOOP (shadow 0x054, active 0x154)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

ADC sample filter.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``settle_samples``
     - [19:16]
     - 3
     - Samples discarded after a reference step. A sample converted against
       the old reference is always discarded and counts as one of them, so
       with 0 the first sample converted after the step becomes the seed
   * - ``spike_max``
     - [15:12]
     - 2
     - Largest number of consecutive spikes replaced
   * - ``spike_thr``
     - [8:0]
     - 60
     - Step from the last accepted sample above which a sample is a spike, ADC LSB

DUTY (shadow 0x058, active 0x158)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Duty clamp.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``duty_min``
     - [27:16]
     - 0
     - Smallest duty word
   * - ``duty_max``
     - [11:0]
     - 1536
     - Largest duty word

AVP (shadow 0x05C, active 0x15C)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

AVP load line.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``avp_gain``
     - [17:0]
     - 0
     - Load-line gain, ADC LSB per 50 mA, unsigned Q2.16

TRANS (shadow 0x060, active 0x160)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Transient detector thresholds and handback.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``span_thr``
     - [28:21]
     - 2
     - Error change over four samples that must also be reached, ADC LSB,
       0 leaves the test out
   * - ``load_shift``
     - [20:17]
     - 4 large, 3 small
     - Right shift of the load change (50 mA per LSB) added to the handback
       duty
   * - ``level_thr``
     - [16:8]
     - 4
     - Error level that must also be passed, ADC LSB
   * - ``slope_thr``
     - [7:0]
     - 1
     - Sample-to-sample slope that starts an override, ADC LSB

TRANS_TIME (shadow 0x064, active 0x164)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Transient override times.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``rearm_samples``
     - [23:16]
     - 64
     - Samples in a row inside the level band after an override before the
       next may start
   * - ``blank_max``
     - [15:8]
     - 64
     - Longest blanking override, cycles
   * - ``allon_max``
     - [7:0]
     - 160
     - Longest all-on override, cycles

DPWM (shadow 0x068, active 0x168)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

DPWM timing.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``min_off``
     - [29:24]
     - 4
     - Shortest gap between high-side intervals, counts
   * - ``min_on``
     - [21:16]
     - 4
     - Shortest high-side interval, counts
   * - ``dead_time``
     - [11:8]
     - 2
     - Dead time before and after every high-side interval, counts
   * - ``period``
     - [7:0]
     - 192
     - Switching period, counts (96 to 255)

PHASE (shadow 0x06C, active 0x16C)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Phase counts and timers.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``ready_timeout_us``
     - [31:20]
     - 200
     - Time a waking stage has to raise ready, us
   * - ``dwell_periods``
     - [19:12]
     - 16
     - Periods between shed or add decisions
   * - ``n_max``
     - [11:8]
     - 8 (small 4)
     - Largest number of active channels
   * - ``spare_count``
     - [5:4]
     - 2 (small 1)
     - Channels kept as cold spares
   * - ``active_count``
     - [3:0]
     - 6 (small 3)
     - Channels started as primaries

PHASE_THR (shadow 0x070, active 0x170)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Shed and add thresholds.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``i_shed``
     - [25:16]
     - 100
     - Total current below which a phase is shed, 50 mA
   * - ``i_add``
     - [9:0]
     - 160
     - Total current above which a phase is added, 50 mA

SKIP (shadow 0x074, active 0x174)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Pulse skipping.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``skip_exit``
     - [30:27]
     - 4
     - Consecutive fired periods that end pulse skipping (0 counts as 1)
   * - ``skip_band``
     - [26:18]
     - 4
     - Error band that fires a skip pulse, ADC LSB
   * - ``skip_on``
     - [17:10]
     - 24
     - On-time of a skip pulse, counts
   * - ``skip_thr``
     - [9:0]
     - 40
     - Total current below which pulse skipping starts, 50 mA

JOIN (shadow 0x078, active 0x178)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Spare join.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``join_rate``
     - [7:0]
     - 8
     - Duty ramp of a joining spare, duty LSB per period (0 counts as 1)

BAL (shadow 0x07C, active 0x17C)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Current balance.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``trim_max``
     - [15:8]
     - 64
     - Trim limit, duty LSB
   * - ``trim_shift``
     - [7:4]
     - 11
     - Trim integrator gain, 2^-trim_shift
   * - ``avg_shift``
     - [3:0]
     - 3
     - Averaging time constant, 2^avg_shift samples

OCP (shadow 0x080, active 0x180)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Per-phase current limits.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``neg_limit``
     - [27:18]
     - 200
     - Negative current limit, 50 mA
   * - ``oc_persist``
     - [17:10]
     - 8
     - Periods over the limit before a phase fault
   * - ``oc_phase_limit``
     - [9:0]
     - 280
     - Per-phase overcurrent limit, 50 mA

OCT (shadow 0x084, active 0x184)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Total current limit.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``oc_total_count``
     - [23:16]
     - 4
     - Samples over the limit before a hiccup
   * - ``oc_total_limit``
     - [12:0]
     - 1440 (small 720), the sum of the stage ratings
     - Total overcurrent limit, 50 mA

OVUV (shadow 0x088, active 0x188)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Output voltage limits. The host sets them from ``VOUT.target_mv``, with
``ov_mv`` at 110 % and ``uv_mv`` at 90 % of the target, each rounded to the
nearest millivolt. When the target goes up, both are committed with it. When
it goes down, the new ``uv_mv`` is committed with the target and the new
``ov_mv`` once ``VOUT_STATUS.ref_mv`` has reached the target, because OV acts
at once while the reference slews at the ramp rate. The reset
values are this rule applied to the reset target of 800 mV. For example, a
target of 751 mV takes an ``ov_mv`` of 826 and a ``uv_mv`` of 676.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``uv_mv``
     - [25:16]
     - 720
     - Undervoltage threshold, mV
   * - ``ov_mv``
     - [9:0]
     - 880
     - Overvoltage threshold, mV

PROT_TIME (shadow 0x08C, active 0x18C)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Protection timing.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``ov_hold_us``
     - [31:16]
     - 50
     - Longest OV low-side hold, us
   * - ``uv_count``
     - [7:0]
     - 8
     - Samples under the UV threshold before a hiccup

OT (shadow 0x090, active 0x190)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Overtemperature.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``ot_count``
     - [15:8]
     - 8
     - Samples over the limit before a fault
   * - ``ot_limit``
     - [7:0]
     - 125
     - Stage temperature limit, degC

HICCUP (shadow 0x094, active 0x194)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Hiccup and retries.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``retry_clear_ms``
     - [31:20]
     - 2
     - Power-good time that clears the retry count, ms. 0 is not allowed,
       because the count would then clear in every cycle with ``pgood``
       high, including the cycle after a hiccup request, and faults from
       REGULATE would never latch
   * - ``retry_limit``
     - [19:16]
     - 3
     - Consecutive hiccups before the rail latches off
   * - ``hiccup_delay_us``
     - [15:0]
     - 1000
     - Off time of a hiccup, us

IRQ_MASK (shadow 0x098, active 0x198)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Interrupt mask.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``mask``
     - [21:1]
     - 0x7E7E
     - Bit c enables the interrupt for fault code c (bits [21:1])

XS (shadow 0x09C, active 0x19C)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Cross-strap timing.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``holdoff_us``
     - [31:24]
     - 7
     - Line released time before a claim, us
   * - ``hb_timeout_us``
     - [23:16]
     - 19
     - Heartbeat timeout, us
   * - ``offer_timeout_us``
     - [15:8]
     - 20
     - Time the owner waits for an acknowledgement or an ACCEPT, us
   * - ``release_periods``
     - [7:0]
     - 32
     - DPWM periods from the start of the OFFER to the release instant

TELEM (shadow 0x0A0, active 0x1A0)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Telemetry averaging.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``avg_shift``
     - [3:0]
     - 4
     - Averaging time constant, ``2^avg_shift`` samples of 0.2 us
   * - ``enable``
     - [4]
     - 1
     - Samples update the telemetry values

DETECT (shadow 0x0A4, active 0x1A4)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Phase fault detector thresholds. The balance part gives the conditions in
which they act.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``open_current``
     - [31:24]
     - 30
     - Mean current the other ACTIVE phases must carry together, per phase,
       for an open period, 50 mA
   * - ``open_band``
     - [23:16]
     - 10
     - Largest sample magnitude of an open phase, 50 mA
   * - ``stuck_band``
     - [15:12]
     - 2
     - Largest sample step of a frozen sensor, 50 mA
   * - ``short_count``
     - [11:8]
     - 2
     - Consecutive counting samples that decide a short (0 counts as 1)
   * - ``short_rise``
     - [7:0]
     - 16
     - Smallest rise between two off samples that counts toward a short,
       50 mA

DETECT_TIME (shadow 0x0A8, active 0x1A8)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Phase fault detector enables, counts and duty.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``short_en``
     - [30]
     - 1
     - Shorted phase detector on
   * - ``open_en``
     - [29]
     - 1
     - Open phase detector on
   * - ``stuck_en``
     - [28]
     - 1
     - Stuck sensor detector on
   * - ``open_duty``
     - [27:16]
     - 256
     - Smallest channel duty word of an open period, duty LSB (1/16 count)
   * - ``open_periods``
     - [15:8]
     - 8
     - Consecutive open periods that decide an open phase (0 counts as 1)
   * - ``stuck_periods``
     - [7:0]
     - 4
     - Consecutive stuck periods that decide a stuck sensor (0 counts as 1)

RETIRE (shadow 0x0AC, active 0x1AC)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Host retire mask. The host keeps a failed phase out of service across a
reset by writing its bit here from its own fault record and committing it
before it enables the rail. A set bit makes the phase manager treat the
channel as RETIRED (see the phase manager part, Host retire mask).

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``mask``
     - [7:0]
     - 0
     - Bit k retires channel k. Bits of channels at and above ``NUM_CH``
       are stored and have no effect.

Commit
~~~~~~

Writing 1 to ``COMMIT`` bit 0 sets ``STATUS.commit_pending`` at the end of the
deciding cycle. The copy then happens in the first later cycle in which
``vloop_cfg_idle`` is high. At the end of that cycle every active word takes
the corrected value of its shadow word, re-encoded, and ``commit_pending``
clears. With the loop idle the copy therefore happens in
the access cycle of the ``COMMIT`` write, and the next transfer sees it.
Because the loop is idle at least once between two samples, a commit
completes within 16 cycles of its write.

While ``commit_pending`` is high, shadow and coefficient writes wait (see
`APB wait states`_), so the copy always takes the shadow values from the time of
the ``COMMIT`` write, and a write meant for a later commit cannot slip into
this one. For example, the host writes ``COMMIT`` and then at once a new
``DPWM`` value for a later commit. If the loop is busy for 12 cycles, the
``DPWM`` write waits those cycles, the copy takes the old ``DPWM`` shadow, and
then the write lands in the shadow only.

The copy goes through the decoders, so an upset shadow word is copied with
its correction and never becomes active configuration with fresh check bits.
If any shadow word is uncorrectable in the copy cycle, nothing is copied,
``commit_pending`` clears and ``STATUS.commit_error`` is set. The scrub
engine reports the broken word with a ``FLT_STORE_DED`` event within its pass
(see `Store errors`_). The host must rewrite the word with all four strobes
and commit again. A ``COMMIT`` write while
a commit is pending keeps it pending, and one in the copy cycle starts another
copy of the same shadow values.

The unit configs (``cfg_vloop_cfg`` and the others) are registered from the
decoded active words every cycle, so they show a copy made at the end of cycle
C from cycle C + 2 on. The active bank of the coefficient read port follows
the active ``CTRL.bank_sel`` from cycle C + 1.

Coefficient banks
~~~~~~~~~~~~~~~~~

Bank b, word w is at 0x200 + 0x40 b + 4 w. A word holds an 18-bit
two's-complement coefficient in bits [17:0], and bits [31:18] read zero. The
word layout within a bank (KD, KI, P1, R1, P2, R2, SHIFT and a spare word) is
given in the voltage loop's part. The banks are written directly, with no
shadow. The active bank is the one that the active ``CTRL.bank_sel`` selects,
so a bank switch needs a commit. The host normally writes the inactive bank
and then commits the bank select. A write to the active bank is refused with
``pslverr`` while the rail runs, and accepted when the sequencer is in OFF,
LATCHED or STANDBY.

After reset both banks hold the reset coefficients of the voltage loop's
part.

Loop read port
^^^^^^^^^^^^^^

The loop asserts ``vloop_cfg_coef_rd`` with ``vloop_cfg_coef_addr`` in cycle
t, and ``cfg_vloop_coef_data`` holds the corrected word of the active bank in
cycle t + 1. The data keeps that value until the next read. If the word is
uncorrectable the data is the word as stored and an event is raised (see
`Store errors`_).

Scrub port
~~~~~~~~~~

The scrub engine names one word with ``scrub_cfg_req`` and ``scrub_cfg_addr``
in cycle t. In that cycle the word is read through its decoder and, unless it
is uncorrectable, written back re-encoded at the end of t. ``cfg_scrub_rsp``
reports the step in cycle t + 1. Exactly one of ``done`` and ``dropped`` is
high in that cycle, and both are low in every cycle without a response.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Scrub address
     - Word
   * - 0x00 + i
     - Shadow word i, i = 0 to 27
   * - 0x20 + i
     - Active word i, i = 0 to 27
   * - 0x40 + w
     - Bank 0 word w
   * - 0x48 + w
     - Bank 1 word w
   * - Any other
     - No word. The step is done with no action, and the flags and data are
       zero.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Response field
     - Meaning
   * - ``done``
     - The step was carried out
   * - ``dropped``
     - A host write to the same word, or a commit copy for an active word,
       is decided in cycle t. The host wins, nothing was written back, and
       the engine must retry.
   * - ``corrected``
     - With ``done``, the word had a single error (in a data or a check bit)
       and was repaired
   * - ``uncorrectable``
     - With ``done``, the word had a double error and was left as it was
   * - ``data``
     - With ``done``, the corrected word, coefficients zero-extended. Zero
       otherwise.

Store errors
~~~~~~~~~~~~

A double error seen by the scrub port or by the loop read port is reported on
``cfg_prot_event`` as a ``FLT_STORE_DED`` event, with channel 15 and this
value:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Meaning
   * - [15:14]
     - Store: 0 configuration (shadow or active), 1 coefficients
   * - [13]
     - 1 if the word is in the active coefficient bank
   * - [12:7]
     - Zero
   * - [6:0]
     - Scrub address of the word (for the read port 0x40 + 8 b + w)

A scrub-port event leaves two cycles after its request cycle. A read-port
event also leaves after two cycles, or one cycle later when a scrub-port event
leaves in the same cycle. Each source holds one event, so a second read-port
double error within that one cycle replaces the first. Single errors raise no
event, and the scrub engine counts them. Host reads, host writes and the
commit copy raise no event either. A double error in a word the host reads is
returned as stored.

Where configuration requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting in one cycle
     - Outcome
   * - Host shadow write and a pending commit
     - The write waits until the copy is done, so the copy takes the shadow
       from before the write.
   * - Host coefficient write and a pending commit
     - The write waits until the copy is done and is then checked against
       the bank selected by the commit.
   * - Host write and a scrub step on the same word
     - The host write wins and the scrub step is dropped. The retried step
       reads the word as the host wrote it.
   * - Commit copy and a scrub step on an active word
     - The copy wins and the scrub step is dropped.
   * - Commit copy and a scrub step on a shadow word
     - Both go ahead. The copy takes the corrected value and the scrub step
       writes back the same corrected value.
   * - Host coefficient write and a loop read of the same word
     - The read returns the word from before the write, and reads from the
       next cycle on return the new word. With the rail running this cannot
       happen on the active bank, because such writes are refused.
   * - Bank select and a coefficient write
     - Bank select changes only through a commit, and a coefficient write
       cannot be decided while one is pending. The write is checked against
       the bank that the commit selected.
   * - Commit during a sample
     - The copy waits for a cycle with ``vloop_cfg_idle`` high, so every
       sample uses one configuration and one coefficient bank.
   * - Host read and a commit copy on the same active word
     - The read returns the word from before the copy.
   * - ``COMMIT`` write and a commit copy
     - The copy goes ahead and the commit stays pending for another copy.

Configuration reset
~~~~~~~~~~~~~~~~~~~

``rst_n`` resets every shadow and active word to its reset value, both banks
to their reset coefficients, the unit configs to the decoded reset values,
``commit_pending`` and ``commit_error`` to zero and every output pulse to
zero. A pending commit is lost. While ``rst_n`` is low ``pready`` and
``pslverr`` are low and no transfer is decided.

A transfer that is still presented (``psel`` high) when the reset ends is
decided in the first cycle after the reset, against the reset state, and
completes in the cycle after that. This includes a transfer whose setup or
access phase the reset interrupted, so a host that keeps waiting gets its
answer. A transfer whose ``psel`` falls during the reset changes nothing. A
transfer whose setup is in the first cycle after the reset completes with
zero wait states.
