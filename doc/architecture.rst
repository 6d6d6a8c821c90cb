Tikopia-DPC architecture
========================

Tikopia-DPC is a digital controller for an eight-phase buck converter that
feeds the 0.8 V core of a radiation-tolerant FPGA. We sample the output error
with a window ADC at 5 MSa/s, run a three-pole three-zero compensator on it,
and drive the smart power stages with interleaved PWM at 0.78 ns effective
resolution. The controller retires a failed phase and swaps in a cold spare
under load, and a twin controller on the cross-strap takes over when this one
dies. Everything runs on one 80 MHz clock, and every control state machine is
triple-voted.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Module
     - What it does
   * - Configuration
     - ``tk_cfg``
     - APB4 slave, shadow and active registers, commit, two coefficient banks,
       status readback
   * - Scrub
     - ``tk_scrub``
     - Walks every SECDED word, repairs single errors, counts, CRC of the
       committed configuration, TMR disagreement counts
   * - Voltage loop
     - ``tk_vloop``
     - ADC capture, spike filter, AVP load line, compensator
   * - Transient path
     - ``tk_transient``
     - Step detection on the filtered error, all-on and blanking, handback
   * - Current balance
     - ``tk_balance``
     - Stage samples, per-phase averages, trims, per-phase overcurrent and
       negative current, stuck-sensor, open-phase and shorted-phase
       detectors (``tk_balance_detect``)
   * - DPWM
     - ``tk_dpwm``
     - Duty mixer, offset table, one channel per phase, output guard and drive
       gate
   * - Phase manager
     - ``tk_phase_mgr``
     - Channel roles, retirement, phase count, with the fault-event queue
       (``tk_pm_events``) and the pre-bias duty product (``tk_pm_prebias``)
   * - Sequencer
     - ``tk_seq``
     - Reference, pre-bias start, ramp, tracking, margining, power-good, soft
       stop, hiccup and latch-off states, with the margined target
       (``tk_seq_goal``) and the pre-bias average (``tk_seq_prebias_avg``)
   * - Protection
     - ``tk_protect``
     - OV, UV, total overcurrent, overtemperature, hiccup retries, fault
       events and interrupt

Shared definitions (widths, enums, register layout and the per-unit config
structs) live in ``tk_pkg``. The configuration unit decodes the active
registers every cycle and hands each unit its own struct, so a unit never sees
a register address. The library holds the wrappers that a technology port
replaces: one-port RAM, clock gate, synchronizers, reset synchronizer, the
SECDED codec and ``tk_tmr_reg``.

Main path
---------

The path that matters for the loop bandwidth is the one from the ADC pins to
the DPWM duty registers. It takes eight cycles, cycle 0 being the one with
``adc_valid`` high.

The sample is registered in cycle 1, and in cycle 2 the spike filter decides
whether to keep it or replace it with the last accepted value. The filtered
sample leaves the loop here, because the transient path, protection, the
sequencer and the phase manager all want it early. Cycle 3 subtracts the AVP
term and gives e[n]. Cycle 4 multiplies by d, cycle 5 adds the three branch
states with saturation, and cycle 6 clamps, rounds to the 12-bit duty word and
decides anti-windup. In cycle 7 the DPWM mixer adds each channel's trim and
sample correction, limits a joining channel to its ramp, clamps and writes
the channel duty registers.

The compensator is in parallel form, u[n] = d e[n] + x0[n] + x1[n] + x2[n],
with an integrator branch whose pole is exactly one and two first-order
branches. Only the d e[n] product is on the sample's path. The branch states
depend on e[n] but not on the next sample, so the two 18x18 multipliers update
them in the idle cycles after u[n] is out. We picked this form over direct form
I because 18-bit coefficients cannot hold the integral gain of a direct form
near z = 1 (see the review table, R7). The word widths come from a sweep
against double precision, documented in ``compensator_sizing.rst``.

The sequencer also tells the loop about every 1 mV step of the reference,
and the loop adds that step's duty change to x0 at its next commit while the
integrator holds. The output then follows a reference ramp without the lag
that an integrator alone would need to be driven along it, and nothing is
left in x0 to unwind when the ramp stops.

Sixteen cycles separate two samples, so the loop is idle for most of them.
Commits of the configuration and bank switches happen in those idle cycles,
and every sample therefore sees one consistent set of coefficients.

DPWM and channel roles
----------------------

Each channel has its own 8-bit period counter and uses trailing-edge
modulation. The high-side pulse starts when the channel's counter passes zero
and lasts the integer part of the duty word plus the carry of a 4-bit
sigma-delta accumulator, which gives an average resolution of 1/16 count. The
offset table places the zero crossings at k * PERIOD / N for the switching
channels in channel order, with four fractional bits handled by the same kind
of carry, so five and seven phases interleave as evenly as two, three, four,
six and eight.

