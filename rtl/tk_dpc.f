pkg/tk_pkg.sv
pkg/tk_coef_pkg.sv
-F lib/lib.f
-F cfg/cfg.f
-F vloop/vloop.f
-F transient/transient.f
-F balance/balance.f
-F dpwm/dpwm.f
-F phase_mgr/phase_mgr.f
-F seq/seq.f
-F protect/protect.f
-F scrub/scrub.f
-F telemetry/telemetry.f
-F redund/redund.f
redund/tk_redund_mirror.sv
redund/tk_redund_own.sv
redund/tk_redund_sched.sv
redund/tk_redund_align.sv
redund/tk_redund.sv
top/tk_dpc_top.sv
