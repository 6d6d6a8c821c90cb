tk_phase_mgr.sv
