../../../rtl/pkg/tk_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
../../../rtl/lib/tk_clk_gate.sv
-F ../../../rtl/balance/balance.f
../../sva/tk_balance_checker.sv
../../sva/tk_balance_bind.sv
+incdir+.
tb_balance.sv
