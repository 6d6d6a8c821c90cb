Tikopia-DPC interface specification
===================================
Tikopia-DPC regulates one 0.8 V rail from up to eight smart power stages. A
window ADC reports the output error every 200 ns, the voltage loop turns it
into a common duty word, and the DPWM spreads that duty over the switching
channels with interleaved turn-on instants. Balance, phase manager, sequencer
and protection act on the DPWM through role and override inputs. Everything
runs on one 80 MHz clock (``clk``), which is also the APB clock and the DPWM
count.

This document specifies what is seen at the ports and through the registers.
The parts for each unit follow the top-level sections and are included at the
end.

Builds
------

One top module, ``tk_dpc_top``, makes both builds from two parameters.

.. list-table::
   :header-rows: 1

   * - Build
     - ``NUM_CH``
     - ``LOG_DEPTH``
     - Default active phases
     - Default spares
   * - Large
     - 8
     - 64
     - 6
     - 2
   * - Small
     - 4
     - 16
     - 3
     - 1

The active and spare counts are configuration fields (``PHASE.active_count``
and ``PHASE.spare_count``), so every channel can run active.

Ports
-----

``N`` is ``NUM_CH``. Every output is driven straight from a flop, with no
logic between the flop and the port other than the majority voter of a
voted register (see `Output flops`_). "Reset" is the value while ``rst_n``
is low and until the first clock edge after the internal reset is released.

.. list-table::
   :header-rows: 1
   :widths: 18 6 8 12 56

   * - Port
     - Dir
     - Width
     - Reset
     - Meaning
   * - ``clk``
     - in
     - 1
     -
     - 80 MHz clock, 12.5 ns
   * - ``rst_n``
     - in
     - 1
     -
     - Asynchronous active-low reset, released inside through a voted
       two-flop reset synchronizer
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     -
     - APB4 control
   * - ``paddr``
     - in
     - 12
     -
     - Byte address, bits [1:0] ignored
   * - ``pwdata``
     - in
     - 32
     -
     - Write data
   * - ``pstrb``
     - in
     - 4
     -
     - Byte write strobes
   * - ``pprot``
     - in
     - 3
     -
     - Accepted and ignored
   * - ``prdata``
     - out
     - 32
     - 0
     - Read data, valid with ``pready`` in the access phase of a read
   * - ``pready``
     - out
     - 1
     - 0
     - Low while the logic is in reset and during the wait states listed in
       the register part
   * - ``pslverr``
     - out
     - 1
     - 0
     - Error response, only together with ``pready``
   * - ``adc_valid``
     - in
     - 1
     -
     - One cycle per sample, every 16 cycles, synchronous to ``clk``
   * - ``adc_error``
     - in
     - 9
     -
     - Signed output error, 2 mV per LSB, positive when the output is below
       the reference, valid with ``adc_valid``
   * - ``adc_ref_code``
     - out
     - 10
     - 0
     - Reference of the window ADC, 1 mV per LSB
   * - ``stage_pwm[N]``
     - out
     - N
     - 0
     - PWM level, 1 is high side on
   * - ``stage_pwm_en[N]``
     - out
     - N
     - 0
     - 1 drives the stage, 0 is tri-state (both FETs off)
   * - ``stage_bias_en[N]``
     - out
     - N
     - 0
     - Bias supply enable of the stage
   * - ``stage_ready[N]``
     - in
     - N
     -
     - Stage ready, asynchronous, synchronized inside by a voted synchronizer
   * - ``stage_isense_valid[N]``, ``stage_isense[N]``
     - in
     - N, 10 each
     -
     - Signed phase current sample, 50 mA per LSB, synchronous to ``clk``
   * - ``stage_temp_valid[N]``, ``stage_temp[N]``
     - in
     - N, 8 each
     -
     - Stage temperature, 1 degC per LSB, synchronous to ``clk``
   * - ``drive_oe``
     - out
     - 1
     - 0
     - Pad output enable of every ``stage_*`` output
   * - ``drive_claim``
     - out
     - 1
     - 0
     - Pulls the shared drive-enable line
   * - ``drive_line``
     - in
     - 1
     -
     - Readback of the shared drive-enable line, asynchronous, voted
       synchronizer
   * - ``ctrl_id``
     - in
     - 1
     -
     - Strap, 0 or 1, static
   * - ``xs_tx``
     - out
     - 1
     - 1
     - Cross-strap serial output, 10 Mb/s, idle high
   * - ``xs_rx``
     - in
     - 1
     -
     - Cross-strap serial input, asynchronous
   * - ``rail_en``
     - in
     - 1
     -
     - Enable pin, asynchronous, voted synchronizer. The low time that
       stops the rail is given in the sequencer part (Enable pin).
   * - ``trk_valid``, ``trk_code``
     - in
     - 1, 10
     -
     - Tracking reference, 1 mV per LSB, synchronous to ``clk``
   * - ``pgood``
     - out
     - 1
     - 0
     - Power-good
   * - ``irq``
     - out
     - 1
     - 0
     - Level interrupt, high while any unmasked fault status bit is set

