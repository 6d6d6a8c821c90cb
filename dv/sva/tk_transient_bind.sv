// Checker binding for the transient path
bind tk_transient tk_transient_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_trans_cfg(cfg_trans_cfg),
    .seq_all_ctrl(seq_all_ctrl),
    .seq_all_status(seq_all_status),
    .pm_dpwm_ctrl(pm_dpwm_ctrl),
    .trans_all_ctrl(trans_all_ctrl),
    .trans_vloop_preload(trans_vloop_preload)
);
