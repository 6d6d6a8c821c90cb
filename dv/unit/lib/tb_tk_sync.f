-F common.f
tb_tk_sync.sv
