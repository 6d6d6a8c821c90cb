// Bound checker for the current balance front end
module tk_balance_checker
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,
    input cfg_balance_t cfg_bal_cfg,
    input logic [NUM_CH-1:0] stage_isense_valid,
    input isense_t [NUM_CH-1:0] stage_isense,
    input role_e [NUM_CH-1:0] pm_all_role,
    input trim_t [NUM_CH-1:0] bal_dpwm_trim,
    input logic [NUM_CH-1:0] bal_dpwm_oc_fast,
    input logic [NUM_CH-1:0] bal_dpwm_neg_limit,
    input logic [NUM_CH-1:0] bal_dpwm_izero,
    input logic [NUM_CH-1:0] bal_pm_phase_fault,
    input fault_event_t [NUM_CH-1:0] bal_prot_event
);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    // Trims only on ACTIVE channels, inside the clamp
    a_trim_active_only :
    assert property (@(posedge clk) disable iff (!rst_n) (($past(
        pm_all_role[ch]
    ) != ROLE_ACTIVE) || !$past(
        cfg_bal_cfg.trim_en
    )) |-> (bal_dpwm_trim[ch] == '0));

    a_trim_clamped :
    assert property (@(posedge clk) disable iff (!rst_n) ($stable(
        cfg_bal_cfg.trim_max
    ) && $past(
        $stable(cfg_bal_cfg.trim_max)
    )) |-> (($signed(
        bal_dpwm_trim[ch]
    ) <= $signed(
        {1'b0, cfg_bal_cfg.trim_max}
    )) && ($signed(
        bal_dpwm_trim[ch]
    ) >= -$signed(
        {1'b0, cfg_bal_cfg.trim_max}
    ))));

    // Level flags follow the latest sample
    a_oc_fast :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        stage_isense_valid[ch]
    ) |-> (bal_dpwm_oc_fast[ch] == ($signed(
        $past(stage_isense[ch])
    ) > $signed(
        {1'b0, $past(cfg_bal_cfg.oc_phase_limit)}
    ))));

    // A full-scale sample cuts the channel too
    a_neg_limit :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        stage_isense_valid[ch]
    ) |-> (bal_dpwm_neg_limit[ch] == (($signed(
        $past(stage_isense[ch])
    ) < -$signed(
        {1'b0, $past(cfg_bal_cfg.neg_limit)}
    )) || ($signed(
        $past(stage_isense[ch])
    ) == 511) || ($signed(
        $past(stage_isense[ch])
    ) == -512))));

    a_izero :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        stage_isense_valid[ch]
    ) |-> (bal_dpwm_izero[ch] == ($signed(
        $past(stage_isense[ch])
    ) <= 0)));

    a_flags_hold :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        stage_isense_valid[ch]
    ) |-> ($stable(
        bal_dpwm_oc_fast[ch]
    ) && $stable(
        bal_dpwm_neg_limit[ch]
    ) && $stable(
        bal_dpwm_izero[ch]
    )));

    // Phase faults are pulses with their event, only on powered channels
    a_fault_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
      bal_pm_phase_fault[ch] |=> !bal_pm_phase_fault[ch]);

    a_fault_event :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bal_prot_event[ch].valid &&
       (bal_prot_event[ch].code inside {FLT_OC_PHASE, FLT_STUCK, FLT_OPEN, FLT_SHORT})) ==
        bal_pm_phase_fault[ch]);

    a_event_code :
    assert property (@(posedge clk) disable iff (!rst_n)
      bal_prot_event[ch].valid |->
        ((bal_prot_event[ch].code inside
          {FLT_OC_PHASE, FLT_NEG_CURRENT, FLT_STUCK, FLT_OPEN, FLT_SHORT}) &&
         (bal_prot_event[ch].channel == 4'(ch))));

    // A negative current event follows a sample under the limit on a powered channel
    a_neg_event :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bal_prot_event[ch].valid && (bal_prot_event[ch].code == FLT_NEG_CURRENT)) |->
        ($past(
        stage_isense_valid[ch]
    ) && bal_dpwm_neg_limit[ch] && ($past(
        pm_all_role[ch]
    ) inside {ROLE_WAKING, ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED}) && ($signed(
        bal_prot_event[ch].value
    ) == $signed(
        $past(stage_isense[ch])
    ))));

    a_fault_powered :
    assert property (@(posedge clk) disable iff (!rst_n) bal_pm_phase_fault[ch] |-> ($past(
        pm_all_role[ch]
    ) inside {ROLE_WAKING, ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED}));
  end

endmodule
