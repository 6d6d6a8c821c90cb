tk_balance_detect.sv
tk_balance.sv
