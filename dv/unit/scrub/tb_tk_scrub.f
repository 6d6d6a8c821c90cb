../../../rtl/pkg/tk_pkg.sv
-F ../../../rtl/lib/lib.f
-F ../../../rtl/scrub/scrub.f
../../sva/tk_tmr_reg_checker.sv
../../sva/tk_tmr_reg_bind.sv
tb_tk_scrub.sv
