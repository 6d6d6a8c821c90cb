// The sequencer with its feed-forward step shown only with its valid bit,
// which is all that the port carries
module tk_seq_ff_view
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_seq_t cfg_seq_cfg,
    input host_cmd_t cfg_all_cmd,
    input logic sync_seq_rail_en,
    input logic trk_valid,
    input ref_mv_t trk_code,
    input logic tb_all_tick_us,
    input err_sample_t vloop_all_err_s2,
    input prot_ctrl_t prot_all_ctrl,
    input logic pm_seq_phases_ready,
    input logic own_all_drive,
    input itot_t bal_all_itotal,
    input logic bal_seq_izero,
    input logic dpwm_all_period_tick,
    input logic signed [ACC_W-1:0] vloop_seq_x0,
    input logic [12:0] cfg_seq_oc_limit,
    input logic [3:0] cfg_seq_avg_shift,
    input xs_ctrl_t xs_all_ctrl,
    input xs_mirror_t xs_all_mirror,
    output ref_mv_t adc_ref_code,
    output seq_ctrl_t seq_all_ctrl,
    output duty_preload_t seq_vloop_preload,
    output ref_ff_t seq_vloop_ff_valid_view,
    output seq_status_t seq_all_status,
    output seq_xs_state_t seq_xs_state,
    output logic pgood,
    output logic seq_scrub_tmr_err
);

  ref_ff_t seq_vloop_ff;

  tk_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_seq_cfg(cfg_seq_cfg),
      .cfg_all_cmd(cfg_all_cmd),
      .sync_seq_rail_en(sync_seq_rail_en),
      .trk_valid(trk_valid),
      .trk_code(trk_code),
      .tb_all_tick_us(tb_all_tick_us),
      .vloop_all_err_s2(vloop_all_err_s2),
      .prot_all_ctrl(prot_all_ctrl),
      .pm_seq_phases_ready(pm_seq_phases_ready),
      .own_all_drive(own_all_drive),
      .bal_all_itotal(bal_all_itotal),
      .bal_seq_izero(bal_seq_izero),
      .dpwm_all_period_tick(dpwm_all_period_tick),
      .vloop_seq_x0(vloop_seq_x0),
      .cfg_seq_oc_limit(cfg_seq_oc_limit),
      .cfg_seq_avg_shift(cfg_seq_avg_shift),
      .xs_all_ctrl(xs_all_ctrl),
      .xs_all_mirror(xs_all_mirror),
      .adc_ref_code(adc_ref_code),
      .seq_all_ctrl(seq_all_ctrl),
      .seq_vloop_preload(seq_vloop_preload),
      .seq_vloop_ff(seq_vloop_ff),
      .seq_all_status(seq_all_status),
      .seq_xs_state(seq_xs_state),
      .pgood(pgood),
      .seq_scrub_tmr_err(seq_scrub_tmr_err)
  );

  assign seq_vloop_ff_valid_view = seq_vloop_ff.valid ? seq_vloop_ff : '0;

endmodule
