// Checker binding for the compensator
bind tk_vloop_comp tk_vloop_comp_checker u_comp_checker (
    .clk(gclk),
    .rst_n(rst_n),
    .step(sched_comp_step),
    .commit(sched_comp_commit),
    .moving(sched_comp_moving),
    .preload_valid(sched_comp_preload_q.valid),
    .xs_load(sched_comp_xs_load_q),
    .clamp_hi(clamp_comp_hi_q),
    .clamp_lo(clamp_comp_lo_q),
    .ff(sched_comp_ff_q),
    .product_a(product_a_q),
    .product_b(product_b_q),
    .shift(shift_q),
    .x0(x0_q),
    .x1(x1_q),
    .x2(x2_q),
    .x0_next(x0_next_q),
    .x1_next(x1_next_q),
    .state_sum(state_sum_q),
    .ff_sum(ff_sum_q),
    .sum_s5(sum_s5_q)
);
