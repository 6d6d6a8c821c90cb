// DPWM unit testbench
`timescale 1ns / 1ps

module tk_dpwm_tb;
  import tk_pkg::*;
  import tk_dpwm_tb_pkg::*;

  parameter int unsigned NUM_CH = LARGE_NUM_CH;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int HIST = 1024;
  localparam int CHECK_NONE = 0;
  localparam int CHECK_RANGE = 1;
  localparam int CHECK_EXACT = 2;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  // DUT
  cfg_dpwm_t cfg;
  duty_preload_t duty_s6;
  role_e [NUM_CH-1:0] role;
  logic [NUM_CH-1:0] bias_en;
  logic [3:0] n_active;
  pm_dpwm_t pm_ctrl;
  trim_t [NUM_CH-1:0] trim;
  logic [NUM_CH-1:0] oc_fast;
  logic [NUM_CH-1:0] neg_limit;
  logic [NUM_CH-1:0] izero;
  trans_ctrl_t trans;
  prot_ctrl_t prot;
  seq_ctrl_t seq;
  logic [NUM_CH-1:0] ready;
  logic own;
  logic [NUM_CH-1:0] stage_pwm;
  role_e [NUM_CH-1:0] role_q;
  logic [NUM_CH-1:0] bias_q;
  logic [3:0] n_active_q;
  logic [NUM_CH-1:0] ready_q;
  logic own_q;
  logic [NUM_CH-1:0] stage_pwm_en;
  logic period_tick;
  duty_t [NUM_CH-1:0] chan_duty;
  logic [NUM_CH-1:0] switching;
  logic tmr_err;
  xs_dpwm_ctrl_t xs_ctrl;
  logic [CNT_W-1:0] xs_count;

  // The tests write the next values of the role, bias, N, ready and ownership,
  // and these registers stand for the source flops of the top
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_q <= '{default: ROLE_OFF};
      bias_q <= '0;
      n_active_q <= '0;
      ready_q <= '0;
      own_q <= 1'b0;
    end else begin
      role_q <= role;
      bias_q <= bias_en;
      n_active_q <= n_active;
      ready_q <= ready;
      own_q <= own;
    end
  end

  tk_dpwm #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_dpwm_cfg(cfg),
      .vloop_dpwm_duty_s6(duty_s6),
      .pm_all_role(role_q),
      .pm_dpwm_role_next(role),
      .pm_all_bias_en(bias_q),
      .pm_dpwm_bias_next(bias_en),
      .pm_dpwm_n_active(n_active_q),
      .pm_dpwm_ctrl(pm_ctrl),
      .bal_dpwm_trim(trim),
      .bal_dpwm_oc_fast(oc_fast),
      .bal_dpwm_neg_limit(neg_limit),
      .bal_dpwm_izero(izero),
      .trans_all_ctrl(trans),
      .prot_all_ctrl(prot),
      .seq_all_ctrl(seq),
      .sync_all_ready(ready_q),
      .sync_dpwm_ready_next(ready),
      .own_all_drive(own_q),
      .own_all_drive_next(own),
      .xs_dpwm_ctrl(xs_ctrl),
      .stage_pwm(stage_pwm),
      .stage_pwm_en(stage_pwm_en),
      .dpwm_all_period_tick(period_tick),
      .dpwm_all_chan_duty(chan_duty),
      .dpwm_all_switching(switching),
      .dpwm_xs_count(xs_count),
      .dpwm_scrub_tmr_err(tmr_err)
  );

  // Test state
  tb_random rng;
  dpwm_pin_monitor monitor[NUM_CH];
  string test_name;
  int unsigned seed;
  longint cycle;
  int failures;
  int check_level[NUM_CH];
  int checked_pulses[NUM_CH];
  int sd_acc[NUM_CH];
  longint quiet_start[NUM_CH][$];
  int quiet_duty[NUM_CH][$];
  bit loop_auto;
  bit loop_random;
  int loop_duty;
  int loop_low;
  int loop_high;
  int loop_phase;
  int loop_pattern[$];
  int loop_updates;
  int word_hist[HIST];

  // Cycle trace of one channel
  bit trace_on;
  int trace_ch;
  longint trace_from;
  longint trace_to;

  initial begin
    trace_on = $value$plusargs("trace_ch=%d", trace_ch);
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = WATCHDOG_CYCLES;
  end

  // Spec values of the current configuration
  int spec_period;
  int spec_dead;
  int spec_min_on;
  int spec_min_off;
  bit spec_dither;

  // Snapshot history, one entry per cycle
  int duty_hist[HIST][NUM_CH];
  int level_hist[HIST][NUM_CH];
  bit skip_hist[HIST];
  int on_max_hist[HIST];
  int min_on_hist[HIST];
  longint tick_cycles[$];
  bit tick_fire[$];
  int model_duty[NUM_CH];
  int model_next[NUM_CH];
  bit model_write;
  bit model_clear;
  logic [NUM_CH-1:0] bias_prev;
  logic [NUM_CH-1:0] cut_prev;
  int tmr_err_seen;

  // While an upset is being watched, a duty register that differs from the
  // model is recorded instead of failed
  bit duty_watch;
  longint duty_diff_last;
  int duty_diff_max;

  // Sample correction model, one variable for each register of the specified timing
  int eq_word[3];
  int eq_sample[NUM_CH];
  bit eq_seen[NUM_CH];
  int eq_snap[NUM_CH];
  bit eq_used[NUM_CH];
  bit eq_tick[1:4];
  int eq_sum;
  int eq_count;
  longint eq_err[NUM_CH];
  longint eq_scaled[NUM_CH];
  longint eq_step[NUM_CH];
  longint eq_integ[NUM_CH];
  int eq_corr[NUM_CH];
  int eq_corr_max;
  bit eq_disturbed;

  // Period start instants, taken from the channels. Starts with a pulse are
  // checked at the pins, and the ones without move the model's accumulator.
  logic [NUM_CH-1:0] chan_start;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_start
    assign chan_start[ch] = u_dut.g_chan[ch].u_channel.start;
  end

  function automatic void fail(string what);
    failures++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // Mixer, written from the duty rule
  function automatic int mix(int u, int trim_value, role_e r, bit join_valid, int join_duty);
    int d;
    d = u + trim_value;
    if (d < 0) d = 0;
    if (d > 4095) d = 4095;
    if (r == ROLE_JOINING && join_valid && d > join_duty) d = join_duty;
    return d;
  endfunction

  // Sample correction, written from the specification. The latch instants
  // are taken from the channels, whose period starts the pulse checks verify.
  localparam int EQ_FRAC = 8;
  localparam int EQ_SHIFT = 3;
  localparam longint EQ_LIMIT = (1 << 14) - (1 << 7) - 1;

  function automatic void equalize_clear();
    foreach (eq_word[i]) eq_word[i] = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      eq_sample[ch] = 0;
      eq_seen[ch] = 0;
      eq_snap[ch] = 0;
      eq_used[ch] = 0;
      eq_err[ch] = 0;
      eq_scaled[ch] = 0;
      eq_step[ch] = 0;
      eq_integ[ch] = 0;
      eq_corr[ch] = 0;
    end
    foreach (eq_tick[i]) eq_tick[i] = 0;
    eq_sum = 0;
    eq_count = 0;
    eq_disturbed = 1'b1;
  endfunction

  // One clock edge, from the values of the cycle before it
  function automatic void equalize_clock(bit valid, int word, bit tick, logic [NUM_CH-1:0] latched,
                                         bit settled);
    int sum;
    int count;
    bit active[NUM_CH];
    for (int ch = 0; ch < NUM_CH; ch++) active[ch] = role_q[ch] == ROLE_ACTIVE;

    // Output, integrator, step and error, each from the stage before
    for (int ch = 0; ch < NUM_CH; ch++) begin
      eq_corr[ch] = active[ch] ? int'((eq_integ[ch] + (1 << (EQ_FRAC - 1))) >>> EQ_FRAC) : 0;
      if (eq_corr[ch] > eq_corr_max) eq_corr_max = eq_corr[ch];
      if (-eq_corr[ch] > eq_corr_max) eq_corr_max = -eq_corr[ch];
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      longint next;
      next = eq_integ[ch] - eq_step[ch];
      if (next > EQ_LIMIT) next = EQ_LIMIT;
      if (next < -EQ_LIMIT) next = -EQ_LIMIT;
      if (eq_tick[2]) eq_scaled[ch] = longint'(eq_count) * eq_integ[ch];
      if (!active[ch]) eq_integ[ch] = 0;
      else if (eq_tick[4] && eq_used[ch]) eq_integ[ch] = next;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (eq_tick[3]) eq_step[ch] = ((eq_err[ch] <<< EQ_FRAC) + eq_scaled[ch]) >>> EQ_SHIFT;
      if (eq_tick[2]) eq_err[ch] = longint'(eq_count * eq_snap[ch] - eq_sum);
    end

    // Period mean of the latched words
    if (eq_tick[1]) begin
      sum = 0;
      count = 0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (eq_used[ch]) begin
          sum += eq_snap[ch];
          count++;
        end
      end
      eq_sum = sum;
      eq_count = count;
    end
    eq_tick[4] = eq_tick[3];
    eq_tick[3] = eq_tick[2];
    eq_tick[2] = eq_tick[1];
    eq_tick[1] = tick;

    // Latched words, the word two cycles behind its register
    // A period counts only when the sequencer regulated in every cycle of it
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (tick) begin
        eq_snap[ch] = eq_sample[ch];
        eq_used[ch] = eq_seen[ch] && active[ch] && !eq_disturbed;
        eq_seen[ch] = latched[ch] && active[ch];
      end else begin
        eq_seen[ch] = (eq_seen[ch] || latched[ch]) && active[ch];
      end
      if (latched[ch]) eq_sample[ch] = eq_word[2];
    end
    if (tick) eq_disturbed = !settled;
    else if (!settled) eq_disturbed = 1'b1;
    eq_word[2] = eq_word[1];
    eq_word[1] = eq_word[0];
    if (valid) eq_word[0] = word;
  endfunction

  function automatic int spec_on_max();
    int min_off_eff;
    min_off_eff = (spec_min_off > spec_dead) ? spec_min_off : spec_dead;
    return spec_period - 2 * spec_dead - min_off_eff - 2;
  endfunction

  function automatic int limit_to(int on, int min_on, int on_max);
    if (on == 0) return 0;
    if (on < min_on) on = min_on;
    if (on > on_max) on = on_max;
    return on;
  endfunction

  function automatic int spec_limit(int on);
    return limit_to(on, spec_min_on, spec_on_max());
  endfunction

  function automatic bit allowed_now(int ch);
    return (role_q[ch] == ROLE_ACTIVE || role_q[ch] == ROLE_JOINING ||
            role_q[ch] == ROLE_SHED) && ready_q[ch] && bias_q[ch] && bias_prev[ch] && own_q;
  endfunction

  // Width of a finished pulse against the duty that was in force
  function automatic void check_pulse(int ch, pulse_t p);
    int idx;
    int d;
    int base;
    int sum;
    int expect_low;
    int expect_high;
    int min_on;
    int on_max;
    if (check_level[ch] == CHECK_NONE) return;
    // The on-time comes from the duty register and limits three cycles
    // before the period start.
    idx = int'((p.rise - spec_dead - 4) % HIST);
    d = duty_hist[idx][ch];
    base = d >> 4;
    min_on = min_on_hist[idx];
    on_max = on_max_hist[idx];
    if (check_level[ch] == CHECK_EXACT) begin
      // Earlier starts of the channel gave no pulse, because their raw
      // on-time was 0, and each of them still moved the accumulator.
      while (quiet_start[ch].size() > 0 && quiet_start[ch][0] <= p.rise - spec_dead - 1) begin
        if (quiet_start[ch][0] < p.rise - spec_dead - 1) begin
          sd_acc[ch] = (sd_acc[ch] + (spec_dither ? (quiet_duty[ch][0] & 15) : 0)) & 15;
        end
        void'(quiet_start[ch].pop_front());
        void'(quiet_duty[ch].pop_front());
      end
      // A cut pulse still moved the accumulator at its period start.
      sum = sd_acc[ch] + (spec_dither ? (d & 15) : 0);
      sd_acc[ch] = sum & 15;
      expect_low = limit_to(base + (sum >> 4), min_on, on_max);
      expect_high = expect_low;
      if (p.exempt) return;
    end else begin
      if (p.exempt) return;
      expect_low  = limit_to(base, min_on, on_max);
      expect_high = limit_to(base + ((spec_dither && (d & 15) != 0) ? 1 : 0), min_on, on_max);
      if (expect_low == 0) expect_low = limit_to(1, min_on, on_max);
    end
    checked_pulses[ch]++;
    if (p.width < expect_low || p.width > expect_high) begin
      fail($sformatf(
           "ch%0d pulse at %0d is %0d counts, expected %0d..%0d (duty 0x%03h)",
           ch,
           p.rise,
           p.width,
           expect_low,
           expect_high,
           d
           ));
    end
  endfunction

  // Per-cycle snapshot and checks
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        model_duty[ch] = 0;
        model_next[ch] = 0;
        sd_acc[ch] = 0;
        quiet_start[ch].delete();
        quiet_duty[ch].delete();
      end
      equalize_clear();
      model_write = 0;
      model_clear = 0;
      bias_prev = '0;
      cut_prev = '1;
    end else begin
      int idx;
      idx = int'(cycle % HIST);

      on_max_hist[idx] = spec_on_max();
      min_on_hist[idx] = spec_min_on;
      skip_hist[idx] = pm_ctrl.skip_mode;

      // Duty registers
      // Cleared while run is low unless a claim is pending, written from an
      // update otherwise
      if (model_clear) begin
        for (int ch = 0; ch < NUM_CH; ch++) model_duty[ch] = 0;
      end else if (model_write) begin
        for (int ch = 0; ch < NUM_CH; ch++) model_duty[ch] = model_next[ch];
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        duty_hist[idx][ch] = model_duty[ch];
        if (int'(chan_duty[ch]) != model_duty[ch] && duty_watch) begin
          duty_diff_last = cycle;
          if (int'(chan_duty[ch]) - model_duty[ch] > duty_diff_max) begin
            duty_diff_max = int'(chan_duty[ch]) - model_duty[ch];
          end
          if (model_duty[ch] - int'(chan_duty[ch]) > duty_diff_max) begin
            duty_diff_max = model_duty[ch] - int'(chan_duty[ch]);
          end
        end else if (int'(chan_duty[ch]) != model_duty[ch]) begin
          fail($sformatf(
               "ch%0d duty register 0x%03h, expected 0x%03h", ch, chan_duty[ch], model_duty[ch]));
        end
      end
      model_write = duty_s6.valid;
      model_clear = !seq.run && !xs_ctrl.pending;
      if (duty_s6.valid) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          model_next[ch] = mix(
            int'(duty_s6.duty),
            int'(trim[ch]) + eq_corr[ch],
            role_q[ch],
            pm_ctrl.join_valid,
            int'(pm_ctrl.join_duty)
          );
        end
      end
      if (period_tick) begin
        tick_cycles.push_back(cycle);
        tick_fire.push_back(pm_ctrl.skip_fire);
      end
      word_hist[idx] = eq_word[0];
      equalize_clock(duty_s6.valid, int'(duty_s6.duty), period_tick, u_dut.chan_latched,
                     seq.run && !seq.ramping && !seq.hold);
      if (tmr_err) tmr_err_seen++;

      // Period starts with the channel switching in linear mode, each with
      // the word three cycles before it
      for (int ch = 0; ch < NUM_CH; ch++) begin
        bit counts;
        int back;
        back = int'((cycle + HIST - 2) % HIST);
        counts = (role_q[ch] == ROLE_ACTIVE || role_q[ch] == ROLE_JOINING) && seq.run;
        counts = counts && allowed_now(ch) && !prot.shutdown && !skip_hist[back];
        if (check_level[ch] != CHECK_EXACT) begin
          quiet_start[ch].delete();
          quiet_duty[ch].delete();
        end else if (chan_start[ch] && counts) begin
          quiet_start[ch].push_back(cycle + 1);
          quiet_duty[ch].push_back(duty_hist[back][ch]);
        end
      end

      // Pins
      for (int ch = 0; ch < NUM_CH; ch++) begin
        bit allowed;
        int prior_count;
        allowed = allowed_now(ch);
        if (stage_pwm_en[ch] && !allowed) begin
          fail($sformatf("ch%0d driven while its role, ready, bias or ownership forbids it", ch));
        end
        level_hist[idx][ch] = !stage_pwm_en[ch] ? LEVEL_TRI : (stage_pwm[ch] ? LEVEL_HIGH : LEVEL_LOW);
        prior_count = monitor[ch].pulses.size();
        monitor[ch].sample(cycle, stage_pwm[ch], stage_pwm_en[ch], cut_prev[ch] || !allowed);
        if (monitor[ch].pulses.size() > prior_count) begin
          check_pulse(ch, monitor[ch].pulses[$]);
        end
        cut_prev[ch] = prot.shutdown || neg_limit[ch] || !allowed;
      end
      if (trace_on && cycle >= trace_from && cycle <= trace_to) begin
        $display(
            "TRACE %0d ch%0d role %s role_q %s tick %0d pwm %0d en %0d duty 0x%03h model 0x%03h switching %0d acc %0d latched %0d",
            cycle, trace_ch, role[trace_ch].name(), role_q[trace_ch].name(), period_tick,
            stage_pwm[trace_ch], stage_pwm_en[trace_ch], chan_duty[trace_ch], model_duty[trace_ch],
            switching[trace_ch], sd_acc[trace_ch], u_dut.chan_latched[trace_ch]);
      end
      bias_prev = bias_q;
      cycle++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // Loop updates every 16 cycles
  always @(negedge clk) begin
    if (rst_n && loop_auto) begin
      duty_s6.valid <= 1'b0;
      loop_phase = (loop_phase + 1) % ADC_SAMPLE_CYCLES;
      if (loop_phase == 0) begin
        if (loop_random) loop_duty = rng.range(loop_low, loop_high);
        if (loop_pattern.size() > 0) begin
          loop_duty = loop_low + loop_pattern[loop_updates % loop_pattern.size()];
        end
        loop_updates++;
        duty_s6.valid <= 1'b1;
        duty_s6.duty  <= duty_t'(loop_duty);
      end
    end
  end

  // Stimulus helpers
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_config(int period, int dead, int min_on, int min_off, bit dither);
    cfg.period = count_t'(period);
    cfg.dead_time = 4'(dead);
    cfg.min_on = 6'(min_on);
    cfg.min_off = 6'(min_off);
    cfg.dither_en = dither;
    spec_period = (period < 96) ? 96 : period;
    spec_dead = dead;
    spec_min_on = min_on;
    spec_min_off = min_off;
    spec_dither = dither;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      monitor[ch].dead = dead;
      monitor[ch].min_on = min_on;
      monitor[ch].min_off = min_off;
    end
  endtask

  function automatic void count_roles();
    int n;
    n = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (role[ch] == ROLE_ACTIVE || role[ch] == ROLE_JOINING) n++;
    end
    n_active = 4'(n);
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    cycle = 0;
    loop_auto = 0;
    loop_random = 0;
    loop_phase = 0;
    loop_pattern.delete();
    loop_updates = 0;
    eq_corr_max = 0;
    duty_s6 = '0;
    for (int ch = 0; ch < NUM_CH; ch++) role[ch] = ROLE_OFF;
    bias_en = '0;
    n_active = '0;
    pm_ctrl = '0;
    trim = '0;
    oc_fast = '0;
    neg_limit = '0;
    izero = '0;
    trans = '0;
    prot = '0;
    seq = '0;
    ready = '0;
    own = 1'b0;
    xs_ctrl = '0;
    tick_cycles.delete();
    tick_fire.delete();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      monitor[ch].reset();
      check_level[ch] = CHECK_NONE;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // All channels powered and ready, the given mask ACTIVE and the rest SHED
  task automatic run_with(logic [NUM_CH-1:0] active_mask);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      role[ch] = active_mask[ch] ? ROLE_ACTIVE : ROLE_SHED;
    end
    bias_en = '1;
    ready = '1;
    own = 1'b1;
    seq.run = 1'b1;
    count_roles();
  endtask

  function automatic logic [NUM_CH-1:0] random_mask(int n);
    logic [NUM_CH-1:0] mask;
    mask = '0;
    while ($countones(mask) < n) mask[rng.range(0, NUM_CH-1)] = 1'b1;
    return mask;
  endfunction

  // Offsets at the pins: mean turn-on of each switching channel after the
  // first one, over 32 periods, against k * PERIOD / N
  task automatic measure_offsets(logic [NUM_CH-1:0] mask, longint from_cycle, string label);
    int order[$];
    longint ref_rises[$];
    int n;
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) order.push_back(ch);
    n = order.size();
    foreach (monitor[order[0]].pulses[i]) begin
      if (monitor[order[0]].pulses[i].rise >= from_cycle) begin
        ref_rises.push_back(monitor[order[0]].pulses[i].rise);
      end
    end
    if (ref_rises.size() < 34) begin
      fail($sformatf("%s: only %0d reference pulses", label, ref_rises.size()));
      return;
    end
    for (int k = 1; k < n; k++) begin
      int ch;
      int used;
      longint total;
      real mean;
      real expected;
      ch = order[k];
      used = 0;
      total = 0;
      foreach (monitor[ch].pulses[i]) begin
        longint rise;
        longint base;
        rise = monitor[ch].pulses[i].rise;
        if (used < 32 && rise >= ref_rises[0] && rise < ref_rises[$]) begin
          base = ref_rises[0];
          foreach (ref_rises[j]) if (ref_rises[j] <= rise) base = ref_rises[j];
          total += rise - base;
          used++;
        end
      end
      expected = real'(k) * real'(spec_period) / real'(n);
      mean = (used > 0) ? real'(total) / real'(used) : -1.0;
      $display(
          "%s N=%0d position %0d (ch%0d): mean offset %0.4f counts, expected %0.4f, error %0.4f",
          label, n, k, ch, mean, expected, mean - expected);
      if (used < 32) begin
        fail($sformatf("%s: ch%0d gave only %0d pulses", label, ch, used));
      end else if (mean - expected > 1.0 / 16.0 || expected - mean > 1.0 / 16.0) begin
        fail($sformatf(
             "%s: ch%0d offset %0.4f is more than 1/16 count from %0.4f", label, ch, mean, expected
             ));
      end
    end
  endtask

  function automatic void print_bounds();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (monitor[ch].pulses.size() > 0) begin
        $display(
            "ch%0d: %0d pulses, %0d width-checked, shortest high %0d, shortest gap %0d, dead before %0d, dead after %0d",
            ch, monitor[ch].pulses.size(), checked_pulses[ch], monitor[ch].min_width,
            monitor[ch].min_gap, monitor[ch].min_lead, monitor[ch].min_trail);
      end
    end
  endfunction

  `include "tk_dpwm_tb_tests.svh"

  initial begin
    rst_n = 1'b0;
    failures = 0;
    tmr_err_seen = 0;
    duty_watch = 0;
    cfg = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "width";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      monitor[ch] = new(ch);
      checked_pulses[ch] = 0;
    end
    $display("DPWM unit test %s, NUM_CH %0d, seed %0d", test_name, NUM_CH, seed);

    case (test_name)
      "width": test_width();
      "offsets": test_offsets();
      "n_change": test_n_change();
      "duty_phase": test_duty_phase();
      "low_duty": test_low_duty();
      "roles": test_roles();
      "overrides": test_overrides();
      "cuts": test_cuts();
      "half_step": test_half_step();
      "gate_edges": test_gate_edges();
      "example": test_example();
      "first_start": test_first_start();
      "reset": test_reset();
      "restart": test_restart();
      "first_wait": test_first_wait();
      "skip": begin
        diode_watch = 1;
        test_skip();
      end
      "upset_counter": test_upset_counter();
      "upset_table": test_upset_table();
      "upset_mixer": test_upset_mixer();
      "upset_place": test_upset_place();
      "equalize": test_equalize();
      "xs": test_xs();
      "stop_cancel": test_stop_cancel();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    for (int ch = 0; ch < NUM_CH; ch++) failures += monitor[ch].errors;
    print_bounds();
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", failures);
      $fatal(1, "%0d errors", failures);
    end
    $finish;
  end

endmodule
