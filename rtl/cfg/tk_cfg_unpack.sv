// Unit configs from the decoded active words, registered every cycle
module tk_cfg_unpack
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,
    input reg_word_t [CFG_REGS-1:0] active_data,
    output cfg_vloop_t cfg_vloop_cfg,
    output cfg_transient_t cfg_trans_cfg,
    output cfg_balance_t cfg_bal_cfg,
    output cfg_dpwm_t cfg_dpwm_cfg,
    output cfg_phase_t cfg_pm_cfg,
    output cfg_seq_t cfg_seq_cfg,
    output cfg_protect_t cfg_prot_cfg,
    output cfg_telem_t cfg_telem_cfg,
    output cfg_redund_t cfg_xs_cfg
);

  typedef struct packed {
    cfg_vloop_t vloop;
    cfg_transient_t trans;
    cfg_balance_t bal;
    cfg_dpwm_t dpwm;
    cfg_phase_t pm;
    cfg_seq_t seq;
    cfg_protect_t prot;
    cfg_telem_t telem;
    cfg_redund_t xs;
  } unit_cfg_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the reserved fields of every register
  function automatic unit_cfg_t unpack(input reg_word_t [CFG_REGS-1:0] words);
    reg_ctrl_t ctrl_reg;
    reg_vout_t vout_reg;
    reg_ramp_t ramp_reg;
    reg_pgood_t pgood_reg;
    reg_vin_t vin_reg;
    reg_loop_t loop_reg;
    reg_duty_t duty_reg;
    reg_avp_t avp_reg;
    reg_trans_t trans_reg;
    reg_trans_time_t trans_time_reg;
    reg_dpwm_t dpwm_reg;
    reg_phase_t phase_reg;
    reg_phase_thr_t phase_thr_reg;
    reg_skip_t skip_reg;
    reg_join_t join_rate_reg;
    reg_bal_t bal_reg;
    reg_ocp_t ocp_reg;
    reg_oct_t oct_reg;
    reg_ovuv_t ovuv_reg;
    reg_prot_time_t prot_time_reg;
    reg_ot_t ot_reg;
    reg_hiccup_t hiccup_reg;
    reg_telem_t telem_reg;
    reg_detect_t detect_reg;
    reg_detect_time_t detect_time_reg;
    reg_retire_t retire_reg;
    reg_xs_t xs_reg;
    unit_cfg_t unit;

    ctrl_reg = reg_ctrl_t'(words[REG_CTRL]);
    vout_reg = reg_vout_t'(words[REG_VOUT]);
    ramp_reg = reg_ramp_t'(words[REG_RAMP]);
    pgood_reg = reg_pgood_t'(words[REG_PGOOD]);
    vin_reg = reg_vin_t'(words[REG_VIN]);
    loop_reg = reg_loop_t'(words[REG_LOOP]);
    duty_reg = reg_duty_t'(words[REG_DUTY]);
    avp_reg = reg_avp_t'(words[REG_AVP]);
    trans_reg = reg_trans_t'(words[REG_TRANS]);
    trans_time_reg = reg_trans_time_t'(words[REG_TRANS_TIME]);
    dpwm_reg = reg_dpwm_t'(words[REG_DPWM]);
    phase_reg = reg_phase_t'(words[REG_PHASE]);
    phase_thr_reg = reg_phase_thr_t'(words[REG_PHASE_THR]);
    skip_reg = reg_skip_t'(words[REG_SKIP]);
    join_rate_reg = reg_join_t'(words[REG_JOIN]);
    bal_reg = reg_bal_t'(words[REG_BAL]);
    ocp_reg = reg_ocp_t'(words[REG_OCP]);
    oct_reg = reg_oct_t'(words[REG_OCT]);
    ovuv_reg = reg_ovuv_t'(words[REG_OVUV]);
    prot_time_reg = reg_prot_time_t'(words[REG_PROT_TIME]);
    ot_reg = reg_ot_t'(words[REG_OT]);
    hiccup_reg = reg_hiccup_t'(words[REG_HICCUP]);
    detect_reg = reg_detect_t'(words[REG_DETECT]);
    detect_time_reg = reg_detect_time_t'(words[REG_DETECT_TIME]);
    retire_reg = reg_retire_t'(words[REG_RETIRE]);

    // Voltage loop
    unit.vloop.bank_sel = ctrl_reg.bank_sel;
    unit.vloop.avp_en = ctrl_reg.avp_en;
    unit.vloop.avp_gain = avp_reg.avp_gain;
    unit.vloop.settle_samples = loop_reg.settle_samples;
    unit.vloop.spike_max = loop_reg.spike_max;
    unit.vloop.spike_thr = loop_reg.spike_thr;
    unit.vloop.duty_max = duty_reg.duty_max;
    unit.vloop.duty_min = duty_reg.duty_min;

    // Transient path
    unit.trans.enable = ctrl_reg.transient_en;
    unit.trans.level_thr = trans_reg.level_thr;
    unit.trans.slope_thr = trans_reg.slope_thr;
    unit.trans.span_thr = trans_reg.span_thr;
    unit.trans.load_shift = trans_reg.load_shift;
    unit.trans.allon_max = trans_time_reg.allon_max;
    unit.trans.blank_max = trans_time_reg.blank_max;
    unit.trans.rearm_samples = trans_time_reg.rearm_samples;

    // Current balance
    unit.bal.trim_en = ctrl_reg.trim_en;
    unit.bal.avg_shift = bal_reg.avg_shift;
    unit.bal.trim_shift = bal_reg.trim_shift;
    unit.bal.trim_max = bal_reg.trim_max;
    unit.bal.oc_phase_limit = ocp_reg.oc_phase_limit;
    unit.bal.oc_persist = ocp_reg.oc_persist;
    unit.bal.neg_limit = ocp_reg.neg_limit;
    unit.bal.short_en = detect_time_reg.short_en;
    unit.bal.open_en = detect_time_reg.open_en;
    unit.bal.stuck_en = detect_time_reg.stuck_en;
    unit.bal.short_rise = detect_reg.short_rise;
    unit.bal.short_count = detect_reg.short_count;
    unit.bal.stuck_band = detect_reg.stuck_band;
    unit.bal.stuck_periods = detect_time_reg.stuck_periods;
    unit.bal.open_band = detect_reg.open_band;
    unit.bal.open_current = detect_reg.open_current;
    unit.bal.open_duty = detect_time_reg.open_duty;
    unit.bal.open_periods = detect_time_reg.open_periods;

    // DPWM
    unit.dpwm.period = dpwm_reg.period;
    unit.dpwm.dead_time = dpwm_reg.dead_time;
    unit.dpwm.min_on = dpwm_reg.min_on;
    unit.dpwm.min_off = dpwm_reg.min_off;
    unit.dpwm.dither_en = ctrl_reg.dither_en;

    // Phase manager
    unit.pm.active_count = phase_reg.active_count;
    unit.pm.spare_count = phase_reg.spare_count;
    unit.pm.n_max = phase_reg.n_max;
    unit.pm.dwell_periods = phase_reg.dwell_periods;
    unit.pm.ready_timeout_us = phase_reg.ready_timeout_us;
    unit.pm.shed_en = ctrl_reg.shed_en;
    unit.pm.skip_en = ctrl_reg.skip_en;
    unit.pm.i_add = phase_thr_reg.i_add;
    unit.pm.i_shed = phase_thr_reg.i_shed;
    unit.pm.skip_thr = skip_reg.skip_thr;
    unit.pm.skip_on = skip_reg.skip_on;
    unit.pm.skip_band = skip_reg.skip_band;
    unit.pm.skip_exit = skip_reg.skip_exit;
    unit.pm.join_rate = join_rate_reg.join_rate;
    unit.pm.vin_recip = vin_reg.vin_recip;
    unit.pm.retire_mask = retire_reg.mask;

    // Sequencer
    unit.seq.sw_en = ctrl_reg.sw_en;
    unit.seq.en_pin_sel = ctrl_reg.en_pin_sel;
    unit.seq.track_en = ctrl_reg.track_en;
    unit.seq.margin = ctrl_reg.margin;
    unit.seq.target_mv = vout_reg.target_mv;
    unit.seq.ramp_div = ramp_reg.ramp_div;
    unit.seq.prebias_max_us = ramp_reg.prebias_max_us;
    unit.seq.pg_window_mv = pgood_reg.pg_window_mv;
    unit.seq.pg_delay_us = pgood_reg.pg_delay_us;
    unit.seq.vin_recip = vin_reg.vin_recip;
    unit.seq.hiccup_delay_us = hiccup_reg.hiccup_delay_us;
    unit.seq.period = dpwm_reg.period;
    unit.seq.dead_time = dpwm_reg.dead_time;

    // Protection
    unit.prot.ov_mv = ovuv_reg.ov_mv;
    unit.prot.uv_mv = ovuv_reg.uv_mv;
    unit.prot.uv_count = prot_time_reg.uv_count;
    unit.prot.ov_hold_us = prot_time_reg.ov_hold_us;
    unit.prot.oc_total_limit = oct_reg.oc_total_limit;
    unit.prot.oc_total_count = oct_reg.oc_total_count;
    unit.prot.ot_limit = ot_reg.ot_limit;
    unit.prot.ot_count = ot_reg.ot_count;
    unit.prot.retry_limit = hiccup_reg.retry_limit;
    unit.prot.retry_clear_ms = hiccup_reg.retry_clear_ms;
    unit.prot.irq_mask = words[REG_IRQ_MASK];

    telem_reg = reg_telem_t'(words[REG_TELEM]);
    unit.telem.enable = telem_reg.enable;
    unit.telem.avg_shift = telem_reg.avg_shift;

    // Cross-strap
    xs_reg = reg_xs_t'(words[REG_XS]);
    unit.xs.holdoff_us = xs_reg.holdoff_us;
    unit.xs.hb_timeout_us = xs_reg.hb_timeout_us;
    unit.xs.offer_timeout_us = xs_reg.offer_timeout_us;
    unit.xs.release_periods = xs_reg.release_periods;

    return unit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset value
  reg_word_t [CFG_REGS-1:0] reset_words;

  for (genvar i = 0; i < CFG_REGS; i++) begin : g_reset
    assign reset_words[i] = cfg_reset_value(i, NUM_CH);
  end

  unit_cfg_t unit_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_cfg_q <= unpack(reset_words);
    end else begin
      unit_cfg_q <= unpack(active_data);
    end
  end

  assign cfg_vloop_cfg = unit_cfg_q.vloop;
  assign cfg_trans_cfg = unit_cfg_q.trans;
  assign cfg_bal_cfg = unit_cfg_q.bal;
  assign cfg_dpwm_cfg = unit_cfg_q.dpwm;
  assign cfg_pm_cfg = unit_cfg_q.pm;
  assign cfg_seq_cfg = unit_cfg_q.seq;
  assign cfg_prot_cfg = unit_cfg_q.prot;
  assign cfg_telem_cfg = unit_cfg_q.telem;
  assign cfg_xs_cfg = unit_cfg_q.xs;

endmodule
