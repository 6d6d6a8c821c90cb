// Transient path: dv/dt step detection, all-on and blank overrides, handback
//
// The detector compares each filtered error sample with the one before it. A
// fast drop of the output turns every allowed channel on, a fast rise blanks
// them, and the compensator holds for the override. On the way out the loop is
// preloaded with the mean duty before the event plus the measured load change.
// An all-on ends at the next sample, and a blank as soon as the error stops
// falling. After an override, and whenever the detector arms (regulation with
// power-good reached, enable set, or pulse skipping, a join, a reference slew
// or a planned handover ended), no override can start until the error has
// stayed inside the level band for the rearm count of samples. The one
// exception is a follow-up all-on when the error goes on rising after an
// all-on. In pulse skipping the levels are taken from skip_band, and only an
// all-on can start, which also ends the skipping.
module tk_transient
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,

    input cfg_transient_t cfg_trans_cfg,
    input err_sample_t vloop_all_err_s2,
    input duty_preload_t vloop_dpwm_duty_s6,
    /* verilator lint_off UNUSEDSIGNAL */  // only the state and ramping arm the detector
    input seq_ctrl_t seq_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only pgood arms the detector
    input seq_status_t seq_all_status,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // skip_mode, skip_band and join_valid are used here
    input pm_dpwm_t pm_dpwm_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [3:0] pm_dpwm_n_active,
    input role_e [NUM_CH-1:0] pm_all_role,
    input itot_t bal_all_itotal,
    input logic xs_trans_handover,

    output trans_ctrl_t trans_all_ctrl,
    output duty_preload_t trans_vloop_preload,
    output trans_status_t trans_cfg_status,
    output logic trans_scrub_tmr_err
);

  typedef enum logic [1:0] {
    TR_IDLE  = 2'd0,
    TR_ALLON = 2'd1,
    TR_BLANK = 2'd2,
    TR_REARM = 2'd3
  } trans_state_e;

  localparam int unsigned TIMER_W = 8;
  localparam int unsigned SPAN = 4;
  localparam int unsigned DEPTH_W = $clog2(SPAN + 1);
  localparam int unsigned SLOPE_W = ADC_W + 1;
  localparam int unsigned LEVEL_W = ADC_W + 2;
  localparam int unsigned PRELOAD_W = DUTY_W + 3;
  localparam int unsigned COUNT_W = 16;

  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [PRELOAD_W-1:0] preload_t;

  // Voted state
  trans_state_e state_q;
  trans_state_e state_next;
  logic [TIMER_W-1:0] timer_q;
  logic [TIMER_W-1:0] timer_next;
  logic [TIMER_W-1:0] rearm_q;
  logic [TIMER_W-1:0] rearm_next;
  adc_err_t [SPAN-1:0] prev_q;
  adc_err_t [SPAN-1:0] prev_next;
  logic [DEPTH_W-1:0] depth_q;
  logic [DEPTH_W-1:0] depth_next;
  logic [3:0] phases_q;
  logic skip_q;
  logic lost_q;
  logic lost_next;
  logic [NUM_CH-1:0] active_q;
  logic [NUM_CH-1:0] active_next;
  logic retired_lost_q;
  logic retired_lost_next;
  adc_err_t start_err_q;
  adc_err_t start_err_next;
  logic follow_q;
  logic follow_next;

  logic [1:0] state_vote;
  logic state_err;
  logic timer_err;
  logic rearm_err;
  logic hist_err;
  logic lost_err;
  logic active_err;
  logic follow_err;

  tk_tmr_reg #(
      .W(2),
      .RESET(TR_REARM)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(state_next),
      .q(state_vote),
      .err(state_err)
  );

  assign state_q = trans_state_e'(state_vote);

  tk_tmr_reg #(
      .W(TIMER_W),
      .RESET('0)
  ) u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(timer_next),
      .q(timer_q),
      .err(timer_err)
  );

  tk_tmr_reg #(
      .W(TIMER_W),
      .RESET('0)
  ) u_rearm (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(rearm_next),
      .q(rearm_q),
      .err(rearm_err)
  );

  tk_tmr_reg #(
      .W(SPAN * ADC_W + DEPTH_W),
      .RESET('0)
  ) u_history (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d({depth_next, prev_next}),
      .q({depth_q, prev_q}),
      .err(hist_err)
  );

  tk_tmr_reg #(
      .W(7),
      .RESET('0)
  ) u_lost (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d({pm_dpwm_n_active, pm_dpwm_ctrl.skip_mode, lost_next, retired_lost_next}),
      .q({phases_q, skip_q, lost_q, retired_lost_q}),
      .err(lost_err)
  );

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      active_next[ch] = pm_all_role[ch] == ROLE_ACTIVE;
    end
  end

  tk_tmr_reg #(
      .W(NUM_CH),
      .RESET('0)
  ) u_active (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(active_next),
      .q(active_q),
      .err(active_err)
  );

  tk_tmr_reg #(
      .W(ADC_W + 1),
      .RESET('0)
  ) u_follow (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d({start_err_next, follow_next}),
      .q({start_err_q, follow_q}),
      .err(follow_err)
  );

  // Arming
  logic active;
  logic armed;
  logic skip_start;
  logic skip_end;

  // A joining spare, a moving reference or a handover ends an override at once, a drop of pgood
  // does not. The standby's tracked loop follows no override, so none may run while we hand over.
  assign active = cfg_trans_cfg.enable && (seq_all_ctrl.state == SEQ_REGULATE) &&
      !seq_all_ctrl.ramping && !pm_dpwm_ctrl.join_valid && !xs_trans_handover;
  assign armed = active && seq_all_status.pgood;

  // Skipping that starts during an override ends it, and skipping that ends without an override
  // rearms through the window, because the loop restarts from the pre-bias duty
  assign skip_start = pm_dpwm_ctrl.skip_mode && !skip_q;
  assign skip_end = !pm_dpwm_ctrl.skip_mode && skip_q;

  // Slope and level tests
  logic sample;
  logic history;
  logic full_span;
  slope_t slope;
  slope_t span;
  slope_t slope_thr;
  slope_t span_thr;
  logic span_drop;
  logic span_rise;
  level_t level_high;
  level_t level_low;
  slope_t err_wide;
  slope_t last_err;
  logic fast_drop;
  logic fast_rise;
  logic in_band;
  logic [TIMER_W-1:0] override_max;
  logic override_end;

  assign sample = vloop_all_err_s2.valid && !vloop_all_err_s2.seed;
  assign err_wide = slope_t'(vloop_all_err_s2.err);
  assign history = depth_q != '0;
  assign full_span = depth_q == DEPTH_W'(SPAN);
  assign slope = err_wide - slope_t'(prev_q[0]);
  assign span = err_wide - slope_t'(prev_q[SPAN-1]);
  assign slope_thr = slope_t'({1'b0, cfg_trans_cfg.slope_thr});
  assign span_thr = slope_t'({1'b0, cfg_trans_cfg.span_thr});

  // Pulse skipping holds the output near skip_band below the reference, so the level band is
  // centred there while skipping
  level_t level_base;

  assign level_base = pm_dpwm_ctrl.skip_mode ? level_t'({1'b0, pm_dpwm_ctrl.skip_band}) : '0;
  assign level_high = level_base + level_t'({1'b0, cfg_trans_cfg.level_thr});
  assign level_low  = level_base - level_t'({1'b0, cfg_trans_cfg.level_thr});

  // The rise over four samples keeps a slow drift, such as a lost phase, from starting an override
  // ADC noise on a standing error mostly reaches the level after a turn, a load step does not
  logic history_rising;
  logic history_falling;

  assign history_rising = (prev_q[3] <= prev_q[2]) && (prev_q[2] <= prev_q[1]) &&
      (prev_q[1] <= prev_q[0]);
  assign history_falling = (prev_q[3] >= prev_q[2]) && (prev_q[2] >= prev_q[1]) &&
      (prev_q[1] >= prev_q[0]);
  // A phase retired in a load step can carry the step while its current rises, so the step
  // shows no span. The span size is waived then, the turn test is kept.
  assign span_drop = (cfg_trans_cfg.span_thr == '0) ||
      (full_span && ((span >= span_thr) || retired_lost_q) && history_rising);
  assign span_rise = (cfg_trans_cfg.span_thr == '0) ||
      (full_span && (span <= -span_thr) && history_falling);

  // Only the sample that crosses the level starts an override, because an error that is already
  // past it without an event is a drift that the loop is answering. In pulse skipping the loop is
  // held and answers nothing, so there any rising sample past the level starts the all-on. A skip
  // pulse fires only while the output is low, so a blank has nothing to do in pulse skipping.
  assign last_err = slope_t'(prev_q[0]);
  assign fast_drop = sample && history && (slope >= slope_thr) &&
      (level_t'(err_wide) >= level_high) &&
      ((level_t'(last_err) < level_high) || pm_dpwm_ctrl.skip_mode) && span_drop;
  assign fast_rise = sample && history && !pm_dpwm_ctrl.skip_mode && (slope <= -slope_thr) &&
      (level_t'(err_wide) <= level_low) && (level_t'(last_err) > level_low) && span_rise;
  assign in_band = (level_t'(err_wide) < level_high) && (level_t'(err_wide) > level_low);

  // An all-on that was not enough. In the rearm window after an all-on, before the error first
  // falls, an error that crosses the level once more above the sample that started it starts
  // another one. A shorted low side sinks more current in every sample until it is retired,
  // which one sample of all-on on the step does not cover, while the step alone stops rising
  // within two samples. With a phase lost the remaining ones climb so slowly that the crossing
  // can show a span of 1, so the span size is waived then and only the turn test is kept.
  level_t follow_level;
  logic follow_span;
  logic follow_drop;

  assign follow_level = level_t'(start_err_q) + level_t'({1'b0, cfg_trans_cfg.level_thr});
  assign follow_span = (cfg_trans_cfg.span_thr == '0) ||
      (full_span && ((span >= span_thr) || retired_lost_q || lost_q) && history_rising);
  assign follow_drop = sample && history && follow_q && (slope >= slope_thr) &&
      (level_t'(err_wide) >= follow_level) && (level_t'(last_err) < follow_level) && follow_span;

  always_comb begin
    override_max = (state_q == TR_BLANK) ? cfg_trans_cfg.blank_max : cfg_trans_cfg.allon_max;
    if (override_max == '0) begin
      override_max = TIMER_W'(1);
    end
  end

  always_comb begin
    override_end = 1'b0;
    if ((state_q == TR_ALLON) || (state_q == TR_BLANK)) begin
      override_end = (32'(timer_q) + 1 >= 32'(override_max));
      // The first sample of an all-on was converted before the phases could answer, so whether
      // it still rises is down to the grid. One sample of all-on adds a full step already.
      if (vloop_all_err_s2.valid && (state_q == TR_ALLON)) begin
        override_end = 1'b1;
      end
      if (sample && (state_q == TR_BLANK) && ((slope >= 0) || (err_wide > 0))) begin
        override_end = 1'b1;
      end
    end
  end

  // State update
  logic handback;
  logic start;

  always_comb begin
    state_next = state_q;
    timer_next = '0;
    rearm_next = rearm_q;
    prev_next = prev_q;
    depth_next = depth_q;
    handback = 1'b0;
    start = 1'b0;
    start_err_next = start_err_q;
    follow_next = follow_q;

    // History, restarted by a seed
    if (vloop_all_err_s2.valid) begin
      prev_next = {prev_q[SPAN-2:0], vloop_all_err_s2.err};
      if (vloop_all_err_s2.seed) begin
        depth_next = DEPTH_W'(1);
      end else if (!full_span) begin
        depth_next = depth_q + DEPTH_W'(1);
      end
    end

    // A disarmed detector waits in REARM, so it arms only once the error has settled in the band
    case (state_q)
      TR_IDLE: begin
        if (!armed || skip_end) begin
          state_next = TR_REARM;
          rearm_next = '0;
        end else if (fast_drop) begin
          state_next = TR_ALLON;
          start = 1'b1;
          start_err_next = vloop_all_err_s2.err;
        end else if (fast_rise) begin
          state_next = TR_BLANK;
          start = 1'b1;
        end
      end
      TR_ALLON, TR_BLANK: begin
        if (!active || skip_start) begin
          state_next = TR_REARM;
          rearm_next = '0;
          follow_next = 1'b0;
        end else if (pm_dpwm_ctrl.skip_mode) begin
          // The outputs wait for skip_mode to drop, and the override's time starts then
          timer_next = '0;
        end else if (override_end) begin
          handback = 1'b1;
          follow_next = state_q == TR_ALLON;
          if (cfg_trans_cfg.rearm_samples == '0) begin
            state_next = TR_IDLE;
          end else begin
            state_next = TR_REARM;
            rearm_next = '0;
          end
        end else begin
          timer_next = timer_q + TIMER_W'(1);
        end
      end
      TR_REARM: begin
        if (!armed || skip_end) begin
          rearm_next = '0;
          follow_next = 1'b0;
        end else if (follow_drop) begin
          state_next = TR_ALLON;
          start = 1'b1;
          start_err_next = vloop_all_err_s2.err;
        end else if (cfg_trans_cfg.rearm_samples == '0) begin
          state_next = TR_IDLE;
        end else if (sample && !in_band) begin
          rearm_next = '0;
        end else if (sample) begin
          if (32'(rearm_q) + 1 >= 32'(cfg_trans_cfg.rearm_samples)) begin
            state_next = TR_IDLE;
          end else begin
            rearm_next = rearm_q + TIMER_W'(1);
          end
        end
      end
      default: begin
        state_next = TR_IDLE;
      end
    endcase

    if (state_next != TR_REARM) begin
      rearm_next = '0;
    end
    // The error has turned, so the loop has the event in hand
    if ((state_next == TR_IDLE) || (state_next == TR_BLANK) ||
        ((state_q == TR_REARM) && sample && (slope < 0))) begin
      follow_next = 1'b0;
    end
  end

  // A phase lost since the detector last armed, until the count rises again
  logic lost_clear;

  assign lost_clear = (pm_dpwm_n_active > phases_q) ||
      ((state_q == TR_REARM) && (state_next == TR_IDLE));

  always_comb begin
    lost_next = lost_q;
    if (pm_dpwm_n_active < phases_q) begin
      lost_next = 1'b1;
    end else if (lost_clear) begin
      lost_next = 1'b0;
    end
  end

  // An ACTIVE channel retired with the output already below the band's centre, cleared as the
  // lost phase is. A shed, or a retirement at a settled load, keeps the whole span test, because
  // an all-on on the creep that follows only overshoots once the spare joins.
  logic retiring;

  always_comb begin
    retiring = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (active_q[ch] && (pm_all_role[ch] == ROLE_RETIRED)) begin
        retiring = 1'b1;
      end
    end
  end

  always_comb begin
    retired_lost_next = retired_lost_q;
    if (retiring && (level_t'(last_err) > level_base)) begin
      retired_lost_next = 1'b1;
    end else if (lost_clear) begin
      retired_lost_next = 1'b0;
    end
  end

  // Operating point before the event
  localparam int unsigned MEAN_N = 8;
  localparam int unsigned HISTORY_N = 2 * MEAN_N;
  localparam int unsigned MEAN_SHIFT = $clog2(MEAN_N);
  localparam int unsigned SUM_W = DUTY_W + MEAN_SHIFT;
  localparam int unsigned ANSWER_RISE = 64;
  localparam int unsigned ANSWER_FALL = 48;

  duty_t duty_history_q[HISTORY_N];
  logic [SUM_W-1:0] recent_sum;
  logic [SUM_W-1:0] earlier_sum;
  logic history_load;
  logic mean_load_q;
  duty_t recent_mean_q;
  duty_t earlier_mean_q;
  itot_t itotal_before_q;
  preload_t event_duty_q;
  preload_t event_earlier_q;
  preload_t recent_mean;
  preload_t earlier_mean;
  preload_t duty_before;

  assign history_load = vloop_dpwm_duty_s6.valid &&
      ((state_q == TR_IDLE) || (state_q == TR_REARM)) && !start;

  always_comb begin
    recent_sum  = '0;
    earlier_sum = '0;
    for (int i = 0; i < MEAN_N; i++) begin
      recent_sum  = recent_sum + SUM_W'(duty_history_q[i]);
      earlier_sum = earlier_sum + SUM_W'(duty_history_q[MEAN_N+i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < HISTORY_N; i++) begin
        duty_history_q[i] <= '0;
      end
      mean_load_q <= 1'b0;
      recent_mean_q <= '0;
      earlier_mean_q <= '0;
      itotal_before_q <= '0;
      event_duty_q <= '0;
      event_earlier_q <= '0;
    end else begin
      if (history_load) begin
        duty_history_q[0] <= vloop_dpwm_duty_s6.duty;
        for (int i = 1; i < HISTORY_N; i++) begin
          duty_history_q[i] <= duty_history_q[i-1];
        end
      end
      mean_load_q <= history_load;
      if (mean_load_q) begin
        recent_mean_q  <= duty_t'(recent_sum >> MEAN_SHIFT);
        earlier_mean_q <= duty_t'(earlier_sum >> MEAN_SHIFT);
      end
      if (start && !follow_q) begin
        itotal_before_q <= bal_all_itotal;
      end
      if (handback && !follow_q) begin
        event_duty_q <= duty_before;
        event_earlier_q <= earlier_mean;
      end
    end
  end

  // The loop's own answer in the recent mean is kept up to a limit from the earlier mean, and
  // not at all after a lost phase, because a spare will take that answer over
  preload_t answer_rise;
  preload_t answer_fall;

  assign recent_mean  = preload_t'({1'b0, recent_mean_q});
  assign earlier_mean = preload_t'({1'b0, earlier_mean_q});
  assign answer_rise  = lost_q ? '0 : preload_t'(ANSWER_RISE);
  assign answer_fall  = lost_q ? '0 : preload_t'(ANSWER_FALL);

  always_comb begin
    if (recent_mean > earlier_mean + answer_rise) begin
      duty_before = earlier_mean + answer_rise;
    end else if (recent_mean < earlier_mean - answer_fall) begin
      duty_before = earlier_mean - answer_fall;
    end else begin
      duty_before = recent_mean;
    end
  end

  // Handback duty
  preload_t load_step;
  preload_t handback_duty;
  duty_t handback_clamped;

  assign load_step = (preload_t'(bal_all_itotal) - preload_t'(itotal_before_q)) >>>
      cfg_trans_cfg.load_shift;
  // A follow-up all-on continues the event, so it hands back from the same operating point. A
  // phase lost since then takes the loop's answer out of it, as for a first handback.
  preload_t follow_before;

  assign follow_before = lost_q ? event_earlier_q : event_duty_q;
  assign handback_duty = (follow_q ? follow_before : duty_before) + load_step;

  always_comb begin
    if (handback_duty < 0) begin
      handback_clamped = '0;
    end else if (handback_duty > preload_t'({1'b0, {DUTY_W{1'b1}}})) begin
      handback_clamped = '1;
    end else begin
      handback_clamped = duty_t'(handback_duty);
    end
  end

  // An all-on that starts in pulse skipping waits until skip_mode has dropped, so the DPWM
  // never sees it during diode emulation
  logic allon_out;
  logic blank_out;

  assign allon_out = (state_next == TR_ALLON) && !pm_dpwm_ctrl.skip_mode;
  assign blank_out = (state_next == TR_BLANK) && !pm_dpwm_ctrl.skip_mode;

  // Registered outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trans_all_ctrl <= '0;
      trans_vloop_preload <= '0;
      trans_cfg_status <= '0;
      trans_scrub_tmr_err <= 1'b0;
    end else begin
      trans_all_ctrl.allon <= allon_out;
      trans_all_ctrl.blank <= blank_out;
      trans_all_ctrl.hold <= allon_out || blank_out;
      trans_all_ctrl.event_pulse <= start;
      trans_vloop_preload.valid <= handback;
      trans_vloop_preload.duty <= handback_clamped;
      trans_cfg_status.allon_active <= allon_out;
      trans_cfg_status.blank_active <= blank_out;
      if (trans_all_ctrl.event_pulse && (trans_cfg_status.event_count != '1)) begin
        trans_cfg_status.event_count <= trans_cfg_status.event_count + COUNT_W'(1);
      end
      trans_scrub_tmr_err <= state_err || timer_err || rearm_err || hist_err || lost_err ||
          active_err || follow_err;
    end
  end

endmodule
