tk_seq_goal.sv
tk_seq_prebias_avg.sv
tk_seq.sv
