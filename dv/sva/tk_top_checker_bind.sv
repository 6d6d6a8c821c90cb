// Port checker on every instance of the top
bind tk_dpc_top tk_top_checker #(
    .NUM_CH(NUM_CH)
) u_top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .stage_pwm(stage_pwm),
    .stage_pwm_en(stage_pwm_en),
    .stage_bias_en(stage_bias_en),
    .stage_ready(stage_ready),
    .drive_oe(drive_oe),
    .drive_claim(drive_claim),
    .xs_tx(xs_tx),
    .pgood(pgood),
    .irq(irq),
    .dpwm_cfg(cfg_dpwm_cfg),
    .bal_dpwm_neg_limit(bal_dpwm_neg_limit),
    .prot_all_shutdown(prot_all_ctrl.shutdown),
    .xs_takeover(xs_all_ctrl.takeover)
);
