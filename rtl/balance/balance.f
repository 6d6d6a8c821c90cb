tk_balance.sv
