// Checker binding for telemetry
bind tk_telemetry tk_telemetry_checker #(
    .AVG_W(ITOT_W + FRAC_W),
    .VOUT_W(VOUT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sample_take(sample_take),
    .clear_telem(cfg_all_cmd.clear_telem),
    .telem_gate_en(telem_gate_en),
    .seen_q(seen_q),
    .vout_avg_q(vout_avg_q),
    .iout_avg_q(iout_avg_q),
    .vout_min_q(vout_min_q),
    .vout_max_q(vout_max_q),
    .iout_min_q(iout_min_q),
    .iout_max_q(iout_max_q),
    .samples_q(samples_q),
    .cfg_telem_rd(cfg_telem_rd),
    .telem_cfg_data(telem_cfg_data),
    .window_word(window[cfg_telem_addr])
);
