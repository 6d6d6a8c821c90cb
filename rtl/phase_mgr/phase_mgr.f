tk_pm_events.sv
tk_phase_mgr.sv
