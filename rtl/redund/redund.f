tk_xs_pkg.sv
tk_xs_crc16.sv
tk_xs_phy_rx.sv
tk_xs_phy_tx.sv
tk_xs_frame_rx.sv
tk_xs_frame_tx.sv
tk_redund_mirror.sv
tk_redund_own.sv
tk_redund_sched.sv
tk_redund_align.sv
tk_redund.sv
