../../../rtl/pkg/tk_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
-F ../../../rtl/phase_mgr/phase_mgr.f
../../sva/tk_phase_mgr_checker.sv
../../sva/tk_phase_mgr_bind.sv
tb_phase_mgr.sv
