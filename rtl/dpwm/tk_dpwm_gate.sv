// Drive gate behind the output guard
module tk_dpwm_gate
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input role_e pm_dpwm_role,
    input logic pm_dpwm_bias_en,
    input logic sync_dpwm_ready,
    input logic own_dpwm_drive,
    input logic [1:0] guard_gate_level,
    output logic gate_chan_open,
    output logic stage_pwm,
    output logic stage_pwm_en,
    output logic gate_tmr_err
);

  // Bias history, voted because a false low would cut a running pulse
  logic bias_seen_q;

  tk_tmr_reg #(
      .W(1),
      .RESET(1'b0)
  ) u_bias_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(pm_dpwm_bias_en),
      .q(bias_seen_q),
      .err(gate_tmr_err)
  );

  logic role_allows;

  assign role_allows = (pm_dpwm_role == ROLE_ACTIVE) || (pm_dpwm_role == ROLE_JOINING) ||
      (pm_dpwm_role == ROLE_SHED);

  // The gate acts in the same cycle as its inputs, behind the guard register.
  assign gate_chan_open = role_allows && sync_dpwm_ready && pm_dpwm_bias_en && bias_seen_q &&
      own_dpwm_drive;

  assign stage_pwm_en = guard_gate_level[1] && gate_chan_open;
  assign stage_pwm = guard_gate_level[0] && gate_chan_open;

endmodule
