// Checker binding for the sequencer
bind tk_seq tk_seq_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_seq_cfg(cfg_seq_cfg),
    .adc_ref_code(adc_ref_code),
    .seq_all_ctrl(seq_all_ctrl),
    .seq_vloop_preload(seq_vloop_preload),
    .seq_vloop_ff(seq_vloop_ff),
    .seq_all_status(seq_all_status),
    .pgood(pgood),
    .own_all_drive(own_all_drive),
    .xs_takeover(xs_all_ctrl.takeover),
    .xs_follow(xs_all_ctrl.standby && xs_all_mirror.set_valid),
    .xs_mirror_ref(xs_all_mirror.seq.ref_mv),
    .xs_pending(xs_q.pending)
);
