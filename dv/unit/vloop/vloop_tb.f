../../../rtl/pkg/tk_pkg.sv
../../../rtl/pkg/tk_coef_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
../../../rtl/lib/tk_clk_gate.sv
-F ../../../rtl/vloop/vloop.f
../../sva/tk_vloop_checker.sv
../../sva/tk_vloop_bind.sv
../../sva/tk_vloop_comp_checker.sv
../../sva/tk_vloop_comp_bind.sv
tk_vloop_tb.sv
