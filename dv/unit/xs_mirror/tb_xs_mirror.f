../../../rtl/pkg/tk_pkg.sv
../../../rtl/redund/tk_xs_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
../../../rtl/redund/tk_redund_mirror.sv
../../sva/tk_tmr_reg_checker.sv
../../sva/tk_tmr_reg_bind.sv
tb_xs_mirror.sv
