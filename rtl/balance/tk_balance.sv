// Current balance front end: sample capture, averages, trims and current limit events
//
// Every stage sample is captured on the free-running clock, where the level
// flags for the DPWM and the overcurrent persistence live. The exponential
// averages of switching channels and the trim integrators run a cycle later on
// a gated clock that is only enabled for a sample, a period tick or a clear.
// Each period the trim of every ACTIVE channel integrates N times its sample
// sum over that period minus the sum over the ACTIVE channels, so no divide is
// needed to find the share.
module tk_balance
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,

    input cfg_balance_t cfg_bal_cfg,
    input logic [NUM_CH-1:0] stage_isense_valid,
    input isense_t [NUM_CH-1:0] stage_isense,
    input logic [NUM_CH-1:0] stage_temp_valid,
    input temp_t [NUM_CH-1:0] stage_temp,
    input role_e [NUM_CH-1:0] pm_all_role,
    input logic dpwm_all_period_tick,
    input logic [NUM_CH-1:0] stage_pwm,
    input logic [NUM_CH-1:0] stage_pwm_en,
    input duty_t [NUM_CH-1:0] dpwm_all_chan_duty,
    input seq_ctrl_t seq_all_ctrl,
    input pm_dpwm_t pm_dpwm_ctrl,
    input trans_ctrl_t trans_all_ctrl,
    /* verilator lint_off UNUSEDSIGNAL */  // balance loads only the trims
    input xs_ctrl_t xs_all_ctrl,
    input xs_mirror_t xs_all_mirror,
    /* verilator lint_on UNUSEDSIGNAL */

    output isense_t [NUM_CH-1:0] bal_all_iavg,
    output itot_t bal_all_itotal,
    output temp_t [NUM_CH-1:0] bal_all_temp,
    output trim_t [NUM_CH-1:0] bal_dpwm_trim,
    output trim_t [MAX_CH-1:0] bal_xs_trim,
    output logic [NUM_CH-1:0] bal_dpwm_oc_fast,
    output logic [NUM_CH-1:0] bal_dpwm_neg_limit,
    output logic [NUM_CH-1:0] bal_dpwm_izero,
    output logic [NUM_CH-1:0] bal_pm_phase_fault,
    output fault_event_t [NUM_CH-1:0] bal_prot_event,
    output logic bal_gate_en,
    output logic bal_scrub_tmr_err
);

  // Widths from the balance sweep
  localparam int unsigned AVG_FRAC = 10;
  localparam int unsigned AVG_W = ISENSE_W + AVG_FRAC;
  localparam int unsigned TRIM_FRAC = 8;
  localparam int unsigned TRIM_ACC_W = 8 + TRIM_FRAC + 1;
  localparam int unsigned SHARE_FRAC = 4;
  localparam int unsigned SHARE_W = ISENSE_W + SHARE_FRAC + 1;
  localparam int unsigned SUM_W = SHARE_W + CH_IDX_W + 1;
  localparam int unsigned ERR_W = SUM_W + 2 + TRIM_FRAC - SHARE_FRAC;
  localparam int unsigned STEP_W = ERR_W;
  localparam int unsigned PERSIST_W = 8;
  localparam int unsigned NUM_W = 4;

  typedef logic signed [AVG_W-1:0] avg_t;
  typedef logic signed [SHARE_W-1:0] share_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [AVG_W:0] diff_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [TRIM_ACC_W-1:0] trim_acc_t;

  function automatic logic is_powered(input role_e role);
    return (role == ROLE_WAKING) || (role == ROLE_JOINING) || (role == ROLE_ACTIVE) ||
        (role == ROLE_SHED);
  endfunction

  // Arithmetic right shift with rounding half up. Adding the last bit shifted
  // out gives the same result as adding half before the shift, without a
  // full-width add ahead of the shifter.
  function automatic logic round_bit(input err_t value, input logic [4:0] shift);
    err_t mask;
    mask = err_t'(1) << (shift - 5'd1);
    return (shift != '0) && ((value & mask) != '0);
  endfunction

  function automatic err_t round_shift(input err_t value, input logic [4:0] shift);
    return (value >>> shift) + err_t'(round_bit(value, shift));
  endfunction

  // Sample capture
  logic [NUM_CH-1:0] switching;
  logic [NUM_CH-1:0] avg_clear;
  // One copy of the averaging shift per channel, because a single register
  // driving every channel's shifter needed a buffer chain longer than the
  // adder behind it. Keep stops synthesis from merging the copies.
  (* keep *) logic [NUM_CH-1:0][3:0] avg_shift_q;
  (* keep *) diff_t [NUM_CH-1:0] avg_round_mask_q;
  trim_acc_t [NUM_CH-1:0] trim_acc_q;
  logic [NUM_CH-1:0] trim_clear;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      switching[ch] = (pm_all_role[ch] == ROLE_ACTIVE) || (pm_all_role[ch] == ROLE_JOINING);
    end
  end

  diff_t [NUM_CH-1:0] diff_q;
  avg_t [NUM_CH-1:0] avg_q;
  logic [NUM_CH-1:0] sample_pend_q;
  logic [NUM_CH-1:0] active_mask_q;
  logic tick_d1_q;
  logic tick_d2_q;
  logic tick_d3_q;
  logic tick_d4_q;
  logic gate_en_q;
  logic xs_load_q;

  logic signed [ISENSE_W:0] neg_threshold;
  assign neg_threshold = -$signed({1'b0, cfg_bal_cfg.neg_limit});

  // Full-scale samples
  //
  // A sample at full scale no longer tells the current, so it cuts the
  // channel like the negative limit and leaves the average where it was. A
  // pinned sensor then neither sinks current through the low side nor drags
  // the total over its limit.
  localparam isense_t FULL_SCALE_HIGH = isense_t'(2 ** (ISENSE_W - 1) - 1);
  localparam isense_t FULL_SCALE_LOW = isense_t'(-(2 ** (ISENSE_W - 1)));

  logic [NUM_CH-1:0] full_scale;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      full_scale[ch] = (stage_isense[ch] == FULL_SCALE_HIGH) ||
          (stage_isense[ch] == FULL_SCALE_LOW);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q <= '0;
      sample_pend_q <= '0;
      active_mask_q <= '0;
      bal_dpwm_oc_fast <= '0;
      bal_dpwm_neg_limit <= '0;
      bal_dpwm_izero <= '0;
      bal_all_temp <= '0;
    end else begin
      sample_pend_q <= (stage_isense_valid & switching & ~full_scale) |
          (sample_pend_q & {NUM_CH{tick_d1_q}});
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (dpwm_all_period_tick) begin
          active_mask_q[ch] <= pm_all_role[ch] == ROLE_ACTIVE;
        end
        if (stage_isense_valid[ch]) begin
          diff_q[ch] <= (diff_t'(stage_isense[ch]) <<< AVG_FRAC) - diff_t'(avg_q[ch]);
          bal_dpwm_oc_fast[ch] <= 11'($signed(
              stage_isense[ch]
          )) > $signed(
              {1'b0, cfg_bal_cfg.oc_phase_limit}
          );
          bal_dpwm_neg_limit[ch] <= (11'($signed(stage_isense[ch])) < neg_threshold) ||
              full_scale[ch];
          bal_dpwm_izero[ch] <= $signed(stage_isense[ch]) <= 0;
        end
        if (stage_temp_valid[ch]) begin
          bal_all_temp[ch] <= stage_temp[ch];
        end
      end
    end
  end

  // Gate enable, one cycle ahead of the gated update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_d1_q <= 1'b0;
      tick_d2_q <= 1'b0;
      tick_d3_q <= 1'b0;
      tick_d4_q <= 1'b0;
      gate_en_q <= 1'b0;
      xs_load_q <= 1'b0;
    end else begin
      xs_load_q <= xs_all_ctrl.takeover && xs_all_ctrl.resume_ok;
      tick_d1_q <= dpwm_all_period_tick;
      tick_d2_q <= tick_d1_q;
      tick_d3_q <= tick_d2_q;
      tick_d4_q <= tick_d3_q;
      gate_en_q <= (|(stage_isense_valid & switching)) || dpwm_all_period_tick || tick_d1_q ||
          tick_d2_q || tick_d3_q || (|trim_clear) || (|avg_clear) || xs_all_ctrl.takeover;
    end
  end

  assign bal_gate_en = gate_en_q;

  logic gclk;

  tk_clk_gate u_clk_gate (
      .clk(clk),
      .en(gate_en_q),
      .test_en(1'b0),
      .gclk(gclk)
  );

  // Exponential averages
  //
  // Only switching channels are averaged, which keeps the gate closed at light
  // load with shed phases biased. A channel that stops switching carries no
  // current a few microseconds later, so its average is cleared rather than
  // left at its last value.
  //
  // The difference to the average is taken at capture, the shift and add one
  // cycle later on the gated clock. An update that falls in the cycle after
  // the tick is held for one cycle.
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      avg_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (avg_clear[ch] && !tick_d1_q && !tick_d2_q) begin
          avg_q[ch] <= '0;
        end else if (sample_pend_q[ch] && !tick_d1_q) begin
          avg_q[ch] <= avg_q[ch] + avg_t'(diff_q[ch] >>> avg_shift_q[ch]) +
              avg_t'((diff_q[ch] & avg_round_mask_q[ch]) != '0);
        end
      end
    end
  end

  // Period sums
  //
  // The trims compare each channel's sample sum over a whole switching period,
  // not its running average. The average keeps part of the inductor ripple,
  // and that part depends on where the channel's pulse sits against the tick,
  // so trimming on it left every phase with its own fixed share error. These
  // registers run on the free clock with enables because a sample in the tick
  // cycle must reach the snapshot in the same edge.
  share_t [NUM_CH-1:0] period_sum_q;
  share_t [NUM_CH-1:0] share_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_sum_q <= '0;
      share_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        share_t sample;
        sample = (stage_isense_valid[ch] && switching[ch]) ? share_t'(stage_isense[ch]) : '0;
        if (dpwm_all_period_tick) begin
          share_q[ch] <= period_sum_q[ch] + sample;
          period_sum_q[ch] <= '0;
        end else if (!switching[ch]) begin
          period_sum_q[ch] <= '0;
        end else if (stage_isense_valid[ch]) begin
          period_sum_q[ch] <= period_sum_q[ch] + sample;
        end
      end
    end
  end

  // Share reference over the ACTIVE channels
  sum_t active_sum_q;
  logic [NUM_W-1:0] active_count_q;
  sum_t active_sum;
  logic [NUM_W-1:0] active_count;

  always_comb begin
    active_sum   = '0;
    active_count = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (active_mask_q[ch]) begin
        active_sum   = active_sum + sum_t'(share_q[ch]);
        active_count = active_count + NUM_W'(1);
      end
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      active_sum_q   <= '0;
      active_count_q <= '0;
    end else if (tick_d1_q) begin
      active_sum_q   <= active_sum;
      active_count_q <= active_count;
    end
  end

  // Regulated periods
  //
  // The trims learn only from periods in which the sequencer regulated
  // throughout. During a ramp the phases that start first carry most of the
  // charge current, and a trim learnt from that takes about a millisecond to
  // unwind at the reset gain. The trims therefore start from zero after a
  // start, and the first FAST_PERIODS regulated periods run at twice the gain.
  localparam int unsigned FAST_PERIODS = 128;
  localparam int unsigned FAST_W = 8;

  logic settled;
  logic unsettled_q;
  logic trim_period_ok_q;
  logic [FAST_W-1:0] fast_count_q;
  logic fast;

  assign settled = seq_all_ctrl.run && !seq_all_ctrl.ramping && !seq_all_ctrl.hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsettled_q <= 1'b1;
      trim_period_ok_q <= 1'b0;
    end else if (dpwm_all_period_tick) begin
      unsettled_q <= 1'b0;
      trim_period_ok_q <= settled && !unsettled_q;
    end else if (!settled) begin
      unsettled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_count_q <= '0;
    end else if (!seq_all_ctrl.run) begin
      fast_count_q <= '0;
    end else if (tick_d1_q && trim_period_ok_q && (fast_count_q != '1)) begin
      fast_count_q <= fast_count_q + 1'b1;
    end
  end

  assign fast = 32'(fast_count_q) <= FAST_PERIODS;

  // Trim integrators
  trim_acc_t trim_limit;
  logic [4:0] trim_step_shift;

  // Shift and limit fields are registered here to keep the configuration
  // wiring out of the arithmetic paths. They only change with a commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_limit <= '0;
      trim_step_shift <= '0;
      avg_shift_q <= '0;
      avg_round_mask_q <= '0;
    end else begin
      trim_limit <= trim_acc_t'({cfg_bal_cfg.trim_max, {TRIM_FRAC{1'b0}}});
      if (fast && (cfg_bal_cfg.trim_shift != '0)) begin
        trim_step_shift <= {1'b0, cfg_bal_cfg.trim_shift - 4'd1};
      end else begin
        trim_step_shift <= {1'b0, cfg_bal_cfg.trim_shift};
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        avg_shift_q[ch] <= cfg_bal_cfg.avg_shift;
        avg_round_mask_q[ch] <= (cfg_bal_cfg.avg_shift == '0) ? '0 :
            diff_t'(1) << (cfg_bal_cfg.avg_shift - 4'd1);
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      avg_clear[ch] = !switching[ch] && (avg_q[ch] != '0);
    end
  end

  // A WAKING channel keeps its integrator. Only an unplanned takeover takes an
  // ACTIVE phase back to WAKING, and it should return with its mirrored trim.
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      trim_clear[ch] = (!cfg_bal_cfg.trim_en || ((pm_all_role[ch] != ROLE_ACTIVE) &&
          (pm_all_role[ch] != ROLE_WAKING))) && (trim_acc_q[ch] != '0);
    end
  end

  // Share error, shifted step, then the integrator, one cycle each. The
  // rounding bit of the step is kept apart and enters the integrator's adder
  // as a carry, so the shifter stage has no adder behind it. The error is
  // scaled so that a sum of 16 samples counts as one average, which keeps the
  // gain per trim_shift close to the old per-average loop.
  err_t  [NUM_CH-1:0] share_error_q;
  step_t [NUM_CH-1:0] trim_step_q;
  logic  [NUM_CH-1:0] trim_round_q;

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      share_error_q <= '0;
    end else if (tick_d2_q) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        share_error_q[ch] <= (err_t'(active_count_q) * err_t'(share_q[ch]) - err_t'(active_sum_q))
            <<< (TRIM_FRAC - SHARE_FRAC);
      end
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      trim_step_q  <= '0;
      trim_round_q <= '0;
    end else if (tick_d3_q) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        trim_step_q[ch]  <= step_t'(share_error_q[ch] >>> trim_step_shift);
        trim_round_q[ch] <= round_bit(share_error_q[ch], trim_step_shift);
      end
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      trim_acc_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        err_t next;
        err_t loaded;
        next = err_t'(trim_acc_q[ch]) - err_t'(trim_step_q[ch]) - err_t'(trim_round_q[ch]);
        loaded = err_t'(xs_all_mirror.trim[ch]) <<< TRIM_FRAC;
        if (xs_load_q) begin
          if (loaded > err_t'(trim_limit)) begin
            trim_acc_q[ch] <= trim_limit;
          end else if (loaded < -err_t'(trim_limit)) begin
            trim_acc_q[ch] <= -trim_limit;
          end else begin
            trim_acc_q[ch] <= trim_acc_t'(loaded);
          end
        end else if (trim_clear[ch]) begin
          trim_acc_q[ch] <= '0;
        end else if (!tick_d4_q || !trim_period_ok_q || !cfg_bal_cfg.trim_en ||
                     (pm_all_role[ch] != ROLE_ACTIVE) || !active_mask_q[ch]) begin
          trim_acc_q[ch] <= trim_acc_q[ch];
        end else if (next > err_t'(trim_limit)) begin
          trim_acc_q[ch] <= trim_limit;
        end else if (next < -err_t'(trim_limit)) begin
          trim_acc_q[ch] <= -trim_limit;
        end else begin
          trim_acc_q[ch] <= trim_acc_t'(next);
        end
      end
    end
  end

  // Integer averages, total and trims
  //
  // An average over oc_phase_limit enters the total at the limit unless every
  // ACTIVE average is over it. One sensor stuck between the limit and full
  // scale must not start a hiccup before its phase is retired, while a rail
  // overcurrent, which takes every phase over, still reaches the total.
  itot_t itotal;
  logic [NUM_CH-1:0] iavg_over;
  logic rail_over;

  always_comb begin
    rail_over = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      iavg_over[ch] = 11'($signed(bal_all_iavg[ch])) > $signed({1'b0, cfg_bal_cfg.oc_phase_limit});
      if ((pm_all_role[ch] == ROLE_ACTIVE) && !iavg_over[ch]) begin
        rail_over = 1'b0;
      end
    end
  end

  always_comb begin
    itotal = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (is_powered(pm_all_role[ch])) begin
        if (iavg_over[ch] && !rail_over) begin
          itotal = itotal + itot_t'(cfg_bal_cfg.oc_phase_limit);
        end else begin
          itotal = itotal + itot_t'(bal_all_iavg[ch]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_all_iavg   <= '0;
      bal_all_itotal <= '0;
      bal_dpwm_trim  <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        avg_t rounded;
        rounded = avg_t'(round_shift(err_t'(avg_q[ch]), 5'(AVG_FRAC)));
        if (rounded > avg_t'(2 ** (ISENSE_W - 1) - 1)) begin
          bal_all_iavg[ch] <= isense_t'(2 ** (ISENSE_W - 1) - 1);
        end else begin
          bal_all_iavg[ch] <= isense_t'(rounded);
        end
        if (cfg_bal_cfg.trim_en && (pm_all_role[ch] == ROLE_ACTIVE)) begin
          bal_dpwm_trim[ch] <= trim_t'(round_shift(err_t'(trim_acc_q[ch]), 5'(TRIM_FRAC)));
        end else begin
          bal_dpwm_trim[ch] <= '0;
        end
      end
      bal_all_itotal <= itotal;
    end
  end

  // Mirror source
  always_comb begin
    bal_xs_trim = '0;
    bal_xs_trim[NUM_CH-1:0] = bal_dpwm_trim;
  end

  // Overcurrent persistence, counted in periods
  logic [NUM_CH-1:0] persist_err;
  logic [NUM_CH-1:0] oc_fire;
  isense_t [NUM_CH-1:0] oc_sample_q;
  isense_t [NUM_CH-1:0] oc_sample_next;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_persist
    logic [PERSIST_W-1:0] count_q;
    logic seen_q;
    logic under_q;
    logic [PERSIST_W-1:0] count_next;
    logic seen_next;
    logic under_next;
    logic sample;
    logic over;
    logic fire;

    // A period counts only if every sample in it was over the limit. Ripple
    // peaks of a healthy phase, which the DPWM already cuts pulse by pulse,
    // must not add up to a phase fault. A sensor pinned at full scale counts,
    // so its phase is still retired when the stuck detector is off.
    assign sample = stage_isense_valid[ch];
    assign over = sample && (11'($signed(
        stage_isense[ch]
    )) > $signed(
        {1'b0, cfg_bal_cfg.oc_phase_limit}
    ));

    always_comb begin
      count_next = count_q;
      seen_next = seen_q || sample;
      under_next = under_q || (sample && !over);
      fire = 1'b0;
      if (!is_powered(pm_all_role[ch])) begin
        count_next = '0;
        seen_next  = 1'b0;
        under_next = 1'b0;
      end else if (dpwm_all_period_tick) begin
        seen_next  = 1'b0;
        under_next = 1'b0;
        if ((seen_q || sample) && !(under_q || (sample && !over))) begin
          if ((32'(count_q) + 1 >= 32'(cfg_bal_cfg.oc_persist)) || (count_q == '1)) begin
            fire = 1'b1;
            count_next = '0;
          end else begin
            count_next = count_q + PERSIST_W'(1);
          end
        end else begin
          count_next = '0;
        end
      end
    end

    assign oc_fire[ch] = fire;

    tk_tmr_reg #(
        .W(PERSIST_W + 2),
        .RESET('0)
    ) u_persist (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d({under_next, seen_next, count_next}),
        .q({under_q, seen_q, count_q}),
        .err(persist_err[ch])
    );

    assign oc_sample_next[ch] = over ? stage_isense[ch] : oc_sample_q[ch];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        oc_sample_q[ch] <= '0;
      end else begin
        oc_sample_q[ch] <= oc_sample_next[ch];
      end
    end
  end

  // Negative current events, at most one per channel and period. A sample in
  // the tick cycle still belongs to the period that ends there, as for the
  // overcurrent count.
  logic [NUM_CH-1:0] neg_fire;
  logic [NUM_CH-1:0] neg_raised_q;
  logic [NUM_CH-1:0] neg_raised_d;
  logic neg_raised_err;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      neg_fire[ch] = stage_isense_valid[ch] && is_powered(pm_all_role[ch]) &&
          (11'($signed(stage_isense[ch])) < neg_threshold) && !neg_raised_q[ch];
    end
  end

  assign neg_raised_d = dpwm_all_period_tick ? '0 : (neg_raised_q | neg_fire);

  // Voted, since a raised flag set by an upset would drop the next event
  tk_tmr_reg #(
      .W(NUM_CH),
      .RESET('0)
  ) u_neg_raised (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(neg_raised_d),
      .q(neg_raised_q),
      .err(neg_raised_err)
  );

  // Stuck-sensor, open-phase and shorted-phase detectors
  logic [NUM_CH-1:0] detect_fire;
  logic [NUM_CH-1:0] detect_sample_fire;
  fault_code_e [NUM_CH-1:0] detect_code;
  logic [NUM_CH-1:0][15:0] detect_value;
  logic detect_tmr_err;

  tk_balance_detect #(
      .NUM_CH(NUM_CH)
  ) u_detect (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bal_cfg(cfg_bal_cfg),
      .stage_isense_valid(stage_isense_valid),
      .stage_isense(stage_isense),
      .stage_pwm(stage_pwm),
      .stage_pwm_en(stage_pwm_en),
      .dpwm_all_chan_duty(dpwm_all_chan_duty),
      .pm_all_role(pm_all_role),
      .dpwm_all_period_tick(dpwm_all_period_tick),
      .seq_all_ctrl(seq_all_ctrl),
      .pm_dpwm_ctrl(pm_dpwm_ctrl),
      .trans_all_ctrl(trans_all_ctrl),
      .detect_restart(xs_all_ctrl.standby || xs_all_ctrl.takeover),
      .detect_fire(detect_fire),
      .detect_sample_fire(detect_sample_fire),
      .detect_code(detect_code),
      .detect_value(detect_value),
      .detect_tmr_err(detect_tmr_err)
  );

  // Verdicts of a controller that does not drive
  //
  // A standby's detectors see the currents of stages that its twin drives,
  // and their first verdicts after a takeover still cover periods that we did
  // not drive. We raise no fault or event while standby and up to the second
  // period start after the takeover. A sample short is judged from the cycle
  // after the takeover instead, because its off window only starts there and
  // a shorted stage that we bias clips the sensor well before that period
  // start, after which no sample rises any more.
  logic [1:0] settle_ticks_q;
  logic [1:0] settle_ticks_d;
  logic settle_err;
  logic judge;
  logic judge_sample;
  logic [NUM_CH-1:0] oc_judged;
  logic [NUM_CH-1:0] detect_judged;
  logic [NUM_CH-1:0] neg_judged;

  always_comb begin
    if (xs_all_ctrl.takeover) begin
      settle_ticks_d = 2'd2;
    end else if (dpwm_all_period_tick && (settle_ticks_q != '0)) begin
      settle_ticks_d = settle_ticks_q - 1'b1;
    end else begin
      settle_ticks_d = settle_ticks_q;
    end
  end

  tk_tmr_reg #(
      .W(2),
      .RESET('0)
  ) u_settle (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(settle_ticks_d),
      .q(settle_ticks_q),
      .err(settle_err)
  );

  assign judge = !xs_all_ctrl.standby && !xs_all_ctrl.takeover && (settle_ticks_q == '0);
  assign oc_judged = oc_fire & {NUM_CH{judge}};
  assign judge_sample = !xs_all_ctrl.standby && !xs_all_ctrl.takeover;
  assign detect_judged = detect_fire & ({NUM_CH{judge}} |
      (detect_sample_fire & {NUM_CH{judge_sample}}));
  assign neg_judged = neg_fire & {NUM_CH{judge}};

  // The phase fault retires a channel, so its register is voted
  logic phase_fault_err;

  tk_tmr_reg #(
      .W(NUM_CH),
      .RESET('0)
  ) u_phase_fault (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(oc_judged | detect_judged),
      .q(bal_pm_phase_fault),
      .err(phase_fault_err)
  );

  // Events, voted so that one upset cannot drop, change or invent an entry.
  // A sample is either over the overcurrent limit or under the negative one,
  // so those two never meet in a cycle, and a detector fault takes the port
  // before either.
  fault_event_t [NUM_CH-1:0] event_d;
  logic event_err;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      event_d[ch].valid = detect_judged[ch] || oc_judged[ch] || neg_judged[ch];
      event_d[ch].channel = 4'(ch);
      if (detect_fire[ch]) begin
        event_d[ch].code  = detect_code[ch];
        event_d[ch].value = detect_value[ch];
      end else if (oc_fire[ch]) begin
        event_d[ch].code  = FLT_OC_PHASE;
        event_d[ch].value = 16'($signed(oc_sample_next[ch]));
      end else if (neg_fire[ch]) begin
        event_d[ch].code  = FLT_NEG_CURRENT;
        event_d[ch].value = 16'($signed(stage_isense[ch]));
      end else begin
        event_d[ch].code  = FLT_NONE;
        event_d[ch].value = 16'($signed(oc_sample_next[ch]));
      end
    end
  end

  tk_tmr_reg #(
      .W(NUM_CH * FAULT_EVENT_W),
      .RESET('0)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(event_d),
      .q(bal_prot_event),
      .err(event_err)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_scrub_tmr_err <= 1'b0;
    end else begin
      bal_scrub_tmr_err <= (|persist_err) || detect_tmr_err || settle_err || neg_raised_err ||
          phase_fault_err || event_err;
    end
  end

endmodule
