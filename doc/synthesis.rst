Synthesis
=========

The whole controller is synthesized flat for IHP SG13G2 at the slow corner of
the standard cells (1.08 V, 125 °C) and timed against the single 80 MHz clock
of ``syn/tk_dpc.sdc`` (12.5 ns, 0.25 ns uncertainty, port delays of 4 ns).
``make synth`` runs the large build (eight channels, 64-entry fault log) and
the small build (four channels, 16-entry fault log) one after the other, and
fails if either misses timing or loses a register that must stay. Every figure
in this document was measured by ``make synth`` on the RTL as it stood when
this document was written, those of the section without the margin by
``make synth SYNTH_MARGIN=``, and those of the layout section by
``make pnr``. ``tools/README.rst`` says which tool runs each step and what
each output file holds.

How a run is set up
-------------------

Synthesis reads the PDK's technology and cell LEF, so that wire loads come
from the process layers and a rough placement. Without them it falls back on
the Liberty file's wire load model. On an earlier state of the RTL, ``make
synth`` without the LEF gave 161,784 cells and a worst slack of -239 ns, and a worst path that missed by so
much that synthesis gave up on the clock and let the whole netlist grow.

Registers keep the polarity of the source, so that an equivalence check can
pair registers by name. The library has no flip-flop with a set pin, so a register
that resets to one is stored inverted in a flip-flop with a clear pin. That is
the only inversion allowed, and the run fails on any other.

The copies of every voted register (``tk_tmr_reg``) carry keep attributes. The
run reads the register record and fails if any copy bit was merged or removed,
or if the three copies of one instance kept different numbers of bits.

Synthesis trades any slack it sees against its own layout estimate for
area. Left alone it builds the deepest paths to meet that estimate by a few
picoseconds, and a static timing of the same netlist, with ideal clocks and
wires estimated by fan-out, then misses by 1.3 ns to 1.8 ns. We therefore
build the netlist under a margin (``syn/tk_dpc_margin.sdc``, a 20 % late
derate on data paths) and clear it again before any report. The margin was
first set to 12 % from the gap that runs without it showed. Once the fault log
and telemetry were added, the large build missed by 0.46 ns on the 18x18
multiply of the compensator with 12 %, so the margin was raised to 20 %. Both
values were chosen from results. The clock is never relaxed, and every slack
in this document is against ``syn/tk_dpc.sdc`` alone.
``make synth SYNTH_MARGIN=`` runs without the margin.

A run passes when both of these are zero or positive:

* the worst setup slack of static timing on the netlist, at 12.5 ns;
* the least slack of the layout estimate, which also counts the clock tree and
  the buffers at the ports.

Results
-------

================================== ================= =================
Figure                             Large build       Small build
================================== ================= =================
Cells                              168,127           115,806
Flip-flops                         25,322            16,644
Worst setup slack                  +0.695 ns         +0.735 ns
Least slack of the layout estimate +0.493 ns         +0.416 ns
Failing endpoints                  0 of 46,472       0 of 32,203
Voted registers                    141               105
Flip-flops in their copies         10,962            7,089
================================== ================= =================

These figures come from ``make synth`` on the RTL of this revision. The
previous run (166,270 cells, 25,044 flip-flops and +0.352 ns in the large
build) came before the host retire mask, the transient path's arming and
bounded handback, the standby's x0 marks, the 10-cycle claim pulse with the
planned-drop limit and the takeover strobe from the ownership machine, which
together add about 1,900 cells and 280 flip-flops.

The large build holds 64 fault-log entries of 64 bits in flip-flops (4,096
bits, at the limit below which the RAM wrapper keeps flops), which is most of
the difference in flip-flops between the builds.

The worst path of the large build now runs from the unpacked sequencer
configuration ``u_cfg.u_unpack.unit_cfg_q`` to the voted takeover flags
``u_seq.u_xs_reg``. In the small build it runs in the compensator, from a
coefficient register ``u_vloop.u_comp.coef_a_q`` to the product register
``product_a_q``. The transient path's bounded handback, from the total
current into the preload, came down from +1.218 ns to +0.735 ns. The
figures of a run move by a few tenths of a nanosecond with small changes of
the RTL.

