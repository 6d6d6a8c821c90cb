// Port checker on the netlist of the large build. The netlist keeps no
// internal signal, so the takeover rules are left out, the DPWM cut causes
// read as absent, which holds every high pulse to the full minimum on-time,
// and the pulse bounds are the reset values of DPWM.
bind tk_dpc_top tk_top_checker #(
    .NUM_CH(tk_pkg::LARGE_NUM_CH),
    .INTERNALS(1'b0)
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
    .dpwm_cfg('0),
    .bal_dpwm_neg_limit('0),
    .prot_all_shutdown(1'b0),
    .xs_takeover(1'b0)
);
