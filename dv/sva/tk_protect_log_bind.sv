// Checker binding for the fault log
bind tk_protect_log tk_protect_log_checker #(
    .LOG_DEPTH(LOG_DEPTH),
    .COUNT_W(COUNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .log_wr_valid(log_wr_valid),
    .cfg_prot_log_rd(cfg_prot_log_rd),
    .prot_cfg_log_rsp(prot_cfg_log_rsp),
    .scrub_prot_req(scrub_prot_req),
    .prot_scrub_rsp(prot_scrub_rsp),
    .host_issue(host_issue),
    .host_busy_q(host_busy_q),
    .scrub_issue(scrub_issue),
    .scrub_write_back(scrub_write_back),
    .clear_write(clear_write),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .count(ptr_q.count),
    .log_overflow(log_overflow),
    .log_drain_hold(log_drain_hold)
);
