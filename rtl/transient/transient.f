tk_transient.sv
