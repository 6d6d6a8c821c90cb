../../../rtl/pkg/tk_pkg.sv
-F ../../../rtl/lib/lib.f
-F ../../models/models.f
../../sva/tk_tmr_reg_checker.sv
../../sva/tk_tmr_reg_bind.sv
../../sva/tk_secded_checker.sv
../../sva/tk_secded_bind.sv
