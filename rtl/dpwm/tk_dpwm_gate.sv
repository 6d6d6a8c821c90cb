// Drive gate and pin flops of one channel
//
// The gate is open while the role is ACTIVE, JOINING or SHED, the stage is
// ready, its bias is on now and was on in the cycle before, and this
// controller owns the drive. The channel reads the open gate as it stands, and
// the pins come from a voted register loaded with the guard's next level and
// the gate of the next cycle, both built from the next values of their
// sources. The pins therefore carry exactly the levels of the guard and gate
// of their own cycle, from a flop and without any gate logic behind it.
module tk_dpwm_gate
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input role_e pm_dpwm_role,
    input role_e pm_dpwm_role_next,
    input logic pm_dpwm_bias_en,
    input logic pm_dpwm_bias_next,
    input logic sync_dpwm_ready,
    input logic sync_dpwm_ready_next,
    input logic own_dpwm_drive,
    input logic own_dpwm_drive_next,
    input logic [1:0] guard_gate_level_next,
    output logic gate_chan_open,
    output logic stage_pwm,
    output logic stage_pwm_en,
    output logic gate_tmr_err
);

  // Bias history, voted because a false low would cut a running pulse
  logic bias_seen_q;
  logic bias_err;

  tk_tmr_reg #(
      .W(1),
      .RESET(1'b0)
  ) u_bias_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(pm_dpwm_bias_en),
      .q(bias_seen_q),
      .err(bias_err)
  );

  function automatic logic role_allows(input role_e role);
    return (role == ROLE_ACTIVE) || (role == ROLE_JOINING) || (role == ROLE_SHED);
  endfunction

  logic role_open;
  logic role_open_next;

  assign role_open = role_allows(pm_dpwm_role);
  assign role_open_next = role_allows(pm_dpwm_role_next);

  // Gate of this cycle, for the channel's cut and start decisions
  assign gate_chan_open = role_open && sync_dpwm_ready && pm_dpwm_bias_en && bias_seen_q &&
      own_dpwm_drive;

  // Gate of the next cycle. The bias history then holds today's bias.
  logic gate_next;

  assign gate_next = role_open_next && sync_dpwm_ready_next && pm_dpwm_bias_next &&
      pm_dpwm_bias_en && own_dpwm_drive_next;

  // Pin flops as {enable, pwm}
  logic [1:0] pins_d;
  logic [1:0] pins_q;
  logic pins_err;

  assign pins_d = guard_gate_level_next & {2{gate_next}};

  tk_tmr_reg #(
      .W(2),
      .RESET('0)
  ) u_pins_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(pins_d),
      .q(pins_q),
      .err(pins_err)
  );

  assign stage_pwm_en = pins_q[1];
  assign stage_pwm = pins_q[0];
  assign gate_tmr_err = bias_err || pins_err;

endmodule
