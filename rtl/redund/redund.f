tk_xs_pkg.sv
tk_xs_crc16.sv
tk_xs_phy_rx.sv
tk_xs_phy_tx.sv