Output flops
~~~~~~~~~~~~

The outputs that decide whether a stage is driven come from voted registers
(three flops and a majority voter, ``tk_tmr_reg``). The three flops load the
same value, so the voted output changes at most once per edge, and it
carries no glitch. The others come from single flops.

.. list-table::
   :header-rows: 1
   :widths: 26 36 10 28

   * - Port
     - Register
     - Voted
     - Loaded from
   * - ``stage_pwm``, ``stage_pwm_en``
     - ``u_pins_tmr`` of each DPWM channel's drive gate
     - yes
     - The guard's next level and the next cycle's drive gate (DPWM part,
       Pin flops)
   * - ``stage_bias_en``
     - ``u_bias`` of the phase manager
     - yes
     - The next roles
   * - ``drive_oe``, ``drive_claim``
     - ``u_oe`` and ``u_claim`` of the ownership state machine
     - yes
     - Its next state
   * - ``xs_tx``
     - The line flop of the cross-strap transmitter
     - no
     - The bit being sent
   * - ``pgood``, ``adc_ref_code``
     - Sequencer flops
     - no
     - The power-good decision and the next reference
   * - ``irq``
     - Protection flop
     - no
     - The next fault status and the mask
   * - ``prdata``, ``pready``, ``pslverr``
     - Flops of the APB slave
     - no
     - The read data, and the next state of its voted handshake state
       machine

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Unit
   * - DPWM count
     - 8-bit counter, period 96 to 255, reset 192
     - 12.5 ns
   * - Duty word
     - unsigned 12 bits, integer count in [11:4], dither fraction in [3:0]
     - 1/16 count (0.78125 ns)
   * - Output error ``adc_error``
     - 9-bit signed, positive when the output is below the reference
     - 2 mV
   * - Reference ``adc_ref_code``, target, thresholds in mV
     - unsigned 10 bits
     - 1 mV
   * - Phase current
     - 10-bit signed
     - 50 mA
   * - Total current
     - 13-bit signed
     - 50 mA
   * - Stage temperature
     - 8-bit unsigned
     - 1 degC
   * - Timestamp
     - 32-bit free-running count, wraps
     - 1 us

The output voltage in millivolts is ``adc_ref_code - 2 * adc_error``. A
clipped code (-256 or +255) still gives the right direction for protection.

Reset
-----

``rst_n`` resets the whole block; there is no second clock or reset domain.
While ``rst_n`` is low, and for two clock edges after it rises, every stage
output is tri-stated and unbiased (``stage_pwm_en``, ``stage_bias_en`` and
``stage_pwm`` low), ``drive_oe`` and ``drive_claim`` are low, ``xs_tx`` is
high, ``pgood`` and ``irq`` are low, and the APB slave holds ``pready`` low,
so no transfer is accepted while the logic behind it is in reset. An APB
transfer whose ``psel`` falls while the logic is in reset changes nothing. A
transfer that is still presented when the internal reset is released, and one
that starts in the first cycle after ``rst_n`` rises, is decided then against
the reset state, completes after its wait states and reads the reset value of
its register.