In an earlier run the worst path of the large build (+0.025 ns) ran in the
sequencer, from the voted pre-bias sample counter ``u_seq.u_sample_cnt_reg``
through the pre-bias average, the ramp value and the reference step to the
voted takeover flags ``u_seq.u_xs_reg``. The average loads the ramp register
only in PREBIAS cycles that stay in PREBIAS or leave it for a state other than
RAMP, and in those cycles neither the reference nor the reference step reads
the next ramp value. The average now goes straight into the ramp register
beside that value instead of through it, which changes no cycle of the
sequencer. A run of the equivalence checker by hand, outside any make target,
proved the previous sequencer RTL equal to a unit netlist synthesized from the
new RTL, from a reset and with registers not paired.

The worst slack under each instance of the top is given below. The rows in
brackets hold the endpoints that lie in no unit: output ports, and the top's
own synchronizers, whose reset pins are timed from the reset synchronizer.

=================== =========== =========== ===========================================================
Unit                Large build Small build Worst path of the large build
=================== =========== =========== ===========================================================
``u_seq``           +0.695 ns   +0.781 ns   ``u_cfg.u_unpack.unit_cfg_q`` to ``u_xs_reg`` (voted)
``u_vloop``         +0.709 ns   +0.735 ns   ``u_comp.shift_q`` to ``u_comp.x0_next_q``
``u_transient``     +0.735 ns   +1.480 ns   ``u_balance.bal_all_itotal`` to ``trans_vloop_preload``
``u_dpwm``          +0.920 ns   +1.054 ns   ``u_mixer`` voted correction to the voted common word
``u_telemetry``     +1.007 ns   +1.069 ns   ``avg_shift_q`` to ``iout_avg_q``
``u_cfg``           +1.312 ns   +1.408 ns   ``paddr`` to a shadow codeword, the host write
``u_timebase``      +1.318 ns   +1.600 ns   ``u_prescale`` (voted) to ``timestamp_q``
``u_balance``       +1.382 ns   +1.465 ns   ``stage_isense_valid`` to ``share_q``
``u_phase_mgr``     +1.530 ns   +3.023 ns   ``g_chan[0].u_role`` (voted) to ``pm_dpwm_n_active``
``u_protect``       +2.269 ns   +2.370 ns   the log RAM model's read data to a log word
``u_redund``        +3.158 ns   +3.195 ns   ``u_align.u_ctrl`` (voted) to ``u_own.u_ctrl`` (voted)
``u_scrub``         +4.245 ns   +3.515 ns   ``u_walk`` (voted) to ``cfg_crc_q``
(outputs)           +5.435 ns   +5.546 ns   ``u_redund.u_own.u_oe`` (voted) to ``stage_pwm``
(synchronizers)     +9.031 ns   +9.071 ns   ``u_rst_sync.sync_q`` to a synchronizer's reset pin
=================== =========== =========== ===========================================================

Without the margin
------------------

``make synth SYNTH_MARGIN=`` was run on an earlier state of the RTL, before
the fault log, telemetry and the registered operand selects. Both builds
failed then (large -1.756 ns with 146 failing endpoints, small -1.505 ns with
139), with the misses on the paths that the estimate met by a few
picoseconds, nearly all in the compensator. It was not repeated on the RTL of
this document.

Compensator rounding
--------------------

The compensator rounds a product by an arithmetic shift with round half up and
then saturates it to the 24-bit accumulator, before it adds the result to a
state. Written directly, a 37-bit rounding adder sits ahead of the saturation
compare and the state adder. We now shift first, take the bit below the cut as
the round bit, decide the saturation on the shifted value, and let the round
bit enter the state adder as a carry (``round_sat`` in ``tk_vloop_pkg``). The
values are the same bit for bit. A formal comparison of the helper with the
direct form, over every 36-bit product and every shift, found no difference,
and the compensator and voltage loop tests pass unchanged. With the margin in place, the branch update
(``x1_next_q``) of the small build went from -0.115 ns before the change to
+0.382 ns in the run above. Other units changed between those two runs as
well.

Layout
------

Both builds are far past the 40,000 cells up to which a block is laid out
whole (166,270 and 113,494 cells above), so we lay out the controller unit by
unit. ``make pnr`` takes each unit that ``tk_dpc_top`` instantiates through
synthesis, placement, clock tree, routing and extraction on its own, at the
large build's parameters (eight channels, 64-entry fault log), with one shared
layout configuration (``pnr/config.mk``) and one SDC (``syn/tk_unit.sdc``).
The timebase and the top's synchronizers are left out, because they are a few
hundred cells with no logic between flops. ``make pnr PNR_UNITS="vloop dpwm"``
runs a subset.

