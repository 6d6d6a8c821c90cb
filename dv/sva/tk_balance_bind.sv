// Checker binding for the current balance front end
bind tk_balance tk_balance_checker #(
    .NUM_CH(NUM_CH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_bal_cfg(cfg_bal_cfg),
    .stage_isense_valid(stage_isense_valid),
    .stage_isense(stage_isense),
    .pm_all_role(pm_all_role),
    .bal_dpwm_trim(bal_dpwm_trim),
    .bal_dpwm_oc_fast(bal_dpwm_oc_fast),
    .bal_dpwm_neg_limit(bal_dpwm_neg_limit),
    .bal_dpwm_izero(bal_dpwm_izero),
    .bal_pm_phase_fault(bal_pm_phase_fault),
    .bal_prot_event(bal_prot_event)
);
