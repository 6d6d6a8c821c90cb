// Checker binding for the phase manager
bind tk_phase_mgr tk_phase_mgr_checker #(
    .NUM_CH(NUM_CH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_all_ctrl(seq_all_ctrl),
    .sync_all_ready(sync_all_ready),
    .pm_all_role(pm_all_role),
    .pm_all_bias_en(pm_all_bias_en),
    .pm_dpwm_n_active(pm_dpwm_n_active),
    .pm_dpwm_ctrl(pm_dpwm_ctrl),
    .pm_vloop_hold(pm_vloop_hold),
    .pm_prot_event(pm_prot_event),
    .pm_cfg_status(pm_cfg_status),
    .xs_takeover(xs_all_ctrl.takeover),
    .retire_mask(cfg_pm_cfg.retire_mask[NUM_CH-1:0]),
    .role_voted(role_q),
    .fault(fault)
);
