-F common.f
tb_tk_ram_1p.sv
