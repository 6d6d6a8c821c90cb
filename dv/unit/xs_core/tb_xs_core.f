../../../rtl/lib/tk_secded_pkg.sv
../../../rtl/pkg/tk_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
../../../rtl/lib/tk_sync.sv
../../../rtl/lib/tk_sync_voted.sv
-F ../../../rtl/redund/redund.f
../../../rtl/redund/tk_redund_own.sv
../../../rtl/redund/tk_redund_sched.sv
../../../rtl/redund/tk_redund_align.sv
../../../rtl/redund/tk_redund_mirror.sv
../../../rtl/redund/tk_redund.sv
tb_xs_core_if.sv
tb_xs_core_pkg.sv
tb_xs_core.sv
../../sva/tk_tmr_reg_checker.sv
../../sva/tk_tmr_reg_bind.sv
../../sva/tk_xs_link_checker.sv
../../sva/tk_xs_link_rx_checker.sv
../../sva/tk_xs_link_bind.sv
../../sva/tk_redund_checker.sv
../../sva/tk_redund_bind.sv
../../sva/tk_redund_pair_checker.sv
