// Duty mixer, cycle 7 of the main path, and the sample correction
//
// Each channel takes its on-time from the common duty word at its own point of
// the period, and the word moves by several duty LSB from one update to the
// next, so every channel sees its own slowly wandering part of that movement.
// Once a period we compare the word each ACTIVE channel latched with the mean
// over those channels, and a leaky integrator per channel turns the difference
// into a correction that the mixer adds with the balance trim. The corrections
// sum to about zero, so the mean duty of the loop does not move.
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
    output duty_t [NUM_CH-1:0] dpwm_all_chan_duty
);

  localparam int unsigned EQUAL_W = 7;
  localparam int unsigned NUM_W = 4;
  localparam int unsigned WORD_SUM_W = DUTY_W + 4;
  localparam int unsigned ERR_W = WORD_SUM_W + 2;
  localparam int unsigned CORR_FRAC = 8;
  localparam int unsigned CORR_W = EQUAL_W + CORR_FRAC;
  localparam int unsigned STEP_W = ERR_W + CORR_FRAC + 2;
  localparam int unsigned STEP_SHIFT = 3;

  typedef logic signed [WORD_SUM_W-1:0] word_sum_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [STEP_W-1:0] step_t;

  localparam corr_t CORR_LIMIT = corr_t'((1 << (CORR_W - 1)) - (1 << (CORR_FRAC - 1)) - 1);

  // Word register as the on-time pipeline saw it. A channel's on-time comes
  // from its duty register two cycles before its period start, so the word
  // is delayed by two cycles to line up with the latch strobe.
  duty_t word_q;
  duty_t word_d1_q;
  duty_t word_d2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      word_d1_q <= '0;
      word_d2_q <= '0;
    end else begin
      if (vloop_dpwm_duty_s6.valid) begin
        word_q <= vloop_dpwm_duty_s6.duty;
      end
      word_d1_q <= word_q;
      word_d2_q <= word_d1_q;
    end
  end

  // Latched words of the period
  logic [NUM_CH-1:0] active;
  duty_t [NUM_CH-1:0] sample_q;
  logic [NUM_CH-1:0] sample_seen_q;
  duty_t [NUM_CH-1:0] snap_q;
  logic [NUM_CH-1:0] snap_used_q;
  logic tick_d1_q;
  logic tick_d2_q;
  logic tick_d3_q;
  logic tick_d4_q;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_active
    assign active[ch] = pm_all_role[ch] == ROLE_ACTIVE;
  end

  // A period counts only when the sequencer regulated in every cycle of it.
  // During a ramp or a preload the word moves on purpose, and the channels'
  // different latch points would turn that into corrections.
  logic settled;
  logic disturbed_q;

  assign settled = seq_all_ctrl.run && !seq_all_ctrl.ramping && !seq_all_ctrl.hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disturbed_q <= 1'b1;
    end else if (master_mixer_tick) begin
      disturbed_q <= !settled;
    end else if (!settled) begin
      disturbed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
      sample_seen_q <= '0;
      snap_q <= '0;
      snap_used_q <= '0;
      tick_d1_q <= 1'b0;
      tick_d2_q <= 1'b0;
      tick_d3_q <= 1'b0;
      tick_d4_q <= 1'b0;
    end else begin
      tick_d1_q <= master_mixer_tick;
      tick_d2_q <= tick_d1_q;
      tick_d3_q <= tick_d2_q;
      tick_d4_q <= tick_d3_q;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (chan_mixer_latched[ch]) begin
          sample_q[ch] <= word_d2_q;
        end
        if (master_mixer_tick) begin
          snap_q[ch] <= sample_q[ch];
          snap_used_q[ch] <= sample_seen_q[ch] && active[ch] && !disturbed_q;
          sample_seen_q[ch] <= chan_mixer_latched[ch] && active[ch];
        end else begin
          sample_seen_q[ch] <= (sample_seen_q[ch] || chan_mixer_latched[ch]) && active[ch];
        end
      end
    end
  end

  // Sum and count of the latched words
  word_sum_t word_sum;
  logic [NUM_W-1:0] word_count;
  word_sum_t word_sum_q;
  logic [NUM_W-1:0] word_count_q;

  always_comb begin
    word_sum   = '0;
    word_count = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (snap_used_q[ch]) begin
        word_sum   = word_sum + word_sum_t'(snap_q[ch]);
        word_count = word_count + NUM_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_sum_q   <= '0;
      word_count_q <= '0;
    end else if (tick_d1_q) begin
      word_sum_q   <= word_sum;
      word_count_q <= word_count;
    end
  end

  // Error, step and integrator, one cycle each. The step holds the
  // correction itself, so each integrator leaks toward zero and settles on
  // the slow part of its channel's sample error. Without the leak the
  // integrators ran away, because the output ripple that each channel's own
  // pulse leaves in the ADC samples biases the word it latches next.
  err_t  [NUM_CH-1:0] sample_err_q;
  step_t [NUM_CH-1:0] corr_scaled_q;
  step_t [NUM_CH-1:0] step_q;
  corr_t [NUM_CH-1:0] corr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_err_q  <= '0;
      corr_scaled_q <= '0;
    end else if (tick_d2_q) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        sample_err_q[ch]  <= err_t'(word_count_q) * err_t'({1'b0, snap_q[ch]}) - err_t'(word_sum_q);
        corr_scaled_q[ch] <= step_t'(word_count_q) * step_t'(corr_q[ch]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (tick_d3_q) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        step_q[ch] <= ((step_t'(sample_err_q[ch]) <<< CORR_FRAC) + corr_scaled_q[ch]) >>>
            STEP_SHIFT;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        step_t next;
        next = step_t'(corr_q[ch]) - step_q[ch];
        if (!active[ch]) begin
          corr_q[ch] <= '0;
        end else if (!tick_d4_q || !snap_used_q[ch]) begin
          corr_q[ch] <= corr_q[ch];
        end else if (next > step_t'(CORR_LIMIT)) begin
          corr_q[ch] <= CORR_LIMIT;
        end else if (next < -step_t'(CORR_LIMIT)) begin
          corr_q[ch] <= -CORR_LIMIT;
        end else begin
          corr_q[ch] <= corr_t'(next);
        end
      end
    end
  end

  // Rounded corrections, zero for a channel that is not ACTIVE
  logic [NUM_CH-1:0][EQUAL_W-1:0] equal_corr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      equal_corr <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (active[ch]) begin
          equal_corr[ch] <= EQUAL_W'((corr_q[ch] + corr_t'(1 << (CORR_FRAC - 1))) >>> CORR_FRAC);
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_q <= '0;
    end else if (!seq_all_ctrl.run && !xs_mixer_pending) begin
      duty_q <= '0;
    end else if (vloop_dpwm_duty_s6.valid) begin
      duty_q <= mix_duty;
    end
  end

  assign dpwm_all_chan_duty = duty_q;

endmodule
