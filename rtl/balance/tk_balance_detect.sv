// Stuck-sensor, open-phase and shorted-phase detectors of the current balance
//
// Every sample is registered with the pin history of its channel and judged
// one cycle later. A short counts samples in which the current rises while
// the channel is off or keeps falling below the negative limit, holds the
// count through samples taken around a pulse, and fires at once. Stuck and
// open phases are judged per period from flags collected over it, and a
// decided fault waits for the end of the running pulse before it fires, so a
// healthy pulse is never cut short. A period in which every ACTIVE phase
// reaches full scale or its limit, or in which the rail is stopped or ramping
// up, is left to protection, and the pinned and minimum-duty verdicts skip
// it, except that a pinned count already running goes on through a rail
// overcurrent.
module tk_balance_detect
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // the trim and average fields are read by the balance loop
    input cfg_balance_t cfg_bal_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_CH-1:0] stage_isense_valid,
    input isense_t [NUM_CH-1:0] stage_isense,
    input logic [NUM_CH-1:0] stage_pwm,
    input logic [NUM_CH-1:0] stage_pwm_en,
    input duty_t [NUM_CH-1:0] dpwm_all_chan_duty,
    input role_e [NUM_CH-1:0] pm_all_role,
    input logic dpwm_all_period_tick,
    /* verilator lint_off UNUSEDSIGNAL */  // run, diode_emul, skip_mode, allon and blank are read here
    input seq_ctrl_t seq_all_ctrl,
    input pm_dpwm_t pm_dpwm_ctrl,
    input trans_ctrl_t trans_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic detect_restart,

    output logic [NUM_CH-1:0] detect_fire,
    output logic [NUM_CH-1:0] detect_sample_fire,
    output fault_code_e [NUM_CH-1:0] detect_code,
    output logic [NUM_CH-1:0][15:0] detect_value,
    output logic detect_tmr_err
);

  // Sample step, exact for any two 10-bit samples
  localparam int unsigned STEP_W = ISENSE_W + 1;
  localparam int unsigned SHORT_COUNT_W = 4;
  localparam int unsigned PERIOD_COUNT_W = 8;
  localparam int unsigned QUIET_W = 5;
  localparam int unsigned OFF_WINDOW = 24;
  // Open margin, 32 samples of -512 less an open_current of 255, and the
  // sum of every channel's margin
  localparam int unsigned MARGIN_STEP_W = ISENSE_W + 1;
  localparam int unsigned MARGIN_W = MARGIN_STEP_W + 5;
  localparam int unsigned TOTAL_MARGIN_W = MARGIN_W + $clog2(NUM_CH);

  localparam logic [1:0] CAUSE_RISE = 2'd0;
  localparam logic [1:0] CAUSE_NEGATIVE = 2'd1;
  localparam logic [1:0] CAUSE_MIN_DUTY = 2'd2;
  localparam logic [1:0] CAUSE_FROZEN = 2'd0;
  localparam logic [1:0] CAUSE_PINNED = 2'd1;

  localparam isense_t FULL_SCALE_HIGH = isense_t'(2 ** (ISENSE_W - 1) - 1);
  localparam isense_t FULL_SCALE_LOW = isense_t'(-(2 ** (ISENSE_W - 1)));

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [MARGIN_STEP_W-1:0] margin_step_t;
  typedef logic signed [MARGIN_W-1:0] margin_t;
  typedef logic signed [TOTAL_MARGIN_W-1:0] total_margin_t;

  // Flags collected over one period
  typedef struct packed {
    logic seen;
    logic moved;
    logic away;
    logic all_near;
    logic all_pinned;
    logic all_over;
    logic high_seen;
    logic regular;
    logic overridden;
    logic override_seen;
    logic powered;
    logic duty_ok;
    logic active_all;
    logic extreme_seen;
    logic steady_all;
    margin_t margin;
  } period_flags_t;

  localparam period_flags_t FLAGS_START = '{
      seen: 1'b0,
      moved: 1'b0,
      away: 1'b0,
      all_near: 1'b1,
      all_pinned: 1'b1,
      all_over: 1'b1,
      high_seen: 1'b0,
      regular: 1'b1,
      overridden: 1'b1,
      override_seen: 1'b0,
      powered: 1'b1,
      duty_ok: 1'b1,
      active_all: 1'b1,
      extreme_seen: 1'b0,
      steady_all: 1'b1,
      margin: '0
  };

  // Voted state of one channel
  typedef struct packed {
    logic [QUIET_W-1:0] quiet;
    logic sample_off;
    logic [SHORT_COUNT_W-1:0] short_count;
    logic [PERIOD_COUNT_W-1:0] stuck_count;
    logic [PERIOD_COUNT_W-1:0] open_count;
    logic pending;
    logic pending_open;
    logic pending_pinned;
    logic high_since_pending;
    logic extreme_before;
    logic pinned_run;
    period_flags_t flags;
  } chan_state_t;

  localparam chan_state_t STATE_RESET = '{
      quiet: '0,
      sample_off: 1'b0,
      short_count: '0,
      stuck_count: '0,
      open_count: '0,
      pending: 1'b0,
      pending_open: 1'b0,
      pending_pinned: 1'b0,
      high_since_pending: 1'b0,
      extreme_before: 1'b0,
      pinned_run: 1'b0,
      flags: FLAGS_START
  };

  function automatic logic is_powered(input role_e role);
    return (role == ROLE_WAKING) || (role == ROLE_JOINING) || (role == ROLE_ACTIVE) ||
        (role == ROLE_SHED);
  endfunction

  function automatic logic [15:0] event_value(input logic [1:0] cause, input isense_t sample);
    return {2'b00, cause, 12'($signed(sample))};
  endfunction

  // Local copy of the fields, with the last count before a fire
  logic short_en_q;
  logic open_en_q;
  logic stuck_en_q;
  step_t short_rise_q;
  logic [SHORT_COUNT_W-1:0] short_last_q;
  step_t stuck_band_q;
  logic [PERIOD_COUNT_W-1:0] stuck_last_q;
  logic [ISENSE_W-1:0] open_band_q;
  isense_t open_current_q;
  duty_t open_duty_q;
  logic [PERIOD_COUNT_W-1:0] open_last_q;
  isense_t oc_limit_q;
  isense_t neg_threshold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_en_q <= 1'b0;
      open_en_q <= 1'b0;
      stuck_en_q <= 1'b0;
      short_rise_q <= '0;
      short_last_q <= '0;
      stuck_band_q <= '0;
      stuck_last_q <= '0;
      open_band_q <= '0;
      open_current_q <= '0;
      open_duty_q <= '0;
      open_last_q <= '0;
      oc_limit_q <= '0;
      neg_threshold_q <= '0;
    end else begin
      short_en_q <= cfg_bal_cfg.short_en;
      open_en_q <= cfg_bal_cfg.open_en;
      stuck_en_q <= cfg_bal_cfg.stuck_en;
      short_rise_q <= step_t'(cfg_bal_cfg.short_rise);
      short_last_q <= (cfg_bal_cfg.short_count == '0) ? '0 : cfg_bal_cfg.short_count - 1'b1;
      stuck_band_q <= step_t'(cfg_bal_cfg.stuck_band);
      stuck_last_q <= (cfg_bal_cfg.stuck_periods == '0) ? '0 : cfg_bal_cfg.stuck_periods - 1'b1;
      open_band_q <= ISENSE_W'(cfg_bal_cfg.open_band);
      open_current_q <= isense_t'(cfg_bal_cfg.open_current);
      open_duty_q <= cfg_bal_cfg.open_duty;
      open_last_q <= (cfg_bal_cfg.open_periods == '0) ? '0 : cfg_bal_cfg.open_periods - 1'b1;
      // Limits of 512 and more never trip, as for the level flags
      oc_limit_q <= cfg_bal_cfg.oc_phase_limit[ISENSE_W-1] ? FULL_SCALE_HIGH :
          isense_t'(cfg_bal_cfg.oc_phase_limit);
      neg_threshold_q <= cfg_bal_cfg.neg_limit[ISENSE_W-1] ? FULL_SCALE_LOW :
          -isense_t'(cfg_bal_cfg.neg_limit);
    end
  end

  // Rail mode and per-channel inputs, registered with the samples. The tick,
  // the sample strobes, the mode and the roles sit in the voted strobe
  // register below.
  logic tick_q;
  logic steady_q;
  logic mode_ok_q;
  logic base_ok_q;
  logic overriding_q;
  logic [NUM_CH-1:0] sample_q;
  isense_t [NUM_CH-1:0] sample_value_q;
  isense_t [NUM_CH-1:0] previous_value_q;
  logic [NUM_CH-1:0] high_q;
  logic [NUM_CH-1:0] active_q;
  logic [NUM_CH-1:0] powered_q;
  logic [NUM_CH-1:0] duty_ok_q;
  margin_step_t [NUM_CH-1:0] margin_step_q;
  logic [NUM_CH-1:0] high;

  assign high = stage_pwm & stage_pwm_en;

  logic [NUM_CH-1:0] active;
  logic [NUM_CH-1:0] powered_now;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      active[ch]  = pm_all_role[ch] == ROLE_ACTIVE;
      powered_now[ch] = is_powered(pm_all_role[ch]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_value_q <= '0;
      previous_value_q <= '0;
      high_q <= '0;
      duty_ok_q <= '0;
      margin_step_q <= '0;
    end else begin
      high_q <= high;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (stage_isense_valid[ch]) begin
          sample_value_q[ch]   <= stage_isense[ch];
          previous_value_q[ch] <= sample_value_q[ch];
          margin_step_q[ch] <= margin_step_t'(stage_isense[ch]) - margin_step_t'(open_current_q);
        end
        duty_ok_q[ch] <= dpwm_all_chan_duty[ch] >= open_duty_q;
      end
    end
  end

  // Voted state, read ahead of the per-sample conditions
  chan_state_t [NUM_CH-1:0] state_q;

  // Other channels loaded, from the margins held in the tick cycle. The sum
  // over the period has no ripple in it, unlike an average read at the tick,
  // and the sum over the phases does not care how they share. The margins
  // are taken from the register so the adder tree starts at a flop, which
  // leaves out the samples of the last two cycles.
  total_margin_t [NUM_CH-1:0] counted_margin;
  total_margin_t margin_total;
  logic [NUM_CH-1:0] counted_seen;
  logic [NUM_CH-1:0] others_loaded_q;
  logic [NUM_CH-1:0] others_loaded;

  always_comb begin
    margin_total = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      counted_margin[ch] = active[ch] ? total_margin_t'(state_q[ch].flags.margin) : '0;
      counted_seen[ch] = active[ch] && state_q[ch].flags.seen;
      margin_total = margin_total + counted_margin[ch];
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic [NUM_CH-1:0] others;
      others = ~(NUM_CH'(1) << ch);
      others_loaded[ch] = (margin_total - counted_margin[ch] >= 0) &&
          ((counted_seen & others) != '0);
    end
  end

  // Voted strobes. A false tick would judge a partial period, a repeated
  // sample strobe would count a sample twice, a false loaded flag would count
  // an open period, and a dropped role or mode bit can take a lone phase out
  // of the rail overcurrent.
  typedef struct packed {
    logic tick;
    logic steady;
    logic mode_ok;
    logic base_ok;
    logic overriding;
    logic [NUM_CH-1:0] sample;
    logic [NUM_CH-1:0] active;
    logic [NUM_CH-1:0] powered;
    logic [NUM_CH-1:0] others_loaded;
  } strobe_t;

  strobe_t strobe_d;
  strobe_t strobe_q;
  logic strobe_err;

  assign strobe_d = '{
          tick: dpwm_all_period_tick,
          steady: seq_all_ctrl.run && !seq_all_ctrl.diode_emul,
          mode_ok: seq_all_ctrl.run && !seq_all_ctrl.diode_emul && !pm_dpwm_ctrl.skip_mode &&
              !trans_all_ctrl.allon && !trans_all_ctrl.blank,
          base_ok: seq_all_ctrl.run && !seq_all_ctrl.diode_emul && !pm_dpwm_ctrl.skip_mode,
          overriding: trans_all_ctrl.allon || trans_all_ctrl.blank,
          sample: stage_isense_valid,
          active: active,
          powered: powered_now,
          others_loaded: others_loaded
      };

  tk_tmr_reg #(
      .W($bits(strobe_t)),
      .RESET('0)
  ) u_strobe (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(strobe_d),
      .q(strobe_q),
      .err(strobe_err)
  );

  assign tick_q = strobe_q.tick;
  assign steady_q = strobe_q.steady;
  assign mode_ok_q = strobe_q.mode_ok;
  assign base_ok_q = strobe_q.base_ok;
  assign overriding_q = strobe_q.overriding;
  assign sample_q = strobe_q.sample;
  assign active_q = strobe_q.active;
  assign powered_q = strobe_q.powered;
  assign others_loaded_q = strobe_q.others_loaded;

  // Per-sample conditions, one cycle after the sample
  chan_state_t [NUM_CH-1:0] state_next;
  period_flags_t [NUM_CH-1:0] flags_next;
  logic [NUM_CH-1:0] short_sample;
  logic [NUM_CH-1:0] negative_sample;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      step_t step;
      step_t magnitude;
      isense_t value;
      isense_t previous;
      logic near;
      logic pinned;
      logic over;
      logic extreme;
      period_flags_t flags;

      value = sample_value_q[ch];
      previous = previous_value_q[ch];
      step = step_t'(value) - step_t'(previous);
      magnitude = (value < 0) ? -step_t'(value) : step_t'(value);

      // A sensor clipped at full scale cannot show the rest of a rise, so an
      // off sample of 511 counts while a count is running. It never starts
      // one, which leaves a sensor that jumps to 511 to the pinned condition.
      short_sample[ch] = state_q[ch].sample_off &&
          ((value == FULL_SCALE_HIGH) ? (state_q[ch].short_count != '0) :
              ((step_t'(value) >= short_rise_q) && (step >= short_rise_q)));
      negative_sample[ch] = (value < neg_threshold_q) && (previous < neg_threshold_q) &&
          (value < previous) && (value != FULL_SCALE_LOW);

      near = magnitude <= step_t'({1'b0, open_band_q});
      pinned = (value == FULL_SCALE_HIGH) || (value == FULL_SCALE_LOW) ||
          (value < neg_threshold_q);
      over = (value > oc_limit_q) && (value != FULL_SCALE_HIGH);
      extreme = pinned || (value > oc_limit_q);

      // The flags of cycle c are added in cycle c + 1, so the flags of the
      // tick cycle are still added when the verdict is taken.
      flags = state_q[ch].flags;
      if (sample_q[ch]) begin
        flags.seen = 1'b1;
        flags.moved = flags.moved || (step > stuck_band_q) || (-step > stuck_band_q);
        flags.away = flags.away || !near;
        flags.all_near = flags.all_near && near;
        flags.all_pinned = flags.all_pinned && pinned;
        flags.all_over = flags.all_over && over;
        flags.extreme_seen = flags.extreme_seen || extreme;
        flags.margin = flags.margin + margin_t'(margin_step_q[ch]);
      end
      flags.high_seen = flags.high_seen || high_q[ch];
      flags.regular = flags.regular && active_q[ch] && mode_ok_q;
      flags.overridden = flags.overridden && active_q[ch] && base_ok_q;
      flags.override_seen = flags.override_seen || overriding_q;
      flags.powered = flags.powered && powered_q[ch];
      flags.duty_ok = flags.duty_ok && duty_ok_q[ch];
      flags.active_all = flags.active_all && active_q[ch];
      flags.steady_all = flags.steady_all && steady_q;
      flags_next[ch] = flags;
    end
  end

  // Period verdicts in the cycle after the tick
  logic [NUM_CH-1:0] others_moved;
  logic [NUM_CH-1:0] frozen_period;
  logic [NUM_CH-1:0] held_period;
  logic [NUM_CH-1:0] pinned_period;
  logic [NUM_CH-1:0] open_period;
  logic [NUM_CH-1:0] min_duty_period;
  logic [NUM_CH-1:0] rail_member;
  logic [NUM_CH-1:0] rail_calm;
  logic [NUM_CH-1:0] unsteady_period;
  logic rail_period;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // the margin is read by the loaded flags
      period_flags_t flags;
      /* verilator lint_on UNUSEDSIGNAL */
      others_moved[ch] = 1'b0;
      for (int other = 0; other < NUM_CH; other++) begin
        if (other != ch) begin
          others_moved[ch] = others_moved[ch] ||
              (flags_next[other].regular && flags_next[other].moved);
        end
      end
      flags = flags_next[ch];
      frozen_period[ch] = flags.regular && flags.high_seen && flags.seen && !flags.moved &&
          flags.away && others_moved[ch];
      held_period[ch] = flags.overridden && flags.override_seen;
      pinned_period[ch] = flags.powered && flags.seen && flags.all_pinned;
      open_period[ch] = flags.regular && flags.high_seen && flags.duty_ok && flags.seen &&
          flags.all_near && others_loaded_q[ch];
      min_duty_period[ch] = flags.powered && flags.seen && flags.all_over && !flags.high_seen;
      rail_member[ch] = flags.active_all;
      rail_calm[ch] = flags.active_all && !flags.extreme_seen && !state_q[ch].extreme_before;
      unsteady_period[ch] = !flags.steady_all;
    end
  end

  // Rail overcurrent. A phase just under the limit can wait a whole period
  // for its next pulse, so an extreme sample in the period before counts too.
  assign rail_period = (rail_member != '0) && (rail_calm == '0);

  // Counts, pending faults and the fire of each channel
  logic [NUM_CH-1:0] chan_err;
  isense_t [NUM_CH-1:0] pending_value_q;
  isense_t [NUM_CH-1:0] pending_value_d;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    chan_state_t next;
    logic fire;
    logic sample_fire;
    fault_code_e code;
    logic [15:0] value;
    logic store_value;

    always_comb begin
      logic powered;
      logic protection_period;
      logic pinned_counts;
      logic stuck_now;
      logic open_now;
      logic release_now;

      next = state_q[ch];
      fire = 1'b0;
      sample_fire = 1'b0;
      code = FLT_NONE;
      value = '0;
      store_value = 1'b0;
      powered = is_powered(pm_all_role[ch]);

      // Cycles since the channel was last high, the sample's own included.
      // A standby sees pulses that its twin drives while its own pins stay
      // low, so none of its samples is off and the count starts again after
      // the takeover.
      if (high[ch] || detect_restart) begin
        next.quiet = '0;
      end else if (state_q[ch].quiet != '1) begin
        next.quiet = state_q[ch].quiet + 1'b1;
      end
      if (stage_isense_valid[ch]) begin
        next.sample_off = !high[ch] && !detect_restart &&
            (32'(state_q[ch].quiet) + 1 >= OFF_WINDOW);
      end

      // Shorts, sample by sample. A sample taken while the pins may still
      // show in the current says nothing either way and leaves the count, so
      // a pulse that starts on top of a short does not throw away the rise
      // seen before it.
      if (sample_q[ch]) begin
        if (!short_en_q || !powered_q[ch]) begin
          next.short_count = '0;
        end else if (!(short_sample[ch] || negative_sample[ch])) begin
          if (state_q[ch].sample_off) next.short_count = '0;
        end else if (state_q[ch].short_count >= short_last_q) begin
          next.short_count = '0;
          fire = 1'b1;
          sample_fire = 1'b1;
          code = FLT_SHORT;
          value = event_value(short_sample[ch] ? CAUSE_RISE : CAUSE_NEGATIVE,
                              sample_value_q[ch]);
        end else begin
          next.short_count = state_q[ch].short_count + 1'b1;
        end
      end

      // Period verdicts. A phase cut by its own pinned sensor can push the
      // others over the limit, so a rail overcurrent does not stop a pinned
      // count that is already running.
      protection_period = rail_period || unsteady_period[ch];
      pinned_counts = pinned_period[ch] && !unsteady_period[ch] &&
          (!rail_period || state_q[ch].pinned_run);
      stuck_now = 1'b0;
      open_now  = 1'b0;
      if (tick_q) begin
        next.flags = FLAGS_START;
        next.extreme_before = flags_next[ch].extreme_seen;
        next.pinned_run = 1'b0;
        if (!fire && short_en_q && min_duty_period[ch] && !protection_period) begin
          fire  = 1'b1;
          code  = FLT_SHORT;
          value = event_value(CAUSE_MIN_DUTY, sample_value_q[ch]);
        end
        // An overridden period holds both counts, so an all-on or a blank
        // delays a retirement and never restarts it
        if (state_q[ch].pending || !stuck_en_q) begin
          next.stuck_count = '0;
        end else if (!(frozen_period[ch] || pinned_counts)) begin
          if (held_period[ch]) begin
            next.pinned_run = state_q[ch].pinned_run;
          end else begin
            next.stuck_count = '0;
          end
        end else if (state_q[ch].stuck_count >= stuck_last_q) begin
          next.stuck_count = '0;
          stuck_now = 1'b1;
        end else begin
          next.stuck_count = state_q[ch].stuck_count + 1'b1;
          next.pinned_run = pinned_counts;
        end
        if (state_q[ch].pending || !open_en_q || (!open_period[ch] && !held_period[ch])) begin
          next.open_count = '0;
        end else if (!open_period[ch]) begin
          next.open_count = state_q[ch].open_count;
        end else if (state_q[ch].open_count >= open_last_q) begin
          next.open_count = '0;
          open_now = 1'b1;
        end else begin
          next.open_count = state_q[ch].open_count + 1'b1;
        end
      end else begin
        next.flags = flags_next[ch];
      end

      // Release at the end of the running pulse, or at a tick after a
      // whole wait without one
      release_now = state_q[ch].pending && powered && !high[ch] &&
          (high_q[ch] || (dpwm_all_period_tick && !state_q[ch].high_since_pending));
      if (state_q[ch].pending) begin
        next.high_since_pending = state_q[ch].high_since_pending || high[ch];
      end
      if (release_now) begin
        next.pending = 1'b0;
        if (!fire) begin
          fire  = 1'b1;
          code  = state_q[ch].pending_open ? FLT_OPEN : FLT_STUCK;
          value = event_value(state_q[ch].pending_pinned ? CAUSE_PINNED : CAUSE_FROZEN,
                              pending_value_q[ch]);
        end
      end
      if (stuck_now || open_now) begin
        next.pending = 1'b1;
        next.pending_open = !stuck_now;
        next.pending_pinned = stuck_now && !frozen_period[ch];
        next.high_since_pending = 1'b0;
        store_value = 1'b1;
      end

      // Nothing is kept for a channel without bias
      if (!powered_q[ch]) begin
        next.short_count = '0;
        next.stuck_count = '0;
        next.open_count = '0;
        next.pending = 1'b0;
        next.extreme_before = 1'b0;
        next.pinned_run = 1'b0;
      end
      if (detect_restart) begin
        next.short_count = '0;
      end
      if (!powered) begin
        fire = 1'b0;
        sample_fire = 1'b0;
      end
    end

    assign state_next[ch] = next;
    assign detect_fire[ch] = fire;
    assign detect_sample_fire[ch] = sample_fire;
    assign detect_code[ch] = code;
    assign detect_value[ch] = value;

    tk_tmr_reg #(
        .W($bits(chan_state_t)),
        .RESET(STATE_RESET)
    ) u_count (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(state_next[ch]),
        .q(state_q[ch]),
        .err(chan_err[ch])
    );

    assign pending_value_d[ch] = store_value ? sample_value_q[ch] : pending_value_q[ch];
  end

  // The waiting event's value is voted like its pending flag
  logic value_err;

  tk_tmr_reg #(
      .W(NUM_CH * ISENSE_W),
      .RESET('0)
  ) u_pending_value (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(pending_value_d),
      .q(pending_value_q),
      .err(value_err)
  );

  assign detect_tmr_err = (|chan_err) || value_err || strobe_err;

endmodule
