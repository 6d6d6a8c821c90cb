../../../rtl/pkg/tk_pkg.sv
../../../rtl/pkg/tk_coef_pkg.sv
-F ../../../rtl/lib/lib.f
-F ../../../rtl/cfg/cfg.f
../../sva/tk_apb_checker.sv
../../sva/tk_cfg_checker.sv
../../sva/tk_cfg_apb_checker.sv
../../sva/tk_cfg_bind.sv
+incdir+.
tk_cfg_if.sv
tk_cfg_tb_pkg.sv
tk_cfg_tb.sv
