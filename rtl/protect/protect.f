tk_protect_log.sv
tk_protect.sv
