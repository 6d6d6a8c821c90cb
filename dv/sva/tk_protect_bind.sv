// Checker binding for protection
bind tk_protect tk_protect_checker #(
    .NUM_SRC(NUM_SRC),
    .SLOT_TAG_W($bits(slot_tag_t))
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_prot_cfg(cfg_prot_cfg),
    .seq_all_ctrl(seq_all_ctrl),
    .prot_all_ctrl(prot_all_ctrl),
    .prot_cfg_status(prot_cfg_status),
    .irq(irq),
    .raise(raise),
    .pending_q(pending_q),
    .grant(grant),
    .slot_full(slot_full),
    .log_wr_valid_q(log_wr_valid_q),
    .log_wr_entry_q(log_wr_entry_q),
    .tb_all_timestamp(tb_all_timestamp),
    .log_drain_hold(log_drain_hold),
    .slot_tag(slot_q),
    .held(held_q)
);
