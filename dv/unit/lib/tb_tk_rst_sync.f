-F common.f
tb_tk_rst_sync.sv
