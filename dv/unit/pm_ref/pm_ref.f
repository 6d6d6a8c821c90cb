../../../rtl/pkg/tk_pkg.sv
-F ../../../rtl/lib/lib.f
-F ../../../rtl/phase_mgr/phase_mgr.f
../../sva/tk_phase_mgr_checker.sv
../../sva/tk_phase_mgr_bind.sv
+incdir+../../env/ref
tb_pm_ref.sv
