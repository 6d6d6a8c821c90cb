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
``make synth SYNTH_MARGIN=``. ``tools/README.rst`` says which tool runs the step and what each output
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
Cells                              153,683           104,420
Flip-flops                         21,956            14,351
Worst setup slack                  +0.583 ns         +0.472 ns
Least slack of the layout estimate +0.078 ns         +0.181 ns
Failing endpoints                  0 of 39,743       0 of 27,623
Voted registers                    120               88
Flip-flops in their copies         6,849             4,500
================================== ================= =================

The large build holds 64 fault-log entries of 64 bits in flip-flops (4,096
bits, at the limit below which the RAM wrapper keeps flops), which is most of
the difference in flip-flops between the builds.

The worst path of both builds runs in the sequencer, from the voted
pre-bias sample counter ``u_seq.u_sample_cnt_reg`` through the takeover
decision to the voted takeover flags ``u_seq.u_xs_reg``. The compensator's
multiply, the worst path of the previous revision, follows closely. The
figures of a run move by a few tenths of a nanosecond with small changes of
the RTL (a run one change earlier gave +0.383 ns and +0.641 ns).

The worst slack under each instance of the top is given below. The rows in
brackets hold the endpoints that lie in no unit: output ports, and the top's
own synchronizers, whose reset pins are timed from the reset synchronizer.

=================== =========== =========== ===========================================================
Unit                Large build Small build Worst path of the large build
=================== =========== =========== ===========================================================
``u_seq``           +0.583 ns   +0.472 ns   ``u_sample_cnt_reg`` (voted) to ``u_xs_reg`` (voted)
``u_vloop``         +0.590 ns   +0.579 ns   ``u_comp.coef_a_q`` to ``u_comp.product_a_q``, the multiply
``u_balance``       +0.623 ns   +1.445 ns   ``share_q`` to ``active_sum_q``
``u_dpwm``          +0.800 ns   +1.813 ns   ``u_mixer.corr_q``, the sample correction's integrator
``u_transient``     +0.891 ns   +1.572 ns   ``u_balance.bal_all_itotal`` to ``trans_vloop_preload``
``u_telemetry``     +1.044 ns   +0.962 ns   ``u_cfg.u_unpack.unit_cfg_q`` to ``phase_iavg_q``
``u_timebase``      +1.412 ns   +1.525 ns   ``u_prescale`` (voted) to ``timestamp_q``
``u_cfg``           +1.615 ns   +1.397 ns   ``paddr`` to a shadow codeword, the host write
``u_phase_mgr``     +2.170 ns   +2.777 ns   ``g_chan[0].u_role`` (voted) to ``pm_dpwm_n_active``
``u_protect``       +2.635 ns   +2.204 ns   the log RAM model's read data to a log word
``u_redund``        +2.809 ns   +3.327 ns   ``u_align.u_ctrl`` (voted) to ``u_own.u_ctrl`` (voted)
``u_scrub``         +3.851 ns   +4.111 ns   ``u_walk`` (voted) to ``cfg_crc_q``
(outputs)           +5.373 ns   +5.218 ns   ``u_redund.u_own.u_oe`` (voted) to ``stage_pwm``
(synchronizers)     +9.033 ns   +9.072 ns   ``u_rst_sync.sync_q`` to a synchronizer's reset pin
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

What was not run
----------------

* Place and route, so no slack here includes real wires, a built clock tree or
  repair. The figures are estimates of synthesis.
* Hold timing, which synthesis does not time.
* The fast corner and the typical corner. Only the slow library was read.
* An equivalence check of the netlists against the RTL, and a simulation of
  the netlists.