After reset every configuration register holds its reset value, both
coefficient banks hold their reset coefficients, the sequencer is in OFF and
the rail is off. The host starts the rail by setting ``CTRL.sw_en`` (or, with
``CTRL.en_pin_sel`` set, through ``rail_en``) and writing ``COMMIT``.
A reset also clears every channel role, RETIRED included, and the fault log.
A controller without a twin to take the roles from therefore needs the host
to write its failed phases into ``RETIRE`` and commit it before the rail is
enabled (see the phase manager part, Host retire mask).

Drive ownership
---------------

A controller drives its stage pins only while it owns the drive: it holds
``drive_claim`` and reads ``drive_line`` asserted, and then ``drive_oe`` is
high. The cross-strap unit (``u_redund``) decides ownership with the twin over
the shared line and the cross-strap link, as the redundancy part describes.
After reset a controller listens for ``hb_timeout_us`` + ``holdoff_us`` before
it may claim (redundancy part, Rules). A controller with no twin therefore
becomes owner shortly after that time, once its
arbitration pulse and confirm step are done, and it then sends heartbeats on
``xs_tx`` that nobody answers.

Main path
---------

The main path runs from the ADC port to the channel duty registers in at most
8 cycles. The cycle in which ``adc_valid`` is high is cycle 0, and the duty
registers of every switching channel hold the new value in cycle 7.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - ``adc_valid`` and ``adc_error`` at the port
   * - 1
     - Sample registered
   * - 2
     - Spike rejection decision, filtered sample to transient path,
       protection, sequencer and phase manager
   * - 3
     - AVP correction gives e[n]
   * - 4
     - d * e[n] registered
   * - 5
     - Sum of d * e[n] and the branch states, saturated to 24 bits
   * - 6
     - Clamp, rounding to the duty word and anti-windup give u[n]
   * - 7
     - Mixer adds each channel's trim and join limit, clamps and writes the
       channel duty registers

The duty registers are the verification observation point for this budget.
They are visible as the internal signal ``dpwm_all_chan_duty`` of
``tk_dpc_top`` (one duty word per channel). The two per-channel terms that
the mixer adds to the loop's word are visible too, the balance trim as
``bal_dpwm_trim`` and the sample correction c_k as
``u_dpwm.u_mixer.equal_corr`` (7-bit two's complement).

Where requests meet
-------------------

The table gives the outcome wherever two requests can meet on one address or
resource in one cycle. Details are in the unit parts.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - Host shadow write and a pending commit
     - The write waits with ``pready`` low until the copy is done, then
       writes the shadow. The commit copies the values from before the write.
   * - Host write and a scrub write-back on the same word
     - The host write wins. The scrub step is dropped and retried at its next
       turn, and it reads the word as the host wrote it.
   * - Host coefficient write and a coefficient read by the loop on the same
     - A write to the active bank while the rail runs is refused with
       PSLVERR, so the two cannot meet in operation. With the rail off the
       read in the write's cycle returns the old word and later reads the new
       one.
   * - Bank select and a coefficient write
     - Bank select changes only through a commit. A coefficient write in the
       cycle of the commit's copy goes to the bank that was inactive before
       the copy, and is refused with PSLVERR if that bank becomes active while
       the rail runs.
   * - Commit during a sample
     - The copy waits for the voltage loop's next idle cycle, at most 16
       cycles, so every sample is computed with one consistent configuration
       and coefficient bank.
   * - Fault events from several units in one cycle
     - Each source has its own pending flag. Pending events are written one
       per cycle in fixed source order (protection's own detectors, balance
       channels 0 upward, phase manager, configuration, fault log, scrub,
       cross-strap unit), each stamped with the timestamp of the cycle in
       which it is written. A source that raises again while its event still
       waits has the new event counted in its lost event count, which the
       host reads, so no event is lost without a trace.
   * - Fault log write, host log read and log scrub on the log's one port
     - A log write goes first, a host read waits with ``pready`` low for a
       free cycle, and a scrub step takes a cycle that neither uses. A host
       read held off by a write holds the event drain back for one cycle, so
       it waits at most one cycle however many events are pending. A scrub
       step needs two cycles (read, then write-back) and is dropped and
       retried when a write or a host read takes either of them.
   * - Telemetry read and a telemetry update
     - The read returns the value from before the update.

Upset injection points
----------------------

Tests inject single upsets with force and release on the signals below, named
from ``tk_dpc_top``. Every voted register is an instance of ``tk_tmr_reg``
whose three copies are ``copy0_q``, ``copy1_q`` and ``copy2_q``. A single bit
flipped in one copy for one cycle must change no output and must raise the
unit's nibble of ``TMR_STATUS`` (the redundancy unit counts in
``XS_STATUS.tmr_count`` instead). A SECDED word is ``{check, data}`` with the
data in the low bits. One flipped bit must be corrected on every read and
repaired by the scrub engine within one pass (4,096 cycles), and two flipped
bits in one word must raise a STORE_DED event.

