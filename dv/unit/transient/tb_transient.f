../../../rtl/pkg/tk_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
-F ../../../rtl/transient/transient.f
../../sva/tk_transient_checker.sv
../../sva/tk_transient_bind.sv
tb_transient.sv
