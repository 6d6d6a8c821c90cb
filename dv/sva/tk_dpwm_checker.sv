// Bound checker of tk_dpwm for the drive gate, pulse bounds, dead time and duty writes
module tk_dpwm_checker
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,
    input cfg_dpwm_t cfg_dpwm_cfg,
    input duty_preload_t vloop_dpwm_duty_s6,
    input logic seq_dpwm_run,
    input logic xs_dpwm_pending,
    input role_e [NUM_CH-1:0] pm_all_role,
    input logic [NUM_CH-1:0] pm_all_bias_en,
    input pm_dpwm_t pm_dpwm_ctrl,
    input trim_t [NUM_CH-1:0] bal_dpwm_trim,
    input logic [NUM_CH-1:0][6:0] equal_corr,
    input logic [NUM_CH-1:0] bal_dpwm_neg_limit,
    input prot_ctrl_t prot_all_ctrl,
    input logic [NUM_CH-1:0] sync_all_ready,
    input logic own_all_drive,
    input logic [NUM_CH-1:0] stage_pwm,
    input logic [NUM_CH-1:0] stage_pwm_en,
    input duty_t [NUM_CH-1:0] dpwm_all_chan_duty
);

  // Expected duty registers
  duty_t [NUM_CH-1:0] duty_expect;
  duty_t [NUM_CH-1:0] duty_expect_q;
  logic duty_written_q;
  logic duty_cleared_q;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int sum;
      sum = int'(vloop_dpwm_duty_s6.duty) + int'(signed'(bal_dpwm_trim[ch])) +
          int'(signed'(equal_corr[ch]));
      if (sum < 0) begin
        sum = 0;
      end else if (sum > 4095) begin
        sum = 4095;
      end
      if (pm_all_role[ch] == ROLE_JOINING && pm_dpwm_ctrl.join_valid &&
          sum > int'(pm_dpwm_ctrl.join_duty)) begin
        sum = int'(pm_dpwm_ctrl.join_duty);
      end
      duty_expect[ch] = duty_t'(sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_expect_q  <= '0;
      duty_written_q <= 1'b0;
      duty_cleared_q <= 1'b0;
    end else begin
      duty_expect_q  <= duty_expect;
      duty_written_q <= vloop_dpwm_duty_s6.valid && (seq_dpwm_run || xs_dpwm_pending);
      duty_cleared_q <= !seq_dpwm_run && !xs_dpwm_pending;
    end
  end

  a_duty_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    duty_written_q |-> dpwm_all_chan_duty == duty_expect_q);

  a_duty_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    duty_cleared_q |-> dpwm_all_chan_duty == '0);

  a_duty_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_dpwm_run || xs_dpwm_pending) && !vloop_dpwm_duty_s6.valid
        |=> $stable(dpwm_all_chan_duty));

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    logic allowed;
    logic bias_q;
    logic cut_q;
    logic is_high;
    logic is_tri;
    logic was_high_q;
    logic was_tri_q;
    logic after_high_q;
    int   high_run_q;
    int   gap_run_q;
    int   tri_run_q;

    assign is_high = stage_pwm_en[ch] && stage_pwm[ch];
    assign is_tri = !stage_pwm_en[ch];
    assign allowed = (pm_all_role[ch] == ROLE_ACTIVE || pm_all_role[ch] == ROLE_JOINING ||
                      pm_all_role[ch] == ROLE_SHED) && sync_all_ready[ch] &&
        pm_all_bias_en[ch] && bias_q && own_all_drive;

    // Run lengths at the pins
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bias_q <= 1'b0;
        cut_q <= 1'b0;
        was_high_q <= 1'b0;
        was_tri_q <= 1'b1;
        after_high_q <= 1'b0;
        high_run_q <= 0;
        gap_run_q <= 0;
        tri_run_q <= 0;
      end else begin
        bias_q <= pm_all_bias_en[ch];
        cut_q <= prot_all_ctrl.shutdown || bal_dpwm_neg_limit[ch] || !allowed;
        was_high_q <= is_high;
        was_tri_q <= is_tri;
        high_run_q <= is_high ? high_run_q + 1 : 0;
        gap_run_q <= is_high ? 0 : gap_run_q + 1;
        tri_run_q <= is_tri ? tri_run_q + 1 : 0;
        if (is_high) begin
          after_high_q <= 1'b1;
        end else if (!is_tri) begin
          after_high_q <= 1'b0;
        end
      end
    end

    a_gate :
    assert property (@(posedge clk) disable iff (!rst_n) stage_pwm_en[ch] |-> allowed);

    a_pwm_needs_en :
    assert property (@(posedge clk) disable iff (!rst_n) stage_pwm[ch] |-> stage_pwm_en[ch]);

    a_pin_allowed :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_pwm[ch] || stage_pwm_en[ch] |-> allowed);

    a_min_on :
    assert property (@(posedge clk) disable iff (!rst_n)
      (was_high_q && !is_high && !cut_q && allowed) |->
        high_run_q >= int'(cfg_dpwm_cfg.min_on));

    a_min_off :
    assert property (@(posedge clk) disable iff (!rst_n)
      (is_high && !was_high_q) |-> gap_run_q >= int'(cfg_dpwm_cfg.min_off));

    a_dead_before :
    assert property (@(posedge clk) disable iff (!rst_n)
      (is_high && !was_high_q && cfg_dpwm_cfg.dead_time != '0) |->
        was_tri_q && tri_run_q >= int'(cfg_dpwm_cfg.dead_time));

    a_dead_after :
    assert property (@(posedge clk) disable iff (!rst_n)
      (stage_pwm_en[ch] && !stage_pwm[ch] && cfg_dpwm_cfg.dead_time != '0 &&
       (was_high_q || (was_tri_q && after_high_q))) |->
        (was_tri_q && tri_run_q >= int'(cfg_dpwm_cfg.dead_time)));
  end

endmodule