.. list-table::
   :header-rows: 1
   :widths: 18 47 35

   * - Unit
     - Voted register
     - Holds
   * - Sequencer
     - ``u_seq.u_state_reg``, ``u_seq.u_ramp_ref_reg``, ``u_seq.u_div_reg``,
       ``u_seq.u_pg_reg``, ``u_seq.u_hiccup_reg``, ``u_seq.u_sample_cnt_reg``,
       ``u_seq.u_xs_reg``, ``u_seq.u_prebias_reg``, ``u_seq.u_first_reg``,
       ``u_seq.u_diode_reg``, ``u_seq.u_stall_reg``, ``u_seq.u_pin_reg``,
       ``u_seq.u_ff_ref_reg``
     - State, ramp reference, ramp divider, power-good timer, hiccup delay,
       pre-bias sample count, takeover flags, pre-bias time limit,
       first-period count, ramp start value and the ends of diode emulation
       and pacing, cycles the ramp was held back, low count of the enable
       pin, reported reference of the feed-forward
   * - Protection
     - ``u_protect.u_ctrl_reg``, ``u_protect.u_timers_reg``,
       ``u_protect.u_ot_reg``, ``u_protect.u_log.u_ptr_reg``,
       ``u_protect.u_slot_reg``, ``u_protect.u_lost_reg``,
       ``u_protect.u_sticky_reg``, ``u_protect.u_phase_fault_reg``
     - Fault state and retry count, OV hold and retry-clear timers,
       overtemperature counts, fault log pointers and clearing walk, the
       pending flag, code and channel of every event slot, lost event counts,
       sticky fault status, the overtemperature phase fault output
   * - Phase manager
     - ``u_phase_mgr.g_chan[k].u_role``, ``u_phase_mgr.g_chan[k].u_timer``,
       ``u_phase_mgr.u_mode``, ``u_phase_mgr.u_shed_dwell``,
       ``u_phase_mgr.u_skip_dwell``, ``u_phase_mgr.u_skip_run``,
       ``u_phase_mgr.u_demand``, ``u_phase_mgr.u_count``,
       ``u_phase_mgr.u_join_duty``, ``u_phase_mgr.u_flags``
     - Channel roles and ready timers, loop mode, dwell counters, wake-up
       queue and join ramp
   * - DPWM
     - ``u_dpwm.u_master.u_count_tmr``, ``u_dpwm.u_master.u_limits_tmr``,
       ``u_dpwm.u_master.u_tick_tmr``, ``u_dpwm.u_offset.u_seq_tmr``,
       ``u_dpwm.g_chan[k].u_channel.u_state_tmr``,
       ``u_dpwm.g_chan[k].u_channel.u_modulator.u_pipe_tmr``,
       ``u_dpwm.g_chan[k].u_channel.u_guard.u_state_tmr``,
       ``u_dpwm.g_chan[k].u_channel.u_gate.u_bias_tmr``,
       ``u_dpwm.u_mixer.u_duty_tmr``, ``u_dpwm.u_mixer.u_common_tmr``,
       ``u_dpwm.u_mixer.g_equal[k].u_equal_tmr``
     - Master counter, derived limits, period tick, offset recompute
       sequencer, channel counter and state, on-time pipeline and dither
       accumulator, guard state, bias history, duty registers, sample
       correction word pipeline, sum and count, and channel k's latched
       words, error, step and integrator
   * - Transient path
     - ``u_transient.u_state``, ``u_transient.u_timer``,
       ``u_transient.u_rearm``, ``u_transient.u_history``
     - Override state, override timer, rearm count, slope history
   * - Balance
     - ``u_balance.g_persist[k].u_persist``,
       ``u_balance.u_detect.g_chan[k].u_count``,
       ``u_balance.u_detect.u_strobe``, ``u_balance.u_neg_raised``,
       ``u_balance.u_phase_fault``
     - Overcurrent persistence count of channel k, detector counts, period
       flags and pending fault of channel k, the detectors' tick and sample
       strobes, registered roles and mode and loaded flags, the flags that
       allow one NEG_CURRENT event per period, the phase fault output
   * - Voltage loop
     - ``u_vloop.u_sched.u_step``, ``u_vloop.u_sched.u_avp_state``,
       ``u_vloop.u_capture.u_spike_count``,
       ``u_vloop.u_capture.u_settle_count``,
       ``u_vloop.u_capture.u_seed_pending``
     - Sample schedule, AVP slot, spike and settle counts
   * - Configuration
     - ``u_cfg.u_apb.u_fsm``, ``u_cfg.u_commit.u_fsm``
     - APB and commit state
   * - Scrub
     - ``u_scrub.u_slot``, ``u_scrub.u_walk``
     - Step slot and walk address
   * - State mirror
     - ``u_redund.u_mirror.u_send_reg``, ``u_redund.u_mirror.u_sent_reg``,
       ``u_redund.u_mirror.u_rx_reg``, ``u_redund.u_mirror.u_adopted_reg``,
       ``u_redund.u_mirror.u_age_reg``
     - Send position and set number, last sent set and its compared fields,
       staging position, ``set_valid`` and adopted set number, image age
   * - Redundancy
     - ``u_redund.u_own.u_ctrl``, ``u_redund.u_own.u_claim``,
       ``u_redund.u_own.u_oe``, ``u_redund.u_sched.u_ctrl``,
       ``u_redund.u_align.u_ctrl``, ``u_redund.u_frame_tx.u_ctrl``,
       ``u_redund.u_frame_tx.u_phy.u_ctrl``, ``u_redund.u_frame_rx.u_ctrl``,
       ``u_redund.u_frame_rx.u_phy.u_ctrl``
     - Ownership state and its timers, ``drive_claim`` and ``drive_oe`` pad
       registers, transmit schedule, master count alignment, link framing
       and byte timing

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - SECDED word
     - Width
     - Contents
   * - ``u_cfg.u_regs.g_word[i].shadow_code_q``
     - 39
     - Shadow of configuration register i
   * - ``u_cfg.u_regs.g_word[i].active_code_q``
     - 39
     - Active copy of configuration register i
   * - ``u_cfg.u_coef.g_word[j].coef_code_q``
     - 24
     - Coefficient word, j = 8 * bank + word
   * - ``u_protect.u_log.u_ram.mem[i]``
     - 64
     - Fault log slot i (an array element of the RAM model)

