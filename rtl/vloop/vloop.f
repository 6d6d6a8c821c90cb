tk_vloop_pkg.sv
tk_vloop_capture.sv
tk_vloop_sched.sv
tk_vloop_avp.sv
tk_vloop_comp.sv
tk_vloop_clamp.sv
tk_vloop.sv
