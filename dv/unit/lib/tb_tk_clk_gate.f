-F common.f
tb_tk_clk_gate.sv