The state mirror's images carry one parity bit per byte instead:
``u_redund.u_mirror.snap_q`` (the owner's snapshot), ``stage_q`` (the staging
image) and ``image_q`` (the adopted image), each with its ``*_parity_q``. One
flipped bit must raise ``mirror_parity_err``, skip the set in the snapshot or
the staging image, and clear ``set_valid`` in the adopted image until the
next set is adopted.

The synchronizers of ``stage_ready[k]``, ``drive_line`` and ``rail_en`` are
three two-flop synchronizers behind a voter. Their flops are
``g_ready_sync[k].u_ready_sync.g_copy[c].u_sync.meta_q`` and ``.sync_q``
(c = 0 to 2), ``u_drive_line_sync.g_copy[c].u_sync.meta_q`` and ``.sync_q``,
and ``u_rail_en_sync.g_copy[c].u_sync.meta_q`` and ``.sync_q``. The reset
synchronizer is voted the same way, and its flops are
``u_rst_sync.g_copy[c].meta_q`` and ``.sync_q`` (c = 0 to 2). An upset in any
of these flops must cut no pulse, change no role, change no sequencer state
and reset nothing.

The interleave offset table ``u_dpwm.u_offset.table_q[k]`` is neither voted
nor SECDED. It is rewritten from the voted configuration at least once every
2,016 cycles, so an upset in it is repaired within 2,027 cycles, and the
channel starts at its own offset again within 3,051 cycles. The walk's
``u_dpwm.u_offset.recip_q``, ``period_q``, ``step_q`` and ``sum_q`` are
repaired by the same rewrite.

