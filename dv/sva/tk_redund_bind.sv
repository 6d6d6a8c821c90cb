// Binds the pad checker into the cross-strap ownership state machine
bind tk_redund_own tk_redund_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_id(ctrl_id),
    .drive_claim(drive_claim),
    .drive_oe(drive_oe),
    .state(ctrl_q.state),
    .step(ctrl_q.step),
    .drop_limit(drop_limit)
);
