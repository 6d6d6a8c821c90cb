-F common.f
tb_tk_secded.sv
