tk_cfg_apb.sv
tk_cfg_readback.sv
tk_cfg_commit.sv
tk_cfg_regs.sv
tk_cfg_coef.sv
tk_cfg_scrub_port.sv
tk_cfg_unpack.sv
tk_cfg.sv