A channel's role decides whether it may switch. Roles that start switching or
stop it gracefully take effect at the channel's own period start, in front of
the output guard. The guard, the last stage of every channel, keeps every high
pulse and every gap at least as long as the configured minimum, whatever its
inputs do. Only retirement, a protection shutdown and the negative current
limit tri-state a channel at once. Behind the guard a drive gate forces the
stage to tri-state unless the role allows switching, the stage is ready, its
bias has been enabled and this controller owns the drive. A bound checker
asserts that gate.

Sequencing and protection
-------------------------

The sequencer owns the reference. At start it puts the window ADC at 512 mV
with nothing switching, averages 16 samples to learn the pre-biased output,
and ramps from there to the target, up in diode emulation and down in CCM with
the negative current limit on. Whenever the reference jumps by more than one
ramp step, the loop discards the ADC's settling samples and restarts its
filters from the first sample taken against the new reference (R3).

Protection compares every filtered sample and every current average with its
thresholds and owns the fault response. It tells the sequencer to hiccup,
counts failed restarts and latches the rail off after the retry limit. Every
unit reports faults as one-cycle events, and protection keeps a pending flag
per source, so events that arrive together are written out one per cycle and
none is lost.

Protected state
---------------

The shadow registers, the active registers and both coefficient banks are
SECDED words. Every read goes through a decoder, and the scrub engine walks
every word, reads it, corrects it and writes it back as one step, so a single
upset is repaired within one pass. A pass over the configuration store takes
well under the 4,096-cycle budget. The shadow registers are included because a
commit would otherwise copy an upset shadow word into the active store with
fresh check bits.

Every control state machine keeps its state in ``tk_tmr_reg``, three copies
with a majority voter that feeds the next-state logic. The voted state
includes every counter, timer and queue that decides a transition, the DPWM
period tick, each DPWM channel's period counter, on-time pipeline and
guard state, and the DPWM duty registers and sample correction, whose upset
could move a phase by amperes for longer than a scrub pass. A single upset is outvoted at
once and overwritten one cycle later. Datapath registers such as the
compensator states and averages are not voted, because the closed loop absorbs
an upset in them. The asynchronous inputs that gate the drive (stage ready and
the drive line) enter through three voted synchronizers, so one upset in a
synchronizer flop cannot cut a pulse.

Clock gating
------------

The compensator datapath, the balance averaging and trims, and the scrub
engine sit behind clock gate wrappers with registered enables. ADC capture,
the transient path, protection, the DPWM, the phase manager and the sequencer
are never gated. At light load the rail runs one phase in pulse skipping and
the gated groups should be enabled in no more than 15 % of cycles.

Redundancy
----------

Two controllers share the stages. Only the owner drives, and ownership is
decided on the shared drive-enable line itself, so a lost or corrupted frame
on the cross-strap can delay a takeover but never gives two owners. The
protocol is specified in the redundancy part of the interface document.

The unit ``tk_redund`` wraps the link layer, the ownership state machine
(``tk_redund_own``), the transmit scheduler (``tk_redund_sched``), the state
mirror (``tk_redund_mirror``) and the alignment of a standby's master counter
(``tk_redund_align``). The state machine keeps its state and every timer in one
voted register, and ``drive_claim`` and ``drive_oe`` come straight from voted
registers of their own, so a single upset never reaches a pad. The scheduler
hands the owner's OFFER and every frame of a handing-over owner to the
transmitter two cycles before the master count wraps, so the frame leaves at
count 0 and the standby can place its own count from the frame's arrival
alone. The unit testbench (``dv/unit/xs_core``) runs two units on clocks a few
hundred ppm apart through a channel that drops, cuts and flips frames.

Three small Murphi models, run by ``make model``, check the protocol. The
message-level model has two controllers, a link that loses any frame, deaths
and power-ups at any moment and the planned handover. The cycle-level model
has the claim race through two-flop synchronizers, with late samples and
changes of the edge order between the two clocks. The retirement model has
the RETIRE frames and the standby's sticky mask. The models give these
rules:

* The claim pulse of ID 0 must exceed that of ID 1 by the drain plus the
  late samples per edge plus two cycles, and with the shared line's delay
  of up to 8 cycles the claim lengths are 20 and 4 cycles. With a 19-cycle
  pulse the model finds a race in which both controllers win.
* A claimer ignores the first samples after its own pulse, until its own
  release has crossed the line and its synchronizer has drained (11
  cycles), and only then samples its window.
* An armed standby claims only after several consecutive released samples, so
  one upset in its synchronizer cannot start a claim while the owner drives.
* A heartbeat disarms an armed standby. A lost offer or accept therefore ends
  with the old owner still owning and the standby disarmed, and a late accept
  is ignored.
* A controller that is still listening after power-up ignores a token offer.