A few other DPWM registers are single, because they are rewritten so often
that the effect of an upset is gone well within one pass. The DPWM part
gives the effect of each.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Register
     - Effect gone after
   * - ``u_dpwm.u_mixer.equal_corr[k]``
     - The next duty update, at most 16 cycles
   * - ``u_dpwm.g_chan[k].u_channel.place_start_q``
     - The channel's next period start
   * - ``u_dpwm.g_chan[k].u_channel.place_acc_q``,
       ``place_acc_next_q``
     - Never changes the mean offset, the carry pattern of the fraction
       is left in another phase
   * - ``u_dpwm.layout_mirror_q``
     - One cycle

The fault log words of slots that hold no entry are scrubbed too. A single or
double error there is repaired by the next scrub step of the slot, within one
pass, and counted as corrected.

Plant-side models
-----------------

The testbench models follow these interfaces.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - Behaviour
   * - Window ADC
     - One conversion every 16 cycles (5 MSa/s). The sample delivered with
       ``adc_valid`` in cycle t is round((R - Vout) / 2 mV) clipped to
       [-256, 255], where R is ``adc_ref_code`` at cycle t - 16 (the start of
       the conversion) and Vout is the output at that instant. After a
       reference change the first sample taken against the new reference
       therefore arrives within two sample periods.
   * - Stage ready
     - ``stage_ready`` rises a ready delay (10 us in the default model) after
       ``stage_bias_en`` rises, and stays high for a bias hold-up time (5 us)
       after it falls.
   * - Stage current
     - A sample every 16 cycles with ``stage_isense_valid``, the
       instantaneous phase current, saturated to 10 bits.
   * - Stage temperature
     - A sample every 80 cycles with ``stage_temp_valid``.
   * - Tri-state
     - ``stage_pwm_en`` low turns both FETs off, and the inductor current
       freewheels through the body diodes toward zero.
   * - Plant
     - Averaged per-phase buck with 5 V in, 220 nH per phase, 12 A stages,
       3 mF output and a few milliohm per phase.

Fault codes
-----------

Every unit reports faults as events with a code, a channel (15 when none) and
a 16-bit value. The code is also the bit position in ``FAULT_STATUS`` and
``IRQ_MASK``.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Source
   * - 1
     - OV
     - protection
   * - 2
     - UV
     - protection
   * - 3
     - OC_TOTAL
     - protection
   * - 4
     - OC_PHASE
     - balance
   * - 5
     - NEG_CURRENT
     - balance
   * - 6
     - OT
     - protection
   * - 7
     - STUCK
     - balance
   * - 8
     - OPEN
     - balance
   * - 9
     - SHORT
     - balance
   * - 10
     - READY
     - phase manager
   * - 11
     - SPARE_EXHAUSTED
     - phase manager
   * - 12
     - STORE_DED
     - configuration, scrub
   * - 13
     - HICCUP
     - protection
   * - 14
     - LATCHED
     - protection
   * - 15
     - TMR
     - scrub
   * - 16
     - XS_LINK
     - redundancy
   * - 17
     - OWNER
     - redundancy
   * - 18
     - CFG_MISMATCH
     - redundancy
   * - 19
     - LOG_OVERFLOW
     - protection
   * - 20
     - START_FAIL
     - protection
   * - 21
     - RETIRE_MASK
     - phase manager

Units
-----

.. include:: interface/registers.rst

.. include:: interface/vloop.rst

.. include:: interface/transient.rst

.. include:: interface/balance.rst

.. include:: interface/dpwm.rst

.. include:: interface/phase_mgr.rst

.. include:: interface/seq.rst

.. include:: interface/protect.rst

.. include:: interface/telemetry.rst

.. include:: interface/redundancy.rst

.. include:: interface/library.rst