The unit SDC keeps the rules of ``syn/tk_dpc.sdc``. The clock is the same
12.5 ns with 0.25 ns of uncertainty, every input (the synchronized reset
included) has a maximum delay of 4.0 ns and a minimum of 0.5 ns, and every
output the same. Inputs are driven by ``sg13g2_buf_1`` and outputs load
0.01 pF. The neighbours of a unit are the other units, which launch and
capture on the same edge, so we treat them as the top treats the far end of a
port. The unit SDC has no timing exception. The only asynchronous input of a
unit is ``xs_rx`` of the redundancy unit, and it goes straight into a
synchronizer flop, so timing it against the port delay costs nothing.

A unit is synthesized at the slow corner with the margin of ``make synth``,
and the router then takes the netlist through the stock OpenROAD flow for
IHP SG13G2. The layout settings are these:

========================== ==================================================
Setting                    Value
========================== ==================================================
Core                       square at 40 % utilization, at least 120 um a
                           side, 20 um inside the die for the power ring
Placement density          0.55
Corners                    slow (1.08 V, 125 °C) and fast (1.32 V, -40 °C)
Hold repair                0.2 ns above zero at every corner
Parasitics                 extracted from the routed wires
Clocks                     propagated through the built clock tree
========================== ==================================================

A unit passes when every net is routed, the router reports no DRC
violation, the worst setup and hold slack at both corners are zero or more,
and the equivalence checker proves the routed netlist equal to the RTL. The
proof starts both designs from two cycles of reset and does not pair
registers one to one, because synthesis removes registers that nothing reads
(the low bits of ``u_comp.sum_s5_q`` in the voltage loop are an example), and
a register-by-register claim then has nothing to pair them with. It says
nothing about a netlist that starts without a reset, and glitches on a clock
or a reset are looked for only on a best-effort basis. ``tools/README.rst``
gives the settings of the check.

On this revision only the telemetry unit was laid out, with ``make pnr
PNR_UNITS=telemetry``. The other ten units passed ``make pnr`` on an earlier
revision, and most of their RTL has changed since, so their figures are not
given here. Cells are those of the routed netlist, buffers, clock tree and
antenna diodes included, without fill and decap cells. Slack is in
nanoseconds.

=============== ========= ======== ======= ======= ======= ======= === ===========
Unit            Synthesis Routed   Setup   Hold    Setup   Hold    DRC Equivalence
                cells     cells    slow    slow    fast    fast
=============== ========= ======== ======= ======= ======= ======= === ===========
``u_telemetry`` 12,734    14,868   +3.584  +0.253  +6.923  +0.188  0   proved
=============== ========= ======== ======= ======= ======= ======= === ===========

Every net of the telemetry unit is routed and it passes. Its synthesis meets
the unit SDC with +1.278 ns. On the previous revision it missed in synthesis
by 0.140 ns, on paths that ran from input ports through logic in the same
cycle: from ``bal_all_itotal`` into the power product ``power_q``, and from
the averaging shift into the per-phase averages. The product, the per-phase
inputs and the shift now have a register stage of their own ahead of the
gated update (telemetry part of the specification). With only the shift
registered, the data path from ``bal_all_iavg`` into the per-phase averages
missed by 0.267 ns, so the per-phase inputs got their stage as well.

The worst setup path of the routed unit at the slow corner runs from
``avg_shift_q`` to ``phase_temp_q``, and its worst hold path from the input
``bal_all_temp`` to ``temp_q``.

The port delays count from the clock source, while the unit's flops are
clocked through its own tree, so a path from an input gains the insertion
delay of that tree over what synthesis saw. In the controller the launching flop of the neighbour unit sits
behind a tree as well, so the unit figures are close for paths between units,
but they are not a timing of the whole controller.

Hold is the tighter check. Repair aims at 0.2 ns at every corner, and the
telemetry unit ends at +0.188 ns at the fast corner.

What was not run
----------------

* Layout of the ten units other than telemetry on this revision.
* Place and route of the whole controller. The units are laid out one by
  one, so the paths between units are timed only against the port delays of
  the unit SDC, and no clock tree spans the controller.
* The typical corner, and the small build's parameters in layout.
* KLayout DRC and LVS of the unit layouts. Only the router's own DRC check
  was run.
* An equivalence check of the full netlists of ``make synth``.
* A simulation of the synthesized top in a top-level test.
