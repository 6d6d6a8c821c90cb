// DPWM and interleaver
//
// The mixer turns the loop's common duty into one duty register per channel,
// with the balance trim and a correction that evens out the duty each channel
// latches from the moving word.
// A voted master counter and the offset table place each channel's period
// start at k * PERIOD / N among the switching channels, and every channel runs
// its own counter, modulator, output guard and drive gate from there.
module tk_dpwm
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,
    input cfg_dpwm_t cfg_dpwm_cfg,
    input duty_preload_t vloop_dpwm_duty_s6,
    input role_e [NUM_CH-1:0] pm_all_role,
    input role_e [NUM_CH-1:0] pm_dpwm_role_next,
    input logic [NUM_CH-1:0] pm_all_bias_en,
    input logic [NUM_CH-1:0] pm_dpwm_bias_next,
    input logic [3:0] pm_dpwm_n_active,
    input pm_dpwm_t pm_dpwm_ctrl,
    input trim_t [NUM_CH-1:0] bal_dpwm_trim,
    input logic [NUM_CH-1:0] bal_dpwm_oc_fast,
    input logic [NUM_CH-1:0] bal_dpwm_neg_limit,
    input logic [NUM_CH-1:0] bal_dpwm_izero,
    /* verilator lint_off UNUSEDSIGNAL */  // hold, event and hiccup fields act through other units
    input trans_ctrl_t trans_all_ctrl,
    input prot_ctrl_t prot_all_ctrl,
    input seq_ctrl_t seq_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_CH-1:0] sync_all_ready,
    input logic [NUM_CH-1:0] sync_dpwm_ready_next,
    input logic own_all_drive,
    input logic own_all_drive_next,
    input xs_dpwm_ctrl_t xs_dpwm_ctrl,
    output logic [NUM_CH-1:0] stage_pwm,
    output logic [NUM_CH-1:0] stage_pwm_en,
    output logic dpwm_all_period_tick,
    output duty_t [NUM_CH-1:0] dpwm_all_chan_duty,
    output logic [NUM_CH-1:0] dpwm_all_switching,
    output logic [CNT_W-1:0] dpwm_xs_count,
    output logic dpwm_scrub_tmr_err
);

  localparam int unsigned OFFSET_W = CNT_W + DUTY_FRAC_W;

  // Master timing
  count_t master_count;
  count_t master_period;
  count_t master_half;
  logic [3:0] master_dead;
  logic [5:0] master_min_on;
  logic [5:0] master_min_off;
  count_t master_on_max;
  logic master_dither_en;
  logic master_err;

  tk_dpwm_master u_master (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_dpwm_cfg(cfg_dpwm_cfg),
      .xs_master_align(xs_dpwm_ctrl.align),
      .xs_master_count(xs_dpwm_ctrl.count),
      .master_all_count(master_count),
      .master_all_period(master_period),
      .master_all_half(master_half),
      .master_all_dead(master_dead),
      .master_all_min_on(master_min_on),
      .master_all_min_off(master_min_off),
      .master_all_on_max(master_on_max),
      .master_all_dither_en(master_dither_en),
      .dpwm_all_period_tick(dpwm_all_period_tick),
      .master_tmr_err(master_err)
  );

  // Offset table
  //
  // A standby with an adopted image lays its channels out by the owner's
  // roles, so that after a takeover each channel's first period start is the
  // owner's. The select is one cycle late to cover the cycle between drive_oe
  // and the phase manager's role load.
  logic layout_mirror_q;
  role_e [NUM_CH-1:0] layout_role;
  logic [3:0] layout_n_active;
  logic [NUM_CH-1:0] counted;
  logic [NUM_CH-1:0][OFFSET_W-1:0] offset_q4;
  logic offset_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layout_mirror_q <= 1'b0;
    end else begin
      layout_mirror_q <= xs_dpwm_ctrl.layout;
    end
  end

  assign layout_role = layout_mirror_q ? xs_dpwm_ctrl.role[NUM_CH-1:0] : pm_all_role;
  assign layout_n_active = layout_mirror_q ? xs_dpwm_ctrl.n_active : pm_dpwm_n_active;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_counted
    assign counted[ch] = (layout_role[ch] == ROLE_ACTIVE) || (layout_role[ch] == ROLE_JOINING);
  end

  tk_dpwm_offset #(
      .NUM_CH(NUM_CH)
  ) u_offset (
      .clk(clk),
      .rst_n(rst_n),
      .master_offset_period(master_period),
      .pm_dpwm_n_active(layout_n_active),
      .dpwm_offset_counted(counted),
      .offset_chan_q4(offset_q4),
      .offset_tmr_err(offset_err)
  );

  // Duty mixer and sample correction
  logic [NUM_CH-1:0] chan_latched;
  logic duty_fresh;
  logic mixer_err;

  tk_dpwm_mixer #(
      .NUM_CH(NUM_CH)
  ) u_mixer (
      .clk(clk),
      .rst_n(rst_n),
      .vloop_dpwm_duty_s6(vloop_dpwm_duty_s6),
      .pm_all_role(pm_all_role),
      .pm_dpwm_ctrl(pm_dpwm_ctrl),
      .bal_dpwm_trim(bal_dpwm_trim),
      .seq_all_ctrl(seq_all_ctrl),
      .master_mixer_tick(dpwm_all_period_tick),
      .chan_mixer_latched(chan_latched),
      .xs_mixer_pending(xs_dpwm_ctrl.pending),
      .dpwm_all_chan_duty(dpwm_all_chan_duty),
      .mixer_chan_fresh(duty_fresh),
      .mixer_tmr_err(mixer_err)
  );

  // Channels
  logic [NUM_CH-1:0] chan_err;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    tk_dpwm_channel u_channel (
        .clk(clk),
        .rst_n(rst_n),
        .master_all_count(master_count),
        .master_all_half(master_half),
        .master_all_dead(master_dead),
        .master_all_min_on(master_min_on),
        .master_all_min_off(master_min_off),
        .master_all_on_max(master_on_max),
        .master_all_dither_en(master_dither_en),
        .offset_chan_q4(offset_q4[ch]),
        .mixer_chan_duty(dpwm_all_chan_duty[ch]),
        .mixer_chan_fresh(duty_fresh),
        .pm_dpwm_role(pm_all_role[ch]),
        .pm_dpwm_role_next(pm_dpwm_role_next[ch]),
        .pm_dpwm_bias_en(pm_all_bias_en[ch]),
        .pm_dpwm_bias_next(pm_dpwm_bias_next[ch]),
        .sync_dpwm_ready(sync_all_ready[ch]),
        .sync_dpwm_ready_next(sync_dpwm_ready_next[ch]),
        .own_dpwm_drive(own_all_drive),
        .own_dpwm_drive_next(own_all_drive_next),
        .xs_dpwm_stop(xs_dpwm_ctrl.stop),
        .xs_dpwm_pending(xs_dpwm_ctrl.pending),
        .seq_dpwm_run(seq_all_ctrl.run),
        .seq_dpwm_diode_emul(seq_all_ctrl.diode_emul),
        .pm_dpwm_skip_mode(pm_dpwm_ctrl.skip_mode),
        .pm_dpwm_skip_fire(pm_dpwm_ctrl.skip_fire),
        .pm_dpwm_skip_on(pm_dpwm_ctrl.skip_on),
        .bal_dpwm_oc_fast(bal_dpwm_oc_fast[ch]),
        .bal_dpwm_neg_limit(bal_dpwm_neg_limit[ch]),
        .bal_dpwm_izero(bal_dpwm_izero[ch]),
        .trans_dpwm_allon(trans_all_ctrl.allon),
        .trans_dpwm_blank(trans_all_ctrl.blank),
        .prot_dpwm_shutdown(prot_all_ctrl.shutdown),
        .prot_dpwm_ov_hold(prot_all_ctrl.ov_hold),
        .stage_pwm(stage_pwm[ch]),
        .stage_pwm_en(stage_pwm_en[ch]),
        .chan_all_switching(dpwm_all_switching[ch]),
        .chan_mixer_latched(chan_latched[ch]),
        .chan_tmr_err(chan_err[ch])
    );
  end

  // Voter disagreements
  logic tmr_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_err_q <= 1'b0;
    end else begin
      tmr_err_q <= master_err || offset_err || mixer_err || (|chan_err);
    end
  end

  assign dpwm_scrub_tmr_err = tmr_err_q;
  assign dpwm_xs_count = master_count;

endmodule
