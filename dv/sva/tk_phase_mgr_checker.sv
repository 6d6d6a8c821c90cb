// Bound checker for the phase manager
module tk_phase_mgr_checker
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,
    input seq_ctrl_t seq_all_ctrl,
    input logic [NUM_CH-1:0] sync_all_ready,
    input role_e [NUM_CH-1:0] pm_all_role,
    input logic [NUM_CH-1:0] pm_all_bias_en,
    input logic [3:0] pm_dpwm_n_active,
    input pm_dpwm_t pm_dpwm_ctrl,
    input logic pm_vloop_hold,
    input fault_event_t pm_prot_event,
    input pm_status_t pm_cfg_status,
    input logic xs_takeover,
    input logic [NUM_CH-1:0] retire_mask,
    input role_e [NUM_CH-1:0] role_voted,
    input logic [NUM_CH-1:0] fault
);

  logic [NUM_CH-1:0] counted;
  logic [NUM_CH-1:0] joining;
  logic [NUM_CH-1:0] ready_shed;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      counted[ch] = (pm_all_role[ch] == ROLE_ACTIVE) || (pm_all_role[ch] == ROLE_JOINING);
      joining[ch] = pm_all_role[ch] == ROLE_JOINING;
      ready_shed[ch] = (pm_all_role[ch] == ROLE_SHED) && sync_all_ready[ch];
    end
  end

  // Phase count
  a_n_is_role_count :
  assert property (@(posedge clk) disable iff (!rst_n) pm_dpwm_n_active == 4'($countones(counted)));

  a_status_n :
  assert property (@(posedge clk) disable iff (!rst_n) pm_cfg_status.n_active == $past(
      pm_dpwm_n_active
  ));

  a_one_joiner :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(joining) <= 1);

  a_join_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pm_dpwm_ctrl.join_valid == (joining != '0));

  // A drop to zero phases never leaves a ready SHED phase waiting
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    // The output role is the voted role, and a fault stops switching a cycle later
    a_role_voted :
    assert property (@(posedge clk) disable iff (!rst_n) pm_all_role[ch] == role_voted[ch]);

    a_fault_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      fault[ch] |=> !(pm_all_role[ch] inside {ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED}));

    a_no_bias_retired :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pm_all_role[ch] == ROLE_RETIRED) |-> !pm_all_bias_en[ch]);

    // A masked channel is RETIRED from the cycle after its bit arrives
    a_masked_retired :
    assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(retire_mask[ch]) |-> (pm_all_role[ch] == ROLE_RETIRED) &&
      !pm_all_bias_en[ch]);

    a_bias_follows_role :
    assert property (@(posedge clk) disable iff (!rst_n)
      pm_all_bias_en[ch] == ((pm_all_role[ch] == ROLE_WAKING) ||
                             (pm_all_role[ch] == ROLE_JOINING) ||
                             (pm_all_role[ch] == ROLE_ACTIVE) || (pm_all_role[ch] == ROLE_SHED)));

    a_no_idle_shed_at_zero :
    assert property (@(posedge clk) disable iff (!rst_n) ((pm_dpwm_n_active == 4'd0) && ($past(
        pm_dpwm_n_active
    ) != 4'd0)) |-> !((pm_all_role[ch] == ROLE_SHED) && $past(
        ready_shed[ch]
    )));

    a_retired_stays :
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        pm_all_role[ch]
    ) == ROLE_RETIRED) && !$past(
        xs_takeover
    ) |-> (pm_all_role[ch] inside {ROLE_RETIRED, ROLE_SPARE, ROLE_OFF}));
  end

  // Pulse skipping
  a_skip_one_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_dpwm_ctrl.skip_mode |-> (pm_dpwm_n_active == 4'd1));

  a_skip_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pm_dpwm_ctrl.skip_mode |-> pm_vloop_hold);

  // or in the cycle after a takeover of a skip image
  a_hold_only_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      pm_vloop_hold |-> (pm_dpwm_ctrl.skip_mode || $past(
      pm_dpwm_ctrl.skip_mode
  ) || $past(
      xs_takeover
  )));

  // Events
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_prot_event.valid |->
      ((pm_prot_event.code == FLT_READY) || (pm_prot_event.code == FLT_RETIRE_MASK) ||
       (pm_prot_event.code == FLT_SPARE_EXHAUSTED)));

  // Nothing runs with the sequencer at OFF
  a_off_no_bias :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      seq_all_ctrl.state
  ) == SEQ_OFF) |-> (pm_all_bias_en == '0));

endmodule
