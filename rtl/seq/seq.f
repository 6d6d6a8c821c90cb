tk_seq.sv
