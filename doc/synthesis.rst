Synthesis
=========

The whole controller is synthesized flat for IHP SG13G2 at the slow corner of
the standard cells (1.08 V, 125 °C) and timed against the single 80 MHz clock
of ``syn/tk_dpc.sdc`` (12.5 ns, 0.25 ns uncertainty, port delays of 4 ns).
``make synth`` runs the large build (eight channels, 64-entry fault log) and
the small build (four channels, 16-entry fault log) one after the other, and
fails if either misses timing or loses a register that must stay. Every figure
in this document was measured by ``make synth`` on the RTL as it stood when
this document was written, and those of the section without the margin by
``make synth SYNTH_MARGIN=``. The units that are still being written will
move them. ``tools/README.rst`` says which tool runs the step and what each output
file holds.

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
area. Left alone it builds the deepest paths to meet that
estimate by a few picoseconds, and a static timing of the same netlist, with
ideal clocks and wires estimated by fan-out, then misses by about 1.5 ns. We
therefore build the netlist under a margin (``syn/tk_dpc_margin.sdc``, a 12 %
late derate on data paths) and clear it again before any report. The 12 % was
chosen to cover the gap of 1.3 ns to 1.8 ns that runs without the margin
showed. The clock is never relaxed, and every slack in this document is
against ``syn/tk_dpc.sdc`` alone. ``make synth SYNTH_MARGIN=`` runs without
the margin.

A run passes when both of these are zero or positive:

* the worst setup slack of static timing on the netlist, at 12.5 ns;
* the least slack of the layout estimate, which also counts the clock tree and
  the buffers at the ports.

Results
-------

================================== ================= =================
Figure                             Large build       Small build
================================== ================= =================
Cells                              74,536            57,289
Flip-flops                         9,147             6,999
Clock gate cells                   3                 3
Cell area (um²)                    1,077,635         841,519
Worst setup slack                  +0.100 ns         +0.323 ns
Least slack of the layout estimate +0.302 ns         +0.147 ns
Failing endpoints                  0 of 18,286       0 of 14,008
Voted registers                    82                58
Flip-flops in their copies         3,186             2,091
Registers stored inverted          785, reset to one 791, reset to one
================================== ================= =================

The worst path of the large build runs from the voted step counter
``u_vloop.u_sched.u_step`` through the operand select of multiplier A to
``u_vloop.u_comp.product_a_q[34]``. The step is decoded in the same cycle in
which it selects the operand, so the decode sits ahead of the 18x18 multiply.
The worst path of the small build runs from the same counter to
``u_vloop.u_comp.x2_q[22]``, the branch state that is written at the commit.

The worst slack under each instance of the top is given below, with the start
and end point of its worst path. The rows in brackets hold the endpoints that
lie in no unit: output ports, and the top's own synchronizers, whose reset
pins are timed from the reset synchronizer.

=================== =========== =========== ===========================================================
Unit                Large build Small build Worst path of the large build
=================== =========== =========== ===========================================================
``u_vloop``         +0.100 ns   +0.323 ns   ``u_sched.u_step`` (voted) to ``u_comp.product_a_q``
``u_seq``           +0.934 ns   +1.075 ns   ``u_cfg.u_unpack.unit_cfg_q`` to ``seq_all_ctrl``
``u_balance``       +1.137 ns   +0.984 ns   ``active_count_q`` to ``share_error_q``, count times average
``u_phase_mgr``     +1.256 ns   +3.245 ns   ``g_chan[0].u_role`` (voted) to ``pm_dpwm_n_active``
``u_dpwm``          +1.459 ns   +2.214 ns   ``u_offset.period_q`` to ``u_offset.step_q``
``u_cfg``           +1.752 ns   +1.431 ns   ``paddr`` to a shadow codeword, the host write
``u_timebase``      +2.206 ns   +1.071 ns   ``u_prescale`` (voted) to ``timestamp_q``
``u_scrub``         +3.185 ns   +3.646 ns   ``u_walk`` (voted) to ``cfg_crc_q``
``u_protect``       +4.145 ns   +4.252 ns   ``u_vloop.u_capture.capture_err_s2`` to ``prot_cfg_status``
``u_transient``     +4.870 ns   +4.974 ns   ``u_balance.bal_all_itotal`` to ``trans_vloop_preload``
(outputs)           +5.688 ns   +5.843 ns   ``u_phase_mgr.pm_all_role`` to ``stage_pwm_en``
(synchronizers)     +9.470 ns   +9.544 ns   ``u_rst_sync.sync_q`` to a synchronizer's reset pin
=================== =========== =========== ===========================================================

The ten latest path groups of both builds lie in the compensator of the
voltage loop, between +0.100 ns and +0.701 ns: the multiplier operands, the
branch and integrator updates, the sum on the sample's path, the state sum
and the saturation count. The next unit is the sequencer in the large build
and current balance in the small build, both about 1 ns later.

Without the margin
------------------

``make synth SYNTH_MARGIN=`` on the same RTL gave the figures below. Both
builds fail, and the misses sit on the paths that the estimate met by a few
picoseconds.

================================== ====================== ======================
Figure                             Large build            Small build
================================== ====================== ======================
Cells                              74,123                 57,142
Worst setup slack                  -1.756 ns              -1.505 ns
Least slack of the layout estimate +0.009 ns              +0.027 ns
Failing endpoints                  146                    139
Failing in ``u_vloop``             143 (worst -1.756 ns)  139 (worst -1.505 ns)
Failing in ``u_balance``           2 (worst -0.221 ns)    none
Failing in ``u_cfg``               1 (worst -0.025 ns)    none
================================== ====================== ======================

The margin costs 0.6 % of the cells and 0.3 % of the area in the large build. In
earlier runs without the margin, with other units at other states, the worst
slack lay between -1.3 ns and -1.8 ns, and the few failing endpoints outside
the voltage loop moved between the configuration unit, current balance and
the sequencer.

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

What was not run
----------------

* Place and route, so no slack here includes real wires, a built clock tree or
  repair. The figures are estimates of synthesis.
* Hold timing, which synthesis does not time.
* The fast corner and the typical corner. Only the slow library was read.
* An equivalence check of the netlists against the RTL, and a simulation of
  the netlists.
