// Voltage loop: capture, spike filter, AVP and the 3p3z compensator
//
// Each ADC sample is filtered in cycle 2, corrected for the load line in
// cycle 3 and turned into a duty update in cycle 6. The compensator runs in
// parallel form on a gated clock, and its branch states are updated after the
// duty has left, so only d*e[n] sits on the sample's path.
module tk_vloop
  import tk_pkg::*;
  import tk_coef_pkg::*;
  import tk_vloop_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input adc_err_t adc_error,
    input cfg_vloop_t cfg_vloop_cfg,
    output logic vloop_cfg_coef_rd,
    output coef_addr_t vloop_cfg_coef_addr,
    input coef_t cfg_vloop_coef_data,
    output logic vloop_cfg_idle,
    /* verilator lint_off UNUSEDSIGNAL */  // the loop uses only ref_step, run, ramping and the holds
    input seq_ctrl_t seq_all_ctrl,
    input trans_ctrl_t trans_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pm_vloop_hold,
    input duty_preload_t seq_vloop_preload,
    input duty_preload_t trans_vloop_preload,
    input duty_preload_t pm_vloop_preload,
    input ref_ff_t seq_vloop_ff,
    input itot_t bal_all_itotal,
    input logic dpwm_all_period_tick,
    input logic [MAX_CH-1:0] bal_vloop_oc_fast,
    input logic [MAX_CH-1:0] pm_vloop_active,
    /* verilator lint_off UNUSEDSIGNAL */  // the loop uses standby, adopt and the frame marks
    input xs_ctrl_t xs_all_ctrl,
    input xs_mirror_t xs_all_mirror,
    /* verilator lint_on UNUSEDSIGNAL */
    output vloop_xs_state_t vloop_xs_state,
    output err_sample_t vloop_all_err_s2,
    output duty_preload_t vloop_dpwm_duty_s6,
    output vloop_status_t vloop_cfg_status,
    output logic vloop_gate_en,
    output logic vloop_scrub_tmr_err
);

  // Capture and spike filter
  logic capture_tmr_err;

  tk_vloop_capture u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_error(adc_error),
      .cfg_spike_thr(cfg_vloop_cfg.spike_thr),
      .cfg_spike_max(cfg_vloop_cfg.spike_max),
      .cfg_settle_samples(cfg_vloop_cfg.settle_samples),
      .seq_ref_step(seq_all_ctrl.ref_step),
      .capture_err_s2(vloop_all_err_s2),
      .capture_tmr_err(capture_tmr_err)
  );

  // Schedule
  logic [3:0] sched_comp_step;
  operand_sel_t sched_comp_sel_q;
  logic sched_comp_admit;
  logic sched_comp_commit;
  logic sched_clamp_emit;
  logic sched_comp_avp_product;
  logic sched_comp_avp_update;
  duty_preload_t sched_comp_preload_q;
  ref_ff_t sched_comp_ff_q;
  logic sched_comp_moving;
  logic sched_comp_limited;
  logic sched_comp_xs_load_q;
  logic sched_comp_xs_track_q;
  xs_mark_t sched_comp_mark_q;
  logic sched_comp_set_mark_valid;
  logic sched_gate_en_q;
  logic sched_idle_q;
  logic sched_tmr_err;

  // Standby tracking of an owner in linear regulation
  logic xs_track;
  xs_mark_t xs_mark;

  assign xs_mark.frame = xs_all_ctrl.peer_frame;
  assign xs_mark.set_start = xs_all_ctrl.set_start;

  assign xs_track = xs_all_ctrl.standby && xs_all_mirror.set_valid &&
      (xs_all_mirror.seq.state == SEQ_REGULATE) && !xs_all_mirror.pm.skip;

  tk_vloop_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .capture_sched_valid_s2(vloop_all_err_s2.valid),
      .capture_sched_err_s2(vloop_all_err_s2.err),
      .seq_hold(seq_all_ctrl.hold),
      .seq_run(seq_all_ctrl.run),
      .seq_ramping(seq_all_ctrl.ramping),
      .trans_hold(trans_all_ctrl.hold),
      .pm_vloop_hold(pm_vloop_hold),
      .xs_standby(xs_all_ctrl.standby),
      .xs_track(xs_track),
      .xs_adopt(xs_all_ctrl.adopt),
      .xs_mark(xs_mark),
      .seq_vloop_preload(seq_vloop_preload),
      .trans_vloop_preload(trans_vloop_preload),
      .pm_vloop_preload(pm_vloop_preload),
      .seq_vloop_ff(seq_vloop_ff),
      .dpwm_all_period_tick(dpwm_all_period_tick),
      .bal_vloop_oc_fast(bal_vloop_oc_fast),
      .pm_vloop_active(pm_vloop_active),
      .vloop_cfg_coef_rd(vloop_cfg_coef_rd),
      .vloop_cfg_coef_addr(vloop_cfg_coef_addr),
      .sched_comp_step(sched_comp_step),
      .sched_comp_sel_q(sched_comp_sel_q),
      .sched_comp_admit(sched_comp_admit),
      .sched_comp_commit(sched_comp_commit),
      .sched_clamp_emit(sched_clamp_emit),
      .sched_comp_avp_product(sched_comp_avp_product),
      .sched_comp_avp_update(sched_comp_avp_update),
      .sched_comp_preload_q(sched_comp_preload_q),
      .sched_comp_ff_q(sched_comp_ff_q),
      .sched_comp_moving(sched_comp_moving),
      .sched_comp_limited(sched_comp_limited),
      .sched_comp_xs_load_q(sched_comp_xs_load_q),
      .sched_comp_xs_track_q(sched_comp_xs_track_q),
      .sched_comp_mark_q(sched_comp_mark_q),
      .sched_comp_set_mark_valid(sched_comp_set_mark_valid),
      .sched_gate_en_q(sched_gate_en_q),
      .sched_idle_q(sched_idle_q),
      .sched_tmr_err(sched_tmr_err)
  );

  // Compensator clock
  logic gclk;

  tk_clk_gate u_clk_gate (
      .clk(clk),
      .en(sched_gate_en_q),
      .test_en(1'b0),
      .gclk(gclk)
  );

  // AVP and e[n]
  verr_t avp_comp_err_s3;
  prod_t comp_avp_product_q;

  tk_vloop_avp u_avp (
      .gclk(gclk),
      .rst_n(rst_n),
      .cfg_avp_en(cfg_vloop_cfg.avp_en),
      .sched_avp_admit(sched_comp_admit),
      .sched_avp_update(sched_comp_avp_update),
      .capture_avp_err_s2(vloop_all_err_s2.err),
      .comp_avp_product_q(comp_avp_product_q),
      .avp_comp_err_s3(avp_comp_err_s3)
  );

  // Compensator datapath
  acc_t comp_clamp_sum_s5;
  acc_t comp_xs_x0;
  acc_t comp_xs_x1;
  acc_t comp_xs_x2;
  logic comp_saturated;
  logic clamp_comp_hi_q;
  logic clamp_comp_lo_q;

  tk_vloop_comp u_comp (
      .gclk(gclk),
      .rst_n(rst_n),
      .sched_comp_step(sched_comp_step),
      .sched_comp_sel_q(sched_comp_sel_q),
      .sched_comp_commit(sched_comp_commit),
      .sched_comp_avp_product(sched_comp_avp_product),
      .sched_comp_preload_q(sched_comp_preload_q),
      .sched_comp_ff_q(sched_comp_ff_q),
      .sched_comp_moving(sched_comp_moving),
      .sched_comp_limited(sched_comp_limited),
      .sched_comp_xs_load_q(sched_comp_xs_load_q),
      .sched_comp_xs_track_q(sched_comp_xs_track_q),
      .sched_comp_mark_q(sched_comp_mark_q),
      .sched_comp_set_mark_valid(sched_comp_set_mark_valid),
      .xs_comp_state(xs_all_mirror.vloop),
      .cfg_vloop_coef_data(cfg_vloop_coef_data),
      .avp_comp_err_s3(avp_comp_err_s3),
      .clamp_comp_hi_q(clamp_comp_hi_q),
      .clamp_comp_lo_q(clamp_comp_lo_q),
      .cfg_duty_min(cfg_vloop_cfg.duty_min),
      .cfg_duty_max(cfg_vloop_cfg.duty_max),
      .cfg_avp_gain(cfg_vloop_cfg.avp_gain[17:1]),
      .bal_all_itotal(bal_all_itotal),
      .comp_clamp_sum_s5(comp_clamp_sum_s5),
      .comp_xs_x0(comp_xs_x0),
      .comp_xs_x1(comp_xs_x1),
      .comp_xs_x2(comp_xs_x2),
      .comp_avp_product_q(comp_avp_product_q),
      .comp_saturated(comp_saturated)
  );

  // Clamp and duty update
  tk_vloop_clamp u_clamp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_duty_min(cfg_vloop_cfg.duty_min),
      .cfg_duty_max(cfg_vloop_cfg.duty_max),
      .sched_clamp_emit(sched_clamp_emit),
      .sched_clamp_preload_q(sched_comp_preload_q),
      .comp_clamp_sum_s5(comp_clamp_sum_s5),
      .vloop_dpwm_duty_s6(vloop_dpwm_duty_s6),
      .clamp_comp_hi_q(clamp_comp_hi_q),
      .clamp_comp_lo_q(clamp_comp_lo_q)
  );

  // Saturation count
  logic [15:0] sat_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count_q <= '0;
    end else if (sched_comp_commit && comp_saturated && (sat_count_q != '1)) begin
      sat_count_q <= sat_count_q + 1'b1;
    end
  end

  // Status and voted-register errors
  logic tmr_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_err_q <= 1'b0;
    end else begin
      tmr_err_q <= capture_tmr_err | sched_tmr_err;
    end
  end

  assign vloop_cfg_status.duty = vloop_dpwm_duty_s6.duty;
  assign vloop_cfg_status.clamp_hi = clamp_comp_hi_q;
  assign vloop_cfg_status.clamp_lo = clamp_comp_lo_q;
  assign vloop_cfg_status.busy = !sched_idle_q;
  assign vloop_cfg_status.bank_active = cfg_vloop_cfg.bank_sel;
  assign vloop_cfg_status.sat_count = sat_count_q;

  assign vloop_xs_state.x0 = comp_xs_x0;
  assign vloop_xs_state.x1 = comp_xs_x1;
  assign vloop_xs_state.x2 = comp_xs_x2;
  assign vloop_xs_state.bank = cfg_vloop_cfg.bank_sel;

  assign vloop_cfg_idle = sched_idle_q;
  assign vloop_gate_en = sched_gate_en_q;
  assign vloop_scrub_tmr_err = tmr_err_q;

endmodule
