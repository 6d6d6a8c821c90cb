tk_protect.sv
