../../../rtl/pkg/tk_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
../../../rtl/lib/tk_sync.sv
../../../rtl/lib/tk_sync_voted.sv
-F ../../../rtl/redund/redund.f
../../sva/tk_tmr_reg_checker.sv
../../sva/tk_tmr_reg_bind.sv
../../sva/tk_xs_link_checker.sv
../../sva/tk_xs_link_rx_checker.sv
../../sva/tk_xs_link_bind.sv
tb_xs_link_pkg.sv
tb_xs_link.sv
