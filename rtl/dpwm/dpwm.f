tk_dpwm_master.sv
tk_dpwm_offset.sv
tk_dpwm_mixer.sv
tk_dpwm_modulator.sv
tk_dpwm_guard.sv
tk_dpwm_gate.sv
tk_dpwm_channel.sv
tk_dpwm.sv
