../../../rtl/pkg/tk_pkg.sv
../../../rtl/pkg/tk_coef_pkg.sv
-F ../../../rtl/lib/lib.f
-F ../../../rtl/vloop/vloop.f
+incdir+../../env/ref
+incdir+.
tb_comp_pkg.sv
tb_comp.sv
../../sva/tk_vloop_comp_checker.sv
../../sva/tk_vloop_comp_bind.sv
