-F common.f
tb_tk_timebase.sv
