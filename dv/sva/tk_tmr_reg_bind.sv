// Binds the checker into every tk_tmr_reg
bind tk_tmr_reg tk_tmr_reg_checker #(
    .W(W)
) u_tmr_reg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .d(d),
    .q(q),
    .err(err),
    .copy0_q(copy0_q),
    .copy1_q(copy1_q),
    .copy2_q(copy2_q)
);
