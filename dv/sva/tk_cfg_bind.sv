// Checkers bound into the configuration unit
bind tk_cfg tk_apb_checker #(
    .ADDR_W(tk_pkg::APB_ADDR_W)
) u_apb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr)
);

bind tk_cfg tk_cfg_checker u_cfg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .vloop_cfg_idle(vloop_cfg_idle),
    .commit_pending(commit_pending),
    .commit_copy(commit_copy),
    .host_commit_req(host_commit_req),
    .host_shadow_we(host_shadow_we),
    .host_coef_we(host_coef_we),
    .shadow_data(shadow_data),
    .active_data(active_data),
    .active_uncorrectable(active_uncorrectable),
    .scrub_active_we(scrub_active_we),
    .pready(pready),
    .pwrite(pwrite)
);

bind tk_cfg_apb tk_cfg_apb_checker u_apb_wait_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .pready(pready),
    .commit_pending(commit_pending),
    .cfg_prot_log_rd(cfg_prot_log_rd),
    .log_ready(log_ready)
);
