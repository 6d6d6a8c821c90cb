Synthesis
=========

The whole controller is synthesized flat for IHP SG13G2 at the slow corner of
the standard cells (1.08 V, 125 °C) and timed against the single 80 MHz clock
of ``syn/tk_dpc.sdc`` (12.5 ns, 0.25 ns uncertainty, port delays of 4 ns).
``make synth`` runs the large build (eight channels, 64-entry fault log) and
the small build (four channels, 16-entry fault log) one after the other, and
fails if either misses timing or loses a register that must stay.
``tools/README.rst`` says which tool runs each step and what each output file
holds.

How a run is set up
-------------------

Synthesis reads the PDK's technology and cell LEF, so that wire loads come
from the process layers and a rough placement. Without them it falls back on
the Liberty file's wire load model, which is far too pessimistic for this
design and makes synthesis give up on the clock.

Registers keep the polarity of the source, so that an equivalence check can
pair registers by name. The library has no flip-flop with a set pin, so a
register that resets to one is stored inverted in a flip-flop with a clear
pin. That is the only inversion allowed, and the run fails on any other.

The copies of every voted register (``tk_tmr_reg``) carry keep attributes. The
run reads the register record and fails if any copy bit was merged or removed,
or if the three copies of one instance kept different numbers of bits.

Synthesis trades any slack it sees against its own layout estimate for
area. Left alone it builds the deepest paths to meet that estimate by a few
picoseconds, and a static timing of the same netlist, with ideal clocks and
wires estimated by fan-out, then misses by 1.3 ns to 1.8 ns. We therefore
build the netlist under a margin (``syn/tk_dpc_margin.sdc``, a 20 % late
derate on data paths) and clear it again before any report. The margin was
chosen from results, and the clock is never relaxed. Every slack in this
document is against ``syn/tk_dpc.sdc`` alone. ``make synth SYNTH_MARGIN=``
runs without the margin.

A run under the margin passes when both of these are zero or positive:

* the worst setup slack of static timing on the netlist, at 12.5 ns;
* the least slack of the layout estimate, which also counts the clock tree and
  the buffers at the ports.

Results
-------

The synthesis step of ``make pnr`` on this revision, which runs the script
and settings of ``make synth``:

================================== ================= =================
Figure                             Large build       Small build
================================== ================= =================
Cells                              166,646           127,405
Flip-flops                         24,736            19,327
Worst setup slack                  +0.607 ns         +0.638 ns
Least slack of the layout estimate +0.216 ns         +0.319 ns
Failing endpoints                  0 of 49,238       0 of 37,322
Voted registers                    173               133
Flip-flops in their copies         15,144            10,155
================================== ================= =================

The large build holds its fault log in one SG13G2 SRAM macro, the small
build in flip-flops. The worst path of the large build runs in the
timebase, from the voted prescaler ``u_timebase.u_prescale`` to the
timestamp ``timestamp_q``. In the small build it runs in the compensator,
from ``coef_a_q`` to the product register ``product_a_q``. The layout
estimate of the large build is set by the scrub write-back of the fault log
(see Layout). The figures of a run move by a few tenths of a
nanosecond with small changes of the RTL.

The worst slack under each instance of the top, from the same run, is given
below. The rows in brackets hold the endpoints that lie in no unit: output
ports, and the top's own synchronizers, whose reset pins are timed from the
reset synchronizer.

=================== =========== =========== ===========================================================
Unit                Large build Small build Worst path of the large build
=================== =========== =========== ===========================================================
``u_timebase``      +0.607 ns   +1.917 ns   ``u_prescale`` (voted) to ``timestamp_q``
``u_balance``       +0.749 ns   +1.393 ns   ``active_mask_q`` to ``active_sum_q``
``u_dpwm``          +0.753 ns   +1.107 ns   ``u_mixer.g_equal`` (voted) to ``u_mixer.u_common_tmr`` (voted)
``u_seq``           +0.927 ns   +0.926 ns   ``u_state_reg`` (voted) to ``u_ff_ref_reg`` (voted)
``u_vloop``         +0.985 ns   +0.638 ns   ``u_comp.coef_a_q`` to ``u_comp.product_a_q``
``u_telemetry``     +1.062 ns   +0.820 ns   ``avg_shift_q`` to ``phase_iavg_q``
``u_phase_mgr``     +1.068 ns   +2.906 ns   ``u_count`` (voted) to ``pm_dpwm_n_active``
``u_transient``     +1.414 ns   +1.379 ns   ``u_balance.bal_all_itotal`` to ``trans_vloop_preload``
``u_cfg``           +1.572 ns   +0.971 ns   ``paddr`` to a register codeword, the host write
``u_protect``       +1.842 ns   +2.687 ns   the SRAM macro's clock to ``u_log.u_event_reg`` (voted)
``u_redund``        +2.584 ns   +2.997 ns   ``u_align.u_ctrl`` (voted) to ``u_own.u_ctrl`` (voted)
``u_scrub``         +4.109 ns   +4.088 ns   ``u_walk`` (voted) to ``cfg_crc_q``
(outputs)           +6.731 ns   +7.095 ns   ``u_redund.u_own.u_oe`` (voted) to ``drive_oe``
(synchronizers)     +8.635 ns   +8.678 ns   ``u_rst_sync`` copy to a synchronizer's reset pin
``u_rst_sync``      +11.790 ns  +11.791 ns  ``meta_q`` to ``sync_q`` within a copy
=================== =========== =========== ===========================================================

