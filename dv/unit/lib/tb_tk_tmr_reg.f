-F common.f
tb_tk_tmr_reg.sv
