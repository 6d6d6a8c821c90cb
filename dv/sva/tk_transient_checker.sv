// Bound checker for the transient path
module tk_transient_checker
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_transient_t cfg_trans_cfg,
    input seq_ctrl_t seq_all_ctrl,
    input seq_status_t seq_all_status,
    input pm_dpwm_t pm_dpwm_ctrl,
    input trans_ctrl_t trans_all_ctrl,
    input duty_preload_t trans_vloop_preload
);

  int unsigned override_cycles;

  // An event while skip_mode was high, one and two cycles back
  logic skip_q;
  logic [1:0] skip_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= 1'b0;
      skip_event_q <= '0;
    end else begin
      skip_q <= pm_dpwm_ctrl.skip_mode;
      skip_event_q <= {skip_event_q[0], trans_all_ctrl.event_pulse && skip_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      override_cycles <= 0;
    end else if (trans_all_ctrl.hold) begin
      override_cycles <= override_cycles + 1;
    end else begin
      override_cycles <= 0;
    end
  end

  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(trans_all_ctrl.allon && trans_all_ctrl.blank));

  a_hold_is_override :
  assert property (@(posedge clk) disable iff (!rst_n)
    trans_all_ctrl.hold == (trans_all_ctrl.allon || trans_all_ctrl.blank));

  // An all-on that starts in pulse skipping shows once skip_mode has dropped, within two cycles
  a_event_starts_override :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trans_all_ctrl.event_pulse && !skip_q) |-> (trans_all_ctrl.hold && !$past(
      trans_all_ctrl.hold
  )));

  a_skip_event_starts_override :
  assert property (@(posedge clk) disable iff (!rst_n)
    skip_event_q[1] |-> (trans_all_ctrl.allon || $past(trans_all_ctrl.allon)));

  a_override_has_event :
  assert property (@(posedge clk) disable iff (!rst_n) (trans_all_ctrl.hold && !$past(
      trans_all_ctrl.hold
  )) |-> (trans_all_ctrl.event_pulse || (skip_event_q != '0)));

  // Bounded override, with the limit taken as 1 when programmed 0
  a_allon_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (trans_all_ctrl.allon && $stable(
      cfg_trans_cfg.allon_max
  )) |-> (override_cycles < ((cfg_trans_cfg.allon_max == 0) ? 1 : int'(cfg_trans_cfg.allon_max))));

  a_blank_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (trans_all_ctrl.blank && $stable(
      cfg_trans_cfg.blank_max
  )) |-> (override_cycles < ((cfg_trans_cfg.blank_max == 0) ? 1 : int'(cfg_trans_cfg.blank_max))));

  a_only_in_regulate :
  assert property (@(posedge clk) disable iff (!rst_n) trans_all_ctrl.hold |-> ($past(
      seq_all_ctrl.state
  ) == SEQ_REGULATE) && $past(
      cfg_trans_cfg.enable
  ));

  a_not_while_skipping :
  assert property (@(posedge clk) disable iff (!rst_n) trans_all_ctrl.hold |-> !$past(
      pm_dpwm_ctrl.skip_mode
  ));

  a_not_while_joining :
  assert property (@(posedge clk) disable iff (!rst_n) trans_all_ctrl.hold |-> !$past(
      pm_dpwm_ctrl.join_valid
  ));

  a_not_while_ramping :
  assert property (@(posedge clk) disable iff (!rst_n) trans_all_ctrl.hold |-> !$past(
      seq_all_ctrl.ramping
  ));

  a_start_with_pgood :
  assert property (@(posedge clk) disable iff (!rst_n) trans_all_ctrl.event_pulse |-> $past(
      seq_all_status.pgood
  ));

  a_handback_at_exit :
  assert property (@(posedge clk) disable iff (!rst_n) trans_vloop_preload.valid |-> ($past(
      trans_all_ctrl.hold
  ) && !trans_all_ctrl.hold));

endmodule
