// Duty mixer, cycle 7 of the main path, and the sample correction
//
// Each channel takes its on-time from the common duty word at its own point of
// the period, and the word moves by several duty LSB from one update to the
// next, so every channel sees its own slowly wandering part of that movement.
// Once a period we compare the word each ACTIVE channel latched with the mean
// over those channels, and a leaky integrator per channel turns the difference
// into a correction that the mixer adds with the balance trim. The corrections
// sum to about zero, so the mean duty of the loop does not move. The duty
// registers and the whole correction path are voted.
module tk_dpwm_mixer
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,
    input duty_preload_t vloop_dpwm_duty_s6,
    input role_e [NUM_CH-1:0] pm_all_role,
    /* verilator lint_off UNUSEDSIGNAL */  // the mixer reads only the join fields
    input pm_dpwm_t pm_dpwm_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input trim_t [NUM_CH-1:0] bal_dpwm_trim,
    /* verilator lint_off UNUSEDSIGNAL */  // the mixer reads only run, ramping and hold
    input seq_ctrl_t seq_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic master_mixer_tick,
    input logic [NUM_CH-1:0] chan_mixer_latched,
    input logic xs_mixer_pending,
    output duty_t [NUM_CH-1:0] dpwm_all_chan_duty,
    output logic mixer_chan_fresh,
    output logic mixer_tmr_err
);

  localparam int unsigned EQUAL_W = 7;
  localparam int unsigned NUM_W = 4;
  localparam int unsigned WORD_SUM_W = DUTY_W + 4;
  localparam int unsigned ERR_W = WORD_SUM_W + 1;
  localparam int unsigned CORR_FRAC = 8;
  localparam int unsigned CORR_W = EQUAL_W + CORR_FRAC;
  localparam int unsigned SCALED_W = ERR_W + CORR_FRAC + 1;
  localparam int unsigned STEP_SHIFT = 3;
  localparam int unsigned STEP_W = SCALED_W - STEP_SHIFT;
  localparam int unsigned NEXT_W = STEP_W + 1;

  typedef logic signed [WORD_SUM_W-1:0] word_sum_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [NEXT_W-1:0] next_t;

  localparam corr_t CORR_LIMIT = corr_t'((1 << (CORR_W - 1)) - (1 << (CORR_FRAC - 1)) - 1);

  // The correction is voted end to end. An integrator left wrong by an
  // upset, in itself or in any stage that feeds it, leaks away only at
  // 1 - N / 8 per counted period and not at all while no period counts, so
  // at N = 1 or in pulse skipping it would outlast a scrub pass by far.
  typedef struct packed {
    duty_t word;
    duty_t word_d1;
    duty_t word_d2;
    logic [4:1] tick_d;
    logic disturbed;
    word_sum_t word_sum;
    logic [NUM_W-1:0] word_count;
  } eq_common_t;

  typedef struct packed {
    duty_t sample;
    logic sample_seen;
    duty_t snap;
    logic snap_used;
    err_t sample_err;
    step_t step;
    corr_t corr;
  } eq_chan_t;

  localparam eq_common_t COMMON_RESET = '{
      word: '0,
      word_d1: '0,
      word_d2: '0,
      tick_d: '0,
      disturbed: 1'b1,
      word_sum: '0,
      word_count: '0
  };

  eq_common_t common_q;
  eq_common_t common_d;
  logic [$bits(eq_common_t)-1:0] common_bits_q;
  logic common_err;

  eq_chan_t [NUM_CH-1:0] chan_q;
  eq_chan_t [NUM_CH-1:0] chan_d;
  logic [NUM_CH-1:0][$bits(eq_chan_t)-1:0] chan_bits_q;
  logic [NUM_CH-1:0] chan_err;

  assign common_q = eq_common_t'(common_bits_q);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan_view
    assign chan_q[ch] = eq_chan_t'(chan_bits_q[ch]);
  end

  logic [NUM_CH-1:0] active;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_active
    assign active[ch] = pm_all_role[ch] == ROLE_ACTIVE;
  end

  // A period counts only when the sequencer regulated in every cycle of it.
  // During a ramp or a preload the word moves on purpose, and the channels'
  // different latch points would turn that into corrections.
  logic settled;

  assign settled = seq_all_ctrl.run && !seq_all_ctrl.ramping && !seq_all_ctrl.hold;

  // Sum and count of the latched words
  word_sum_t word_sum;
  logic [NUM_W-1:0] word_count;

  always_comb begin
    word_sum   = '0;
    word_count = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (chan_q[ch].snap_used) begin
        word_sum   = word_sum + word_sum_t'(chan_q[ch].snap);
        word_count = word_count + NUM_W'(1);
      end
    end
  end

  // Word pipeline, tick delays, sum and count
  //
  // A channel's on-time comes from its duty register two cycles before its
  // period start, so the word is delayed by two cycles to line up with the
  // latch strobe.
  always_comb begin
    common_d = common_q;
    if (vloop_dpwm_duty_s6.valid) begin
      common_d.word = vloop_dpwm_duty_s6.duty;
    end
    common_d.word_d1 = common_q.word;
    common_d.word_d2 = common_q.word_d1;
    common_d.tick_d  = {common_q.tick_d[3:1], master_mixer_tick};
    if (master_mixer_tick) begin
      common_d.disturbed = !settled;
    end else if (!settled) begin
      common_d.disturbed = 1'b1;
    end
    if (common_q.tick_d[1]) begin
      common_d.word_sum   = word_sum;
      common_d.word_count = word_count;
    end
  end

  tk_tmr_reg #(
      .W($bits(eq_common_t)),
      .RESET(COMMON_RESET)
  ) u_common_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(common_d),
      .q(common_bits_q),
      .err(common_err)
  );

  // Latched words, error, step and integrator, one stage per cycle after
  // the tick. The step holds the correction itself, so each integrator
  // leaks toward zero and settles on the slow part of its channel's sample
  // error. Without the leak the integrators ran away, because the output
  // ripple that each channel's own pulse leaves in the ADC samples biases
  // the word it latches next.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_equal
    scaled_t scaled;
    next_t   next;

    assign scaled = (scaled_t'(chan_q[ch].sample_err) <<< CORR_FRAC) +
        scaled_t'(common_q.word_count) * scaled_t'(chan_q[ch].corr);
    assign next = next_t'(chan_q[ch].corr) - next_t'(chan_q[ch].step);

    always_comb begin
      chan_d[ch] = chan_q[ch];

      // Latched word of the period
      if (chan_mixer_latched[ch]) begin
        chan_d[ch].sample = common_q.word_d2;
      end
      if (master_mixer_tick) begin
        chan_d[ch].snap = chan_q[ch].sample;
        chan_d[ch].snap_used = chan_q[ch].sample_seen && active[ch] && !common_q.disturbed;
        chan_d[ch].sample_seen = chan_mixer_latched[ch] && active[ch];
      end else begin
        chan_d[ch].sample_seen = (chan_q[ch].sample_seen || chan_mixer_latched[ch]) && active[ch];
      end

      // Error and step
      if (common_q.tick_d[2]) begin
        chan_d[ch].sample_err = err_t'(common_q.word_count) * err_t'({1'b0, chan_q[ch].snap}) -
            err_t'(common_q.word_sum);
      end
      if (common_q.tick_d[3]) begin
        chan_d[ch].step = step_t'(scaled >>> STEP_SHIFT);
      end

      // Integrator
      if (!active[ch]) begin
        chan_d[ch].corr = '0;
      end else if (!common_q.tick_d[4] || !chan_q[ch].snap_used) begin
        chan_d[ch].corr = chan_q[ch].corr;
      end else if (next > next_t'(CORR_LIMIT)) begin
        chan_d[ch].corr = CORR_LIMIT;
      end else if (next < -next_t'(CORR_LIMIT)) begin
        chan_d[ch].corr = -CORR_LIMIT;
      end else begin
        chan_d[ch].corr = corr_t'(next);
      end
    end

    tk_tmr_reg #(
        .W($bits(eq_chan_t)),
        .RESET('0)
    ) u_equal_tmr (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(chan_d[ch]),
        .q(chan_bits_q[ch]),
        .err(chan_err[ch])
    );
  end

  // Rounded corrections, zero for a channel that is not ACTIVE
  logic [NUM_CH-1:0][EQUAL_W-1:0] equal_corr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      equal_corr <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (active[ch]) begin
          equal_corr[ch] <= EQUAL_W'((chan_q[ch].corr + corr_t'(1 << (CORR_FRAC - 1))) >>>
              CORR_FRAC);
        end else begin
          equal_corr[ch] <= '0;
        end
      end
    end
  end

  // Trim, correction and clamp
  localparam int unsigned SUM_W = DUTY_W + 2;
  localparam logic signed [SUM_W-1:0] DUTY_TOP = SUM_W'((1 << DUTY_W) - 1);

  duty_t [NUM_CH-1:0] mix_duty;
  duty_t [NUM_CH-1:0] duty_q;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_mix
    logic signed [SUM_W-1:0] sum;
    duty_t clamped;

    // Trim, correction and clamp
    assign sum = signed'({2'b00, vloop_dpwm_duty_s6.duty}) + SUM_W'(signed'(bal_dpwm_trim[ch])) +
        SUM_W'(signed'(equal_corr[ch]));

    always_comb begin
      if (sum < 0) begin
        clamped = '0;
      end else if (sum > DUTY_TOP) begin
        clamped = '1;
      end else begin
        clamped = sum[DUTY_W-1:0];
      end
    end

    // Join limit
    always_comb begin
      mix_duty[ch] = clamped;
      if (pm_all_role[ch] == ROLE_JOINING && pm_dpwm_ctrl.join_valid &&
          clamped > pm_dpwm_ctrl.join_duty) begin
        mix_duty[ch] = pm_dpwm_ctrl.join_duty;
      end
    end
  end

  // Cleared while run is low. The start preload comes with run but reaches
  // these registers three cycles later, and a channel that starts its period
  // in between must not take the word from before a hiccup.
  //
  // A pending planned claim is the exception. The standby's loop tracks the
  // owner, and a start that a channel kept due through the drive gap is
  // taken in the first cycle of run, so we write the tracked updates while
  // the claim is pending to give that start its on-time instead of none.
  //
  // The registers are voted. A flipped high bit would otherwise give one
  // pulse of up to on_max, some 30 A more in that phase at 5 V in.
  logic duty_clear;
  logic duty_en;
  logic duty_err;
  duty_t [NUM_CH-1:0] duty_d;

  assign duty_clear = !seq_all_ctrl.run && !xs_mixer_pending;
  assign duty_en = duty_clear || vloop_dpwm_duty_s6.valid;
  assign duty_d = duty_clear ? '0 : mix_duty;

  tk_tmr_reg #(
      .W(NUM_CH * DUTY_W),
      .RESET('0)
  ) u_duty_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(duty_en),
      .d(duty_d),
      .q(duty_q),
      .err(duty_err)
  );

  // Registers written since the last clear
  logic fresh_q;
  logic fresh_err;

  tk_tmr_reg #(
      .W(1),
      .RESET('0)
  ) u_fresh_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(duty_en),
      .d(!duty_clear),
      .q(fresh_q),
      .err(fresh_err)
  );

  assign dpwm_all_chan_duty = duty_q;
  assign mixer_chan_fresh = fresh_q;
  assign mixer_tmr_err = common_err || (|chan_err) || duty_err || fresh_err;

endmodule
