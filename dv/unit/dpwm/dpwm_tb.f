../../../rtl/pkg/tk_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
-F ../../../rtl/dpwm/dpwm.f
../../sva/tk_tmr_reg_checker.sv
../../sva/tk_tmr_reg_bind.sv
../../sva/tk_dpwm_checker.sv
../../sva/tk_dpwm_bind.sv
tk_dpwm_tb_pkg.sv
+incdir+.
tk_dpwm_tb.sv
