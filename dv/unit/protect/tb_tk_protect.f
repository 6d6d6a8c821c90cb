../../../rtl/pkg/tk_pkg.sv
../../../rtl/lib/tk_secded_pkg.sv
../../../rtl/lib/tk_tmr_reg.sv
../../../rtl/lib/tk_secded_enc.sv
../../../rtl/lib/tk_secded_dec.sv
../../../rtl/lib/tk_ram_1p.sv
-F ../../models/models.f
-F ../../../rtl/protect/protect.f
../../sva/tk_tmr_reg_checker.sv
../../sva/tk_tmr_reg_bind.sv
../../sva/tk_protect_checker.sv
../../sva/tk_protect_bind.sv
../../sva/tk_protect_log_checker.sv
../../sva/tk_protect_log_bind.sv
tb_tk_protect.sv
