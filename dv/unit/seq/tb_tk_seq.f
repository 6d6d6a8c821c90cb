../../../rtl/pkg/tk_pkg.sv
../../../rtl/pkg/tk_coef_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
-F ../../../rtl/seq/seq.f
../../sva/tk_tmr_reg_checker.sv
../../sva/tk_tmr_reg_bind.sv
../../sva/tk_seq_checker.sv
../../sva/tk_seq_bind.sv
tb_tk_seq.sv
