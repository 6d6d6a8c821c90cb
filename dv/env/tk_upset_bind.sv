// Upset helper placed inside a unit, so its paths can start at the unit's own scope
`ifdef TK_UPSET_SCOPE
bind `TK_UPSET_SCOPE tk_upset u_upset_bound (.rif(tk_tb_top.rail_if));
`endif
