// Checker binding for the sequencer
bind tk_seq tk_seq_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_seq_cfg(cfg_seq_cfg),
    .adc_ref_code(adc_ref_code),
    .seq_all_ctrl(seq_all_ctrl),
    .seq_vloop_preload(seq_vloop_preload),
    .seq_all_status(seq_all_status),
    .pgood(pgood)
);
