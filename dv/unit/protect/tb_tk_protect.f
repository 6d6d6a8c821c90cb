../../../rtl/pkg/tk_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
-F ../../../rtl/protect/protect.f
../../sva/tk_tmr_reg_checker.sv
../../sva/tk_tmr_reg_bind.sv
../../sva/tk_protect_checker.sv
../../sva/tk_protect_bind.sv
tb_tk_protect.sv
