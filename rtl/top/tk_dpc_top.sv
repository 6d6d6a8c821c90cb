// Tikopia-DPC digital multiphase controller, both builds
//
// One clock, one reset domain. The voltage loop feeds the DPWM duty mixer on
// the 8-cycle main path; balance, phase manager, sequencer and protection sit
// beside it and act on the DPWM through override and role inputs. The
// cross-strap unit decides with the twin which controller drives the stages.
module tk_dpc_top
  import tk_pkg::*;
#(
  parameter int unsigned NUM_CH = LARGE_NUM_CH,
  parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH
) (
  input  logic clk,
  input  logic rst_n,

  // APB4 slave
  input  logic psel,
  input  logic penable,
  input  logic pwrite,
  input  logic [APB_ADDR_W-1:0] paddr,
  input  logic [31:0] pwdata,
  input  logic [3:0] pstrb,
  input  logic [2:0] pprot,
  output logic [31:0] prdata,
  output logic pready,
  output logic pslverr,

  // Window ADC
  input  logic adc_valid,
  input  adc_err_t adc_error,
  output ref_mv_t adc_ref_code,

  // Power stages
  output logic [NUM_CH-1:0] stage_pwm,
  output logic [NUM_CH-1:0] stage_pwm_en,
  output logic [NUM_CH-1:0] stage_bias_en,
  input  logic [NUM_CH-1:0] stage_ready,
  input  logic [NUM_CH-1:0] stage_isense_valid,
  input  isense_t [NUM_CH-1:0] stage_isense,
  input  logic [NUM_CH-1:0] stage_temp_valid,
  input  temp_t [NUM_CH-1:0] stage_temp,

  // Drive ownership
  output logic drive_oe,
  output logic drive_claim,
  input  logic drive_line,
  input  logic ctrl_id,

  // Cross-strap
  output logic xs_tx,
  input  logic xs_rx,

  // Rail
  input  logic rail_en,
  input  logic trk_valid,
  input  ref_mv_t trk_code,
  output logic pgood,
  output logic irq
);

  // Reset and input synchronizers
  logic rst_sync_n;

  logic [NUM_CH-1:0] sync_all_ready;
  logic [NUM_CH-1:0] sync_dpwm_ready_next;
  logic sync_all_drive_line;
  logic sync_seq_rail_en;

  tk_rst_sync u_rst_sync (
    .clk(clk),
    .rst_async_n(rst_n),
    .rst_sync_n(rst_sync_n)
  );

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ready_sync
    tk_sync_voted u_ready_sync (
      .clk(clk),
      .rst_n(rst_sync_n),
      .async_in(stage_ready[ch]),
      .sync_out(sync_all_ready[ch]),
      .sync_next(sync_dpwm_ready_next[ch])
    );
  end

  /* verilator lint_off PINCONNECTEMPTY */  // only the ready synchronizers feed the pin flops
  tk_sync_voted u_drive_line_sync (
    .clk(clk),
    .rst_n(rst_sync_n),
    .async_in(drive_line),
    .sync_out(sync_all_drive_line),
    .sync_next()
  );

  tk_sync_voted u_rail_en_sync (
    .clk(clk),
    .rst_n(rst_sync_n),
    .async_in(rail_en),
    .sync_out(sync_seq_rail_en),
    .sync_next()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Timebase
  logic tb_all_tick_us;
  timestamp_t tb_all_timestamp;

  tk_timebase u_timebase (
    .clk(clk),
    .rst_n(rst_sync_n),
    .tb_all_tick_us(tb_all_tick_us),
    .tb_all_timestamp(tb_all_timestamp)
  );

  logic own_all_drive;
  logic own_all_drive_next;

  // Inter-unit signals
  cfg_vloop_t cfg_vloop_cfg;
  cfg_transient_t cfg_trans_cfg;
  cfg_balance_t cfg_bal_cfg;
  cfg_dpwm_t cfg_dpwm_cfg;
  cfg_phase_t cfg_pm_cfg;
  cfg_seq_t cfg_seq_cfg;
  cfg_protect_t cfg_prot_cfg;
  cfg_telem_t cfg_telem_cfg;
  host_cmd_t cfg_all_cmd;
  coef_t cfg_vloop_coef_data;
  scrub_rsp_t cfg_scrub_rsp;
  fault_event_t cfg_prot_event;
  logic cfg_telem_rd;
  telem_addr_t cfg_telem_addr;
  log_rd_req_t cfg_prot_log_rd;

  logic vloop_cfg_coef_rd;
  coef_addr_t vloop_cfg_coef_addr;
  logic vloop_cfg_idle;
  err_sample_t vloop_all_err_s2;
  duty_preload_t vloop_dpwm_duty_s6;
  vloop_status_t vloop_cfg_status;
  /* verilator lint_off UNUSEDSIGNAL */  // clock gate enable, observed by the light-load test
  logic vloop_gate_en;
  /* verilator lint_on UNUSEDSIGNAL */

  trans_ctrl_t trans_all_ctrl;
  duty_preload_t trans_vloop_preload;
  trans_status_t trans_cfg_status;
  logic xs_trans_handover;

  isense_t [NUM_CH-1:0] bal_all_iavg;
  itot_t bal_all_itotal;
  temp_t [NUM_CH-1:0] bal_all_temp;
  trim_t [NUM_CH-1:0] bal_dpwm_trim;
  logic [NUM_CH-1:0] bal_dpwm_oc_fast;
  logic [NUM_CH-1:0] bal_dpwm_neg_limit;
  logic [NUM_CH-1:0] bal_dpwm_izero;
  logic [NUM_CH-1:0] bal_pm_phase_fault;
  fault_event_t [NUM_CH-1:0] bal_prot_event;
  /* verilator lint_off UNUSEDSIGNAL */  // clock gate enable, observed by the light-load test
  logic bal_gate_en;
  /* verilator lint_on UNUSEDSIGNAL */

  logic dpwm_all_period_tick;
  /* verilator lint_off UNUSEDSIGNAL */  // duty registers, the main-path observation point
  duty_t [NUM_CH-1:0] dpwm_all_chan_duty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CH-1:0] dpwm_all_switching;

  // A switching phase at zero current
  logic bal_seq_izero;

  assign bal_seq_izero = |(bal_dpwm_izero & dpwm_all_switching);

  role_e [NUM_CH-1:0] pm_all_role;
  logic [NUM_CH-1:0] pm_all_bias_en;
  role_e [NUM_CH-1:0] pm_dpwm_role_next;
  logic [NUM_CH-1:0] pm_dpwm_bias_next;
  logic [3:0] pm_dpwm_n_active;
  pm_dpwm_t pm_dpwm_ctrl;
  logic pm_vloop_hold;
  duty_preload_t pm_vloop_preload;
  fault_event_t pm_prot_event;
  logic pm_prot_last_phase;
  logic pm_seq_phases_ready;
  pm_status_t pm_cfg_status;

  seq_ctrl_t seq_all_ctrl;
  duty_preload_t seq_vloop_preload;
  ref_ff_t seq_vloop_ff;
  seq_status_t seq_all_status;

  prot_ctrl_t prot_all_ctrl;
  logic [NUM_CH-1:0] prot_pm_phase_fault;
  prot_status_t prot_cfg_status;
  log_rd_rsp_t prot_cfg_log_rsp;
  scrub_rsp_t prot_scrub_rsp;

  logic scrub_cfg_req;
  logic [SCRUB_ADDR_W-1:0] scrub_cfg_addr;
  scrub_status_t scrub_cfg_status;
  fault_event_t scrub_prot_event;
  logic scrub_prot_req;
  logic [LOG_SLOT_W-1:0] scrub_prot_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // clock gate enable, observed by the light-load test
  logic scrub_gate_en;
  /* verilator lint_on UNUSEDSIGNAL */

  reg_word_t telem_cfg_data;
  /* verilator lint_off UNUSEDSIGNAL */  // clock gate enable, observed by the light-load test
  logic telem_gate_en;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [TMR_UNITS-1:0] all_scrub_tmr_err;

  // Cross-strap
  vloop_xs_state_t vloop_xs_state;
  seq_xs_state_t seq_xs_state;
  pm_xs_state_t pm_xs_state;
  trim_t [MAX_CH-1:0] bal_xs_trim;
  logic [3:0] prot_xs_retry;
  logic [CNT_W-1:0] dpwm_xs_count;
  logic [15:0] scrub_xs_crc;
  logic scrub_xs_crc_valid;
  xs_ctrl_t xs_all_ctrl;
  xs_mirror_t xs_all_mirror;
  xs_dpwm_ctrl_t xs_dpwm_ctrl;
  cfg_redund_t cfg_xs_cfg;
  xs_status_t xs_cfg_status;
  fault_event_t xs_prot_event;

  // Configuration and host interface
  tk_cfg #(
    .NUM_CH(NUM_CH),
    .LOG_DEPTH(LOG_DEPTH)
  ) u_cfg (
    .clk(clk),
    .rst_n(rst_sync_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .cfg_vloop_cfg(cfg_vloop_cfg),
    .cfg_trans_cfg(cfg_trans_cfg),
    .cfg_bal_cfg(cfg_bal_cfg),
    .cfg_dpwm_cfg(cfg_dpwm_cfg),
    .cfg_pm_cfg(cfg_pm_cfg),
    .cfg_seq_cfg(cfg_seq_cfg),
    .cfg_prot_cfg(cfg_prot_cfg),
    .cfg_telem_cfg(cfg_telem_cfg),
    .cfg_xs_cfg(cfg_xs_cfg),
    .cfg_all_cmd(cfg_all_cmd),
    .vloop_cfg_coef_rd(vloop_cfg_coef_rd),
    .vloop_cfg_coef_addr(vloop_cfg_coef_addr),
    .cfg_vloop_coef_data(cfg_vloop_coef_data),
    .vloop_cfg_idle(vloop_cfg_idle),
    .scrub_cfg_req(scrub_cfg_req),
    .scrub_cfg_addr(scrub_cfg_addr),
    .cfg_scrub_rsp(cfg_scrub_rsp),
    .cfg_prot_event(cfg_prot_event),
    .cfg_telem_rd(cfg_telem_rd),
    .cfg_telem_addr(cfg_telem_addr),
    .telem_cfg_data(telem_cfg_data),
    .cfg_prot_log_rd(cfg_prot_log_rd),
    .prot_cfg_log_rsp(prot_cfg_log_rsp),
    .vloop_cfg_status(vloop_cfg_status),
    .trans_cfg_status(trans_cfg_status),
    .seq_all_status(seq_all_status),
    .pm_cfg_status(pm_cfg_status),
    .prot_cfg_status(prot_cfg_status),
    .scrub_cfg_status(scrub_cfg_status),
    .bal_all_itotal(bal_all_itotal),
    .bal_all_iavg(bal_all_iavg),
    .bal_all_temp(bal_all_temp),
    .pm_all_role(pm_all_role),
    .own_all_drive(own_all_drive),
    .xs_cfg_status(xs_cfg_status),
    .cfg_scrub_tmr_err(all_scrub_tmr_err[TMR_CFG])
  );

  // Voltage loop, which also sees the pulse-by-pulse cuts of ACTIVE channels
  logic [MAX_CH-1:0] bal_vloop_oc_fast;
  logic [MAX_CH-1:0] pm_vloop_active;

  for (genvar ch = 0; ch < MAX_CH; ch++) begin : g_vloop_cut
    if (ch < NUM_CH) begin : g_used
      assign bal_vloop_oc_fast[ch] = bal_dpwm_oc_fast[ch];
      assign pm_vloop_active[ch] = pm_all_role[ch] == ROLE_ACTIVE;
    end else begin : g_unused
      assign bal_vloop_oc_fast[ch] = 1'b0;
      assign pm_vloop_active[ch] = 1'b0;
    end
  end

  tk_vloop u_vloop (
    .clk(clk),
    .rst_n(rst_sync_n),
    .adc_valid(adc_valid),
    .adc_error(adc_error),
    .cfg_vloop_cfg(cfg_vloop_cfg),
    .vloop_cfg_coef_rd(vloop_cfg_coef_rd),
    .vloop_cfg_coef_addr(vloop_cfg_coef_addr),
    .cfg_vloop_coef_data(cfg_vloop_coef_data),
    .vloop_cfg_idle(vloop_cfg_idle),
    .seq_all_ctrl(seq_all_ctrl),
    .trans_all_ctrl(trans_all_ctrl),
    .pm_vloop_hold(pm_vloop_hold),
    .seq_vloop_preload(seq_vloop_preload),
    .seq_vloop_ff(seq_vloop_ff),
    .trans_vloop_preload(trans_vloop_preload),
    .pm_vloop_preload(pm_vloop_preload),
    .bal_all_itotal(bal_all_itotal),
    .dpwm_all_period_tick(dpwm_all_period_tick),
    .bal_vloop_oc_fast(bal_vloop_oc_fast),
    .pm_vloop_active(pm_vloop_active),
    .xs_all_ctrl(xs_all_ctrl),
    .xs_all_mirror(xs_all_mirror),
    .vloop_xs_state(vloop_xs_state),
    .vloop_all_err_s2(vloop_all_err_s2),
    .vloop_dpwm_duty_s6(vloop_dpwm_duty_s6),
    .vloop_cfg_status(vloop_cfg_status),
    .vloop_gate_en(vloop_gate_en),
    .vloop_scrub_tmr_err(all_scrub_tmr_err[TMR_VLOOP])
  );

  // Transient path
  tk_transient #(
    .NUM_CH(NUM_CH)
  ) u_transient (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cfg_trans_cfg(cfg_trans_cfg),
    .vloop_all_err_s2(vloop_all_err_s2),
    .vloop_dpwm_duty_s6(vloop_dpwm_duty_s6),
    .seq_all_ctrl(seq_all_ctrl),
    .seq_all_status(seq_all_status),
    .pm_dpwm_ctrl(pm_dpwm_ctrl),
    .pm_dpwm_n_active(pm_dpwm_n_active),
    .pm_all_role(pm_all_role),
    .bal_all_itotal(bal_all_itotal),
    .xs_trans_handover(xs_trans_handover),
    .trans_all_ctrl(trans_all_ctrl),
    .trans_vloop_preload(trans_vloop_preload),
    .trans_cfg_status(trans_cfg_status),
    .trans_scrub_tmr_err(all_scrub_tmr_err[TMR_TRANS])
  );

  // Current balance
  tk_balance #(
    .NUM_CH(NUM_CH)
  ) u_balance (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cfg_bal_cfg(cfg_bal_cfg),
    .stage_isense_valid(stage_isense_valid),
    .stage_isense(stage_isense),
    .stage_temp_valid(stage_temp_valid),
    .stage_temp(stage_temp),
    .pm_all_role(pm_all_role),
    .dpwm_all_period_tick(dpwm_all_period_tick),
    .stage_pwm(stage_pwm),
    .stage_pwm_en(stage_pwm_en),
    .dpwm_all_chan_duty(dpwm_all_chan_duty),
    .seq_all_ctrl(seq_all_ctrl),
    .pm_dpwm_ctrl(pm_dpwm_ctrl),
    .trans_all_ctrl(trans_all_ctrl),
    .xs_all_ctrl(xs_all_ctrl),
    .xs_all_mirror(xs_all_mirror),
    .bal_all_iavg(bal_all_iavg),
    .bal_all_itotal(bal_all_itotal),
    .bal_all_temp(bal_all_temp),
    .bal_dpwm_trim(bal_dpwm_trim),
    .bal_xs_trim(bal_xs_trim),
    .bal_dpwm_oc_fast(bal_dpwm_oc_fast),
    .bal_dpwm_neg_limit(bal_dpwm_neg_limit),
    .bal_dpwm_izero(bal_dpwm_izero),
    .bal_pm_phase_fault(bal_pm_phase_fault),
    .bal_prot_event(bal_prot_event),
    .bal_gate_en(bal_gate_en),
    .bal_scrub_tmr_err(all_scrub_tmr_err[TMR_BAL])
  );

  // DPWM and interleaver
  tk_dpwm #(
    .NUM_CH(NUM_CH)
  ) u_dpwm (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cfg_dpwm_cfg(cfg_dpwm_cfg),
    .vloop_dpwm_duty_s6(vloop_dpwm_duty_s6),
    .pm_all_role(pm_all_role),
    .pm_dpwm_role_next(pm_dpwm_role_next),
    .pm_all_bias_en(pm_all_bias_en),
    .pm_dpwm_bias_next(pm_dpwm_bias_next),
    .pm_dpwm_n_active(pm_dpwm_n_active),
    .pm_dpwm_ctrl(pm_dpwm_ctrl),
    .bal_dpwm_trim(bal_dpwm_trim),
    .bal_dpwm_oc_fast(bal_dpwm_oc_fast),
    .bal_dpwm_neg_limit(bal_dpwm_neg_limit),
    .bal_dpwm_izero(bal_dpwm_izero),
    .trans_all_ctrl(trans_all_ctrl),
    .prot_all_ctrl(prot_all_ctrl),
    .seq_all_ctrl(seq_all_ctrl),
    .sync_all_ready(sync_all_ready),
    .sync_dpwm_ready_next(sync_dpwm_ready_next),
    .own_all_drive(own_all_drive),
    .own_all_drive_next(own_all_drive_next),
    .xs_dpwm_ctrl(xs_dpwm_ctrl),
    .stage_pwm(stage_pwm),
    .stage_pwm_en(stage_pwm_en),
    .dpwm_all_period_tick(dpwm_all_period_tick),
    .dpwm_all_chan_duty(dpwm_all_chan_duty),
    .dpwm_all_switching(dpwm_all_switching),
    .dpwm_xs_count(dpwm_xs_count),
    .dpwm_scrub_tmr_err(all_scrub_tmr_err[TMR_DPWM])
  );

  // Phase manager
  tk_phase_mgr #(
    .NUM_CH(NUM_CH)
  ) u_phase_mgr (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cfg_pm_cfg(cfg_pm_cfg),
    .cfg_all_cmd(cfg_all_cmd),
    .seq_all_ctrl(seq_all_ctrl),
    .seq_all_status(seq_all_status),
    .sync_all_ready(sync_all_ready),
    .tb_all_tick_us(tb_all_tick_us),
    .bal_all_itotal(bal_all_itotal),
    .bal_pm_phase_fault(bal_pm_phase_fault),
    .prot_pm_phase_fault(prot_pm_phase_fault),
    .dpwm_all_period_tick(dpwm_all_period_tick),
    .vloop_all_err_s2(vloop_all_err_s2),
    .vloop_dpwm_duty_s6(vloop_dpwm_duty_s6),
    .trans_all_ctrl(trans_all_ctrl),
    .xs_all_ctrl(xs_all_ctrl),
    .xs_all_mirror(xs_all_mirror),
    .pm_all_role(pm_all_role),
    .pm_all_bias_en(pm_all_bias_en),
    .pm_dpwm_role_next(pm_dpwm_role_next),
    .pm_dpwm_bias_next(pm_dpwm_bias_next),
    .pm_dpwm_n_active(pm_dpwm_n_active),
    .pm_dpwm_ctrl(pm_dpwm_ctrl),
    .pm_vloop_hold(pm_vloop_hold),
    .pm_vloop_preload(pm_vloop_preload),
    .pm_prot_event(pm_prot_event),
    .pm_prot_last_phase(pm_prot_last_phase),
    .pm_seq_phases_ready(pm_seq_phases_ready),
    .pm_cfg_status(pm_cfg_status),
    .pm_xs_state(pm_xs_state),
    .pm_scrub_tmr_err(all_scrub_tmr_err[TMR_PM])
  );

  assign stage_bias_en = pm_all_bias_en;

  // Sequencer
  tk_seq u_seq (
    .clk(clk),
    .rst_n(rst_sync_n),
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
    .vloop_seq_x0(vloop_xs_state.x0),
    .cfg_seq_oc_limit(cfg_prot_cfg.oc_total_limit),
    .cfg_seq_avg_shift(cfg_bal_cfg.avg_shift),
    .xs_all_ctrl(xs_all_ctrl),
    .xs_all_mirror(xs_all_mirror),
    .adc_ref_code(adc_ref_code),
    .seq_all_ctrl(seq_all_ctrl),
    .seq_vloop_preload(seq_vloop_preload),
    .seq_vloop_ff(seq_vloop_ff),
    .seq_all_status(seq_all_status),
    .seq_xs_state(seq_xs_state),
    .pgood(pgood),
    .seq_scrub_tmr_err(all_scrub_tmr_err[TMR_SEQ])
  );

  // Protection
  tk_protect #(
    .NUM_CH(NUM_CH),
    .LOG_DEPTH(LOG_DEPTH)
  ) u_protect (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cfg_prot_cfg(cfg_prot_cfg),
    .cfg_all_cmd(cfg_all_cmd),
    .tb_all_tick_us(tb_all_tick_us),
    .tb_all_timestamp(tb_all_timestamp),
    .vloop_all_err_s2(vloop_all_err_s2),
    .seq_all_ctrl(seq_all_ctrl),
    .seq_all_status(seq_all_status),
    .bal_all_itotal(bal_all_itotal),
    .bal_all_temp(bal_all_temp),
    .bal_prot_event(bal_prot_event),
    .pm_prot_event(pm_prot_event),
    .pm_prot_last_phase(pm_prot_last_phase),
    .pm_all_role(pm_all_role),
    .cfg_prot_event(cfg_prot_event),
    .scrub_prot_event(scrub_prot_event),
    .xs_prot_event(xs_prot_event),
    .dpwm_all_switching(dpwm_all_switching),
    .xs_all_ctrl(xs_all_ctrl),
    .xs_all_mirror(xs_all_mirror),
    .cfg_prot_log_rd(cfg_prot_log_rd),
    .prot_cfg_log_rsp(prot_cfg_log_rsp),
    .scrub_prot_req(scrub_prot_req),
    .scrub_prot_addr(scrub_prot_addr),
    .prot_scrub_rsp(prot_scrub_rsp),
    .prot_all_ctrl(prot_all_ctrl),
    .prot_pm_phase_fault(prot_pm_phase_fault),
    .prot_cfg_status(prot_cfg_status),
    .prot_xs_retry(prot_xs_retry),
    .irq(irq),
    .prot_scrub_tmr_err(all_scrub_tmr_err[TMR_PROT])
  );

  // Scrub engine
  tk_scrub #(
    .LOG_DEPTH(LOG_DEPTH)
  ) u_scrub (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cfg_all_cmd(cfg_all_cmd),
    .all_scrub_tmr_err(all_scrub_tmr_err),
    .scrub_cfg_req(scrub_cfg_req),
    .scrub_cfg_addr(scrub_cfg_addr),
    .cfg_scrub_rsp(cfg_scrub_rsp),
    .scrub_prot_req(scrub_prot_req),
    .scrub_prot_addr(scrub_prot_addr),
    .prot_scrub_rsp(prot_scrub_rsp),
    .scrub_cfg_status(scrub_cfg_status),
    .scrub_xs_crc(scrub_xs_crc),
    .scrub_xs_crc_valid(scrub_xs_crc_valid),
    .scrub_prot_event(scrub_prot_event),
    .scrub_gate_en(scrub_gate_en)
  );

  // Cross-strap redundancy; the high side of a channel is on while its PWM
  // level and its drive enable are both high
  tk_redund #(
    .NUM_CH(NUM_CH)
  ) u_redund (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ctrl_id(ctrl_id),
    .xs_rx(xs_rx),
    .xs_tx(xs_tx),
    .drive_claim(drive_claim),
    .drive_oe(drive_oe),
    .sync_all_drive_line(sync_all_drive_line),
    .cfg_xs_cfg(cfg_xs_cfg),
    .cfg_xs_period(cfg_dpwm_cfg.period),
    .cfg_xs_dpwm(cfg_dpwm_cfg),
    .cfg_xs_duty_min(cfg_vloop_cfg.duty_min),
    .cfg_xs_duty_max(cfg_vloop_cfg.duty_max),
    .cfg_all_cmd(cfg_all_cmd),
    .tb_all_tick_us(tb_all_tick_us),
    .seq_all_status(seq_all_status),
    .dpwm_all_period_tick(dpwm_all_period_tick),
    .stage_xs_high(stage_pwm & stage_pwm_en),
    .vloop_cfg_idle(vloop_cfg_idle),
    .vloop_xs_state(vloop_xs_state),
    .seq_xs_state(seq_xs_state),
    .pm_xs_state(pm_xs_state),
    .bal_xs_trim(bal_xs_trim),
    .prot_xs_retry(prot_xs_retry),
    .dpwm_xs_count(dpwm_xs_count),
    .scrub_xs_crc(scrub_xs_crc),
    .scrub_xs_crc_valid(scrub_xs_crc_valid),
    .own_all_drive(own_all_drive),
    .own_all_drive_next(own_all_drive_next),
    .xs_all_ctrl(xs_all_ctrl),
    .xs_all_mirror(xs_all_mirror),
    .xs_dpwm_ctrl(xs_dpwm_ctrl),
    .xs_prot_event(xs_prot_event),
    .xs_cfg_status(xs_cfg_status)
  );

  assign xs_trans_handover = xs_cfg_status.state.role == 3'(tk_xs_pkg::XS_ROLE_HANDING_OVER);

  // Telemetry
  tk_telemetry #(
    .NUM_CH(NUM_CH)
  ) u_telemetry (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cfg_telem_cfg(cfg_telem_cfg),
    .cfg_all_cmd(cfg_all_cmd),
    .vloop_all_err_s2(vloop_all_err_s2),
    .seq_all_status(seq_all_status),
    .bal_all_itotal(bal_all_itotal),
    .bal_all_iavg(bal_all_iavg),
    .bal_all_temp(bal_all_temp),
    .cfg_telem_rd(cfg_telem_rd),
    .cfg_telem_addr(cfg_telem_addr),
    .telem_cfg_data(telem_cfg_data),
    .telem_gate_en(telem_gate_en)
  );

endmodule