Compensator rounding
--------------------

The compensator rounds a product by an arithmetic shift with round half up and
then saturates it to the 24-bit accumulator, before it adds the result to a
state. Written directly, a 37-bit rounding adder sits ahead of the saturation
compare and the state adder. We shift first, take the bit below the cut as
the round bit, decide the saturation on the shifted value, and let the round
bit enter the state adder as a carry (``round_sat`` in ``tk_vloop_pkg``). The
values are the same bit for bit. A formal comparison of the helper with the
direct form, over every 36-bit product and every shift, found no difference.

Layout
------

We lay out the whole controller, one build at a time, with the stock
OpenROAD flow for IHP SG13G2 (``make pnr``, or ``make pnr
PNR_BUILDS=large`` for one build). The flow takes the netlist of synthesis
and starts at the floorplan. Each build has its own configuration
(``pnr/large.mk`` and ``pnr/small.mk``, which share ``pnr/common.mk``), and
both are timed against ``syn/tk_dpc.sdc``, the SDC of synthesis, so one clock
tree spans the controller and the paths between units are timed as they are
built.

========================== ==================================================
Setting                    Value
========================== ==================================================
Core                       square, cells at 40 % of its area, power ring in
                           the 17.5 um margin around it
Placement density          0.60
Corners                    slow (1.08 V, 125 °C) and fast (1.32 V, -40 °C)
Hold repair                to 0.2 ns above zero at every corner
Fill                       ``sg13g2_fill_1`` and ``sg13g2_fill_2`` only, because
                           the decap cells break rule M1.b of the kit's DRC
SRAM macro (large build)   lower left corner of the core, 10 um halo
Power grid                 the kit's grid (Metal1 rails, TopMetal1 and
                           TopMetal2 stripes and ring), and Metal5 stripes
                           over the macro
Parasitics                 extracted from the routed wires
Clocks                     propagated through the built clock tree
========================== ==================================================

The macro has its supply pins ``VDD!``, ``VDDARRAY!`` and ``VSS!`` on
Metal4. ``pnr/pdn.tcl`` joins ``VDD!`` and ``VDDARRAY!`` to ``VDD`` and
``VSS!`` to ``VSS``, and lays horizontal Metal5 stripes across the macro,
which connect down to the Metal4 pins and up to the TopMetal1 stripes of the
core grid. The flow's own power check of the routed large build found every
shape of ``VDD`` and of ``VSS`` connected.

The reset synchronizer drives the clear pin of about 21,000 flip-flops through
one net, which the resizer buffers only after global placement. Until then a
timing of the recovery and removal checks sees one net with 21,000 loads and
steers placement by it. The clear pins (``RESET_B``) are therefore left out of
timing from the floorplan to the end of placement (``pnr/reset_untimed.tcl``)
and timed again from clock tree synthesis on (``pnr/reset_timed.tcl``), so
every figure below includes recovery and removal.

``pnr/report.tcl`` runs after the flow's final report, clears any derate and
writes the sign-off figures of the routed design, and ``pnr/summary.py``
puts both builds in one table. A build passes when every net is routed, the
router reports no DRC violation, no net violates an antenna rule, the worst
setup and hold slack at both corners are zero or more, and the equivalence
checker proves the routed netlist equal to the RTL.

Results
~~~~~~~

