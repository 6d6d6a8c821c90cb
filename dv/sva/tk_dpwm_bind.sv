// Checker binding for tk_dpwm
bind tk_dpwm tk_dpwm_checker #(
    .NUM_CH(NUM_CH)
) u_dpwm_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_dpwm_cfg(cfg_dpwm_cfg),
    .vloop_dpwm_duty_s6(vloop_dpwm_duty_s6),
    .seq_dpwm_run(seq_all_ctrl.run),
    .xs_dpwm_pending(xs_dpwm_ctrl.pending),
    .pm_all_role(pm_all_role),
    .pm_all_bias_en(pm_all_bias_en),
    .pm_dpwm_ctrl(pm_dpwm_ctrl),
    .bal_dpwm_trim(bal_dpwm_trim),
    .equal_corr(u_mixer.equal_corr),
    .bal_dpwm_neg_limit(bal_dpwm_neg_limit),
    .prot_all_ctrl(prot_all_ctrl),
    .sync_all_ready(sync_all_ready),
    .own_all_drive(own_all_drive),
    .stage_pwm(stage_pwm),
    .stage_pwm_en(stage_pwm_en),
    .dpwm_all_chan_duty(dpwm_all_chan_duty)
);
