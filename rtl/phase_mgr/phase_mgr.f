tk_pm_events.sv
tk_pm_prebias.sv
tk_phase_mgr.sv