``make pnr`` on this revision, from the netlists built under the synthesis
margin. Cells are those of the routed design, buffers, clock tree and
antenna diodes included, without fill and tap cells. Utilization is the cell
area, macro included, over the core area. Slack is in nanoseconds, from the
extracted parasitics and the propagated clock tree, with no derate.

=============================== ============== ==============
Figure                          Large build    Small build
=============================== ============== ==============
Every net routed                yes            yes
Router DRC violations           0              0
Nets with antenna violations    0              0
Setup WNS, slow                 +1.859         +2.555
Hold WNS, slow                  +0.466         +0.401
Setup WNS, fast                 +5.749         +6.006
Hold WNS, fast                  +0.075         +0.147
Core area                       6.51 mm²       4.93 mm²
Utilization                     44.9 %         45.6 %
Cells                           193,553        149,134
Flip-flops                      24,736         19,327
SRAM macros                     1              0
Equivalence with the RTL        proved         proved
=============================== ============== ==============

Setup and hold TNS are zero at both corners in both builds. Hold repair aims
at 0.2 ns, and both builds end below that at the fast corner, while still above
zero.

The path to watch in the large build is the scrub write-back of the fault
log. The macro's read data leaves it about 5.6 ns after its clock, passes
the SECDED decoder and encoder of ``tk_protect_log`` and the write-back
select, and goes back to the macro's data pins, where hold repair adds a
delay cell because the macro asks for about 1 ns of hold. A layout from a
netlist built without the margin missed setup on this path by 0.456 ns. The
fix belongs in ``tk_protect_log``: register the decoded word and write it
back one cycle later, which makes a scrub step three cycles long and changes
the scrub port's timing. It is not made, so ``make synth`` and ``make pnr``
keep the margin.

Equivalence
~~~~~~~~~~~

``make pnr`` proves the routed netlist of each build equal to the RTL with
the equivalence checker, from two cycles of reset and with the SRAM macro
compared at its pins (``tools/README.rst`` gives the job). Registers are free
and not paired one to one.

KLayout DRC and LVS
~~~~~~~~~~~~~~~~~~~

``pnr/signoff.sh BUILD build/pnr/BUILD`` runs the kit's KLayout DRC
(``run_drc.py`` with the full deck, 4 parts) and LVS (``run_lvs.py`` in deep
mode, against the routed netlist written as CDL by OpenROAD from the final
DEF) on the GDS of a build, each under a wall-clock limit. It is not part of
``make pnr``. It was not run on the layouts of this revision. On an earlier
layout the small build's DRC was stopped at its limit of 4,200 s without a
result and its LVS did not end under the same limit, and the large build's
DRC and LVS were stopped at 1,613 s. Neither check has a verdict, so both
count as not passed.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gate`` runs the routed netlist of the large build in the simulator with
the kit's cell models (without timing) and the SRAM model, from unknown
register values. ``tk_gate_reset_tb`` checks that every control output is
known after reset. The top-level testbench then runs the load step of
``top_load_step`` on the netlist (``TK_GATE``): reset, the soft start at the
test's own ramp setting into regulation at 12 A, and the step to 36 A on the
plant model. The port checker ``tk_top_checker`` is bound to the netlist
(``dv/gate/tk_gate_checker_bind.sv``). Its two takeover rules read an internal
strobe and are left out, and its cut causes (negative limit and shutdown) are
tied low, so the minimum on-time rule holds every pulse to the full minimum.
The model checker, the observation points, the upset helpers and the unit
checkers reach into the RTL hierarchy and are not run on the netlist.

On this revision's routed large netlist, ``tk_gate_reset_tb`` found no
unknown control output in the 64 cycles after reset. The load step gave the
same figures as ``top_load_step`` on the RTL, and all 25 checks of the test
passed:

=============================== ============= =============
Figure                          RTL           Routed netlist
=============================== ============= =============
Undershoot of the 12 A to 36 A  12.24 mV      12.24 mV
step
Settling to 1 %                 5.36 us       5.36 us
Mean output before the step     799.78 mV     799.78 mV
Overshoot of the release        15.96 mV      15.96 mV
=============================== ============= =============

The RTL figures come from ``make test`` (``top_load_step``), those of the
netlist from ``make gate``, both on this revision.

What was not run
----------------

* A layout from a netlist built without the synthesis margin on this
  revision, and the fix of the write-back path (see above).
* A complete KLayout DRC or LVS of either build (see above).
* The typical corner.
* Signal integrity, IR drop and electromigration.
* A timed gate-level simulation. ``make gate`` runs without the cells'
  timing.
* A gate-level simulation of the small build.
