tk_secded_pkg.sv
tk_tmr_reg.sv
tk_secded_enc.sv
tk_secded_dec.sv
tk_sync.sv
tk_sync_voted.sv
tk_rst_sync.sv
tk_clk_gate.sv
tk_ram_1p.sv
tk_timebase.sv
