// Unit testbench for the current balance front end
`timescale 1ns / 1ps

module tb_balance;
  import tk_pkg::*;

  parameter int unsigned NUM_CH = LARGE_NUM_CH;

  localparam int unsigned PERIOD = 192;
  localparam int unsigned SAMPLE_CYCLES = 16;
  localparam int unsigned TEMP_CYCLES = 80;
  localparam int unsigned WATCHDOG = 600000;

  // Plant for the closed-loop trim test, 220 nH per phase
  localparam real DUTY_LSB_V = 5.0 / (192.0 * 16.0);
  localparam int unsigned CLOSED_PERIODS = 1000;

  real r_phase = 2.0e-3;
  real gain_lsb;
  real alpha;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  cfg_balance_t cfg;
  logic [NUM_CH-1:0] isense_valid;
  isense_t [NUM_CH-1:0] isense;
  logic [NUM_CH-1:0] temp_valid;
  temp_t [NUM_CH-1:0] temp;
  role_e [NUM_CH-1:0] role;
  logic period_tick;
  logic [NUM_CH-1:0] pwm;
  logic [NUM_CH-1:0] pwm_en;
  duty_t [NUM_CH-1:0] chan_duty;
  seq_ctrl_t seq_ctrl;
  pm_dpwm_t pm_ctrl;
  trans_ctrl_t trans_ctrl;

  isense_t [NUM_CH-1:0] iavg;
  itot_t itotal;
  temp_t [NUM_CH-1:0] temp_out;
  trim_t [NUM_CH-1:0] trim;
  logic [NUM_CH-1:0] oc_fast;
  logic [NUM_CH-1:0] neg_limit;
  logic [NUM_CH-1:0] izero;
  logic [NUM_CH-1:0] phase_fault;
  fault_event_t [NUM_CH-1:0] prot_event;
  logic gate_en;
  logic tmr_err;
  xs_ctrl_t xs_ctrl;
  xs_mirror_t xs_mirror;
  trim_t [MAX_CH-1:0] xs_trim;

  tk_balance #(
      .NUM_CH(NUM_CH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bal_cfg(cfg),
      .stage_isense_valid(isense_valid),
      .stage_isense(isense),
      .stage_temp_valid(temp_valid),
      .stage_temp(temp),
      .pm_all_role(role),
      .dpwm_all_period_tick(period_tick),
      .stage_pwm(pwm),
      .stage_pwm_en(pwm_en),
      .dpwm_all_chan_duty(chan_duty),
      .seq_all_ctrl(seq_ctrl),
      .pm_dpwm_ctrl(pm_ctrl),
      .trans_all_ctrl(trans_ctrl),
      .xs_all_ctrl(xs_ctrl),
      .xs_all_mirror(xs_mirror),
      .bal_all_iavg(iavg),
      .bal_all_itotal(itotal),
      .bal_all_temp(temp_out),
      .bal_dpwm_trim(trim),
      .bal_xs_trim(xs_trim),
      .bal_dpwm_oc_fast(oc_fast),
      .bal_dpwm_neg_limit(neg_limit),
      .bal_dpwm_izero(izero),
      .bal_pm_phase_fault(phase_fault),
      .bal_prot_event(prot_event),
      .bal_gate_en(gate_en),
      .bal_scrub_tmr_err(tmr_err)
  );

  always #6.25 clk = ~clk;

  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  assign period_tick = rst_n && ((cycle % PERIOD) == PERIOD - 1);

  // Stage model: phase currents in LSB, with noise
  real current[NUM_CH];
  real noise_lsb = 0.0;
  logic plant_closed = 1'b0;
  real mismatch[NUM_CH];
  real load_lsb = 0.0;
  int force_sample[NUM_CH];
  logic [NUM_CH-1:0] force_en;
  logic stagger = 1'b0;
  int unsigned stagger_shift = 0;

  function automatic real noise(input real sigma);
    real sum;
    sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom_range(0, 10000)) / 10000.0;
    return (sum - 6.0) * sigma;
  endfunction

  function automatic isense_t quantize(input real value);
    int rounded;
    rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (rounded > 511) rounded = 511;
    if (rounded < -512) rounded = -512;
    return isense_t'(rounded);
  endfunction

  // Samples and the reference model, in one process so the order is fixed
  real model_avg[NUM_CH];
  real model_sum[NUM_CH];
  real model_share[NUM_CH];
  real model_trim[NUM_CH];
  bit model_unsettled = 1'b1;
  int unsigned model_fast_count = 0;
  int unsigned sample_count = 0;
  int unsigned gate_cycles = 0;
  int unsigned live_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // Period sums of switching channels, a sample in the tick cycle included
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!(role[ch] inside {ROLE_JOINING, ROLE_ACTIVE})) begin
          model_sum[ch] = 0.0;
        end else if (isense_valid[ch]) begin
          model_sum[ch] += real'($signed(isense[ch]));
        end
      end

      // A period teaches the trims only if the rail regulated in every cycle,
      // and the first 128 such periods after run rises at twice the gain
      if (!(seq_ctrl.run && !seq_ctrl.ramping && !seq_ctrl.hold)) model_unsettled = 1'b1;
      if (!seq_ctrl.run) model_fast_count = 0;

      // Period decisions see the sums of the period that ends at the tick
      if (period_tick) begin
        real sum;
        int unsigned active;
        int unsigned trim_gain_shift;
        if (!model_unsettled && seq_ctrl.run) model_fast_count++;
        trim_gain_shift = (model_fast_count <= 128 && cfg.trim_shift != 0) ? cfg.trim_shift - 1 :
            cfg.trim_shift;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          model_share[ch] = model_sum[ch] / 16.0;
          model_sum[ch] = 0.0;
        end
        sum = 0.0;
        active = 0;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (role[ch] == ROLE_ACTIVE) begin
            sum += model_share[ch];
            active++;
          end
        end
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (cfg.trim_en && role[ch] == ROLE_ACTIVE) begin
            if (!model_unsettled) begin
              model_trim[ch] -= (real'(active) * model_share[ch] - sum) / real'(2 ** trim_gain_shift);
              if (model_trim[ch] > real'(cfg.trim_max)) model_trim[ch] = real'(cfg.trim_max);
              if (model_trim[ch] < -real'(cfg.trim_max)) model_trim[ch] = -real'(cfg.trim_max);
            end
          end else if (!cfg.trim_en || role[ch] != ROLE_WAKING) begin
            model_trim[ch] = 0.0;
          end
        end
        model_unsettled = 1'b0;
        if (plant_closed) begin
          real mean_trim;
          mean_trim = 0.0;
          for (int ch = 0; ch < NUM_CH; ch++) mean_trim += real'(trim[ch]);
          mean_trim /= real'(NUM_CH);
          for (int ch = 0; ch < NUM_CH; ch++) begin
            real target;
            target = load_lsb / real'(NUM_CH) + mismatch[ch] +
                gain_lsb * (real'(trim[ch]) - mean_trim);
            current[ch] += (target - current[ch]) * alpha;
          end
        end
      end
      if (isense_valid != '0) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          // A full-scale sample leaves the average alone
          if (role[ch] inside {ROLE_JOINING, ROLE_ACTIVE} && isense_valid[ch] &&
              !($signed(isense[ch]) inside {511, -512})) begin
            model_avg[ch] += (real'($signed(isense[ch])) - model_avg[ch]) /
                real'(2 ** cfg.avg_shift);
          end
        end
        sample_count++;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!(role[ch] inside {ROLE_JOINING, ROLE_ACTIVE})) model_avg[ch] = 0.0;
      end
      live_cycles++;
      if (gate_en) gate_cycles++;
    end
  end

  // Drive samples between edges
  always @(negedge clk) begin
    isense_valid <= '0;
    temp_valid   <= '0;
    if (rst_n && !stagger && (cycle % SAMPLE_CYCLES) == 3) begin
      isense_valid <= '1;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        isense[ch] <= force_en[ch] ? isense_t'(force_sample[ch]) :
            quantize(current[ch] + noise(noise_lsb));
      end
    end
    // Staggered stages, each in its own cycle of the 16
    if (rst_n && stagger) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if ((cycle % SAMPLE_CYCLES) == (3 + 2 * ch + stagger_shift) % SAMPLE_CYCLES) begin
          isense_valid[ch] <= 1'b1;
          isense[ch] <= quantize(current[ch] + noise(noise_lsb));
        end
      end
    end
    if (rst_n && (cycle % TEMP_CYCLES) == 7) begin
      temp_valid <= '1;
      for (int ch = 0; ch < NUM_CH; ch++) temp[ch] <= temp_t'(40 + 3 * ch + (cycle / 1000) % 5);
    end
  end

  // Checking
  int unsigned errors = 0;
  string test_name;

  task automatic fail(input string msg);
    errors++;
    $error("%0t %s: %s", $time, test_name, msg);
  endtask

  task automatic step(input int unsigned count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic wait_cycle_in_period(input int unsigned phase);
    do step(); while ((cycle % PERIOD) != phase);
  endtask

  task automatic wait_tick(input int unsigned count = 1);
    repeat (count) @(posedge clk iff period_tick);
    #1;
  endtask

  // itotal is the sum of the powered channels' averages, one cycle later. An
  // average over oc_phase_limit counts as the limit unless every ACTIVE
  // average is over it.
  isense_t [NUM_CH-1:0] iavg_d;
  role_e   [NUM_CH-1:0] role_d;
  int unsigned phase_limit_d;

  function automatic int expected_total(input isense_t [NUM_CH-1:0] averages,
                                        input role_e [NUM_CH-1:0] roles, input int limit);
    bit every_over;
    int sum;
    every_over = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (roles[ch] == ROLE_ACTIVE && int'($signed(averages[ch])) <= limit) every_over = 1'b0;
    end
    sum = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (roles[ch] inside {ROLE_WAKING, ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED}) begin
        if (int'($signed(averages[ch])) > limit && !every_over) begin
          sum += limit;
        end else begin
          sum += $signed(averages[ch]);
        end
      end
    end
    return sum;
  endfunction

  always @(posedge clk) begin
    iavg_d <= iavg;
    role_d <= role;
    phase_limit_d <= cfg.oc_phase_limit;
  end

  always @(negedge clk) begin
    if (rst_n && cycle > 4) begin
      int sum;
      sum = expected_total(iavg_d, role_d, int'(phase_limit_d));
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!cfg.trim_en || role[ch] != ROLE_ACTIVE) begin
          if (trim[ch] !== '0 && role_d[ch] != ROLE_ACTIVE && role[ch] == role_d[ch]) begin
            fail($sformatf("trim %0d on channel %0d that is not ACTIVE", trim[ch], ch));
          end
        end
      end
      if ($signed(itotal) !== sum) fail($sformatf("itotal %0d, expected %0d", itotal, sum));
    end
  end

  // Negative current events from the specification: a powered channel's
  // sample under -neg_limit raises one in the next cycle, unless one was
  // raised since the last tick. The tick cycle's own sample still belongs to
  // the period that ends there.
  logic [NUM_CH-1:0] neg_raised_model;
  logic [NUM_CH-1:0] neg_expected;
  isense_t [NUM_CH-1:0] neg_value_expected;
  logic neg_check = 1'b0;
  int unsigned neg_events = 0;
  int unsigned neg_tick_samples = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      neg_raised_model <= '0;
      neg_expected <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        logic fire;
        fire = isense_valid[ch] && (role[ch] inside {ROLE_WAKING, ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED}) &&
            (int'($signed(isense[ch])) < -int'(cfg.neg_limit)) && !neg_raised_model[ch];
        neg_expected[ch] <= fire;
        neg_value_expected[ch] <= isense[ch];
        if (fire && period_tick) neg_tick_samples++;
        neg_raised_model[ch] <= period_tick ? 1'b0 : (neg_raised_model[ch] || fire);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && neg_check) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        logic seen;
        seen = prot_event[ch].valid && (prot_event[ch].code == FLT_NEG_CURRENT);
        if (seen !== neg_expected[ch]) begin
          fail($sformatf(
               "channel %0d: NEG_CURRENT event %b, expected %b", ch, seen, neg_expected[ch]));
        end else if (seen) begin
          neg_events++;
          if (prot_event[ch].channel !== 4'(ch) || $signed(
                  prot_event[ch].value
              ) !== 16'($signed(
                  neg_value_expected[ch]
              ))) begin
            fail($sformatf("channel %0d: NEG_CURRENT event fields %p", ch, prot_event[ch]));
          end
        end
        if (phase_fault[ch])
          fail($sformatf("phase fault on channel %0d with negative current", ch));
      end
    end
  end

  task automatic set_defaults();
    cfg = '0;
    cfg.trim_en = 1'b1;
    cfg.avg_shift = 4'd3;
    cfg.trim_shift = 4'd6;
    cfg.trim_max = 8'd64;
    cfg.oc_phase_limit = 10'd280;
    cfg.oc_persist = 8'd8;
    cfg.neg_limit = 10'd200;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      role[ch] = ROLE_ACTIVE;
      current[ch] = 0.0;
      mismatch[ch] = 0.0;
      model_avg[ch] = 0.0;
      model_sum[ch] = 0.0;
      model_share[ch] = 0.0;
      model_trim[ch] = 0.0;
      force_sample[ch] = 0;
    end
    force_en = '0;
    pwm = '0;
    pwm_en = '0;
    chan_duty = '0;
    seq_ctrl = '0;
    seq_ctrl.run = 1'b1;
    pm_ctrl = '0;
    trans_ctrl = '0;
    xs_ctrl = '0;
    xs_mirror = '0;
  endtask

  task automatic compare_averages(input string tag, input real tolerance);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real diff;
      diff = real'($signed(iavg[ch])) - model_avg[ch];
      if (diff > tolerance || diff < -tolerance) begin
        fail(
            $sformatf(
            "%s: average of channel %0d is %0d, model %f", tag, ch, $signed(iavg[ch]), model_avg[ch]
            ));
      end
    end
  endtask

  task automatic compare_trims(input string tag, input real tolerance);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real diff;
      diff = real'($signed(trim[ch])) - ((cfg.trim_en && role[ch] == ROLE_ACTIVE) ? model_trim[ch] : 0.0);
      if (diff > tolerance || diff < -tolerance) begin
        fail($sformatf(
             "%s: trim of channel %0d is %0d, model %f", tag, ch, $signed(trim[ch]), model_trim[ch]
             ));
      end
    end
  endtask

  // Scenarios
  task automatic test_average();
    noise_lsb = 3.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 40.0 + 25.0 * ch;
    for (int shift = 0; shift <= 6; shift += 3) begin
      cfg.avg_shift = 4'(shift);
      for (int i = 0; i < 40 * (1 << shift); i++) begin
        @(posedge clk iff isense_valid != '0);
        #1;
        step(3);
        compare_averages($sformatf("avg_shift %0d", shift), 1.0);
      end
    end

    // A step is followed with the programmed time constant
    cfg.avg_shift = 4'd4;
    noise_lsb = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = -100.0 + 10.0 * ch;
    repeat (200) begin
      @(posedge clk iff isense_valid != '0);
      step(3);
      compare_averages("step", 1.0);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if ($signed(iavg[ch]) != -100 + 10 * ch) fail("average did not settle on a constant input");
    end

    // Temperatures follow the latest sample
    @(posedge clk iff temp_valid != '0);
    step(2);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (temp_out[ch] !== temp[ch]) fail($sformatf("temperature of channel %0d", ch));
    end
  endtask

  // Averages bit for bit against the formula of the specification, with 10
  // fractional bits, the step rounded half up and the output rounded half up
  task automatic test_average_exact();
    int shifts[4] = '{2, 3, 4, 6};
    longint exact[NUM_CH];
    int mismatches;
    noise_lsb = 6.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = -60.0 + 37.0 * ch;

    // A shift of zero loads the sample, which lines the model up with the design
    cfg.avg_shift = 4'd0;
    @(posedge clk iff isense_valid != '0);
    for (int ch = 0; ch < NUM_CH; ch++) exact[ch] = longint'($signed(isense[ch])) * 1024;
    step(6);

    mismatches = 0;
    foreach (shifts[i]) begin
      cfg.avg_shift = 4'(shifts[i]);
      for (int n = 0; n < 1500; n++) begin
        @(posedge clk iff isense_valid != '0);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          longint diff;
          diff = longint'($signed(isense[ch])) * 1024 - exact[ch];
          exact[ch] += (diff + (longint'(1) << (shifts[i] - 1))) >>> shifts[i];
        end
        if (n % 100 == 0) begin
          for (int ch = 0; ch < NUM_CH; ch++) current[ch] = -150.0 + 300.0 * real'($urandom_range(0, 10000)) / 10000.0;
        end
        step(6);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          longint expected;
          expected = (exact[ch] + 512) >>> 10;
          if (expected > 511) expected = 511;
          if (longint'($signed(iavg[ch])) != expected && mismatches < 10) begin
            mismatches++;
            fail($sformatf("avg_shift %0d sample %0d: average of channel %0d is %0d, expected %0d",
                           shifts[i], n, ch, $signed(iavg[ch]), expected));
          end
        end
      end
    end
  endtask

  task automatic test_trim_open();
    // Fixed unequal currents, the integrator against the double model
    noise_lsb = 2.0;
    cfg.trim_shift = 4'd8;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 100.0 + 6.0 * ch;
    if (NUM_CH > 3) role[NUM_CH-1] = ROLE_SHED;
    wait_tick(2);
    step(8);

    // Both integrators start from zero, so the bound only has to cover the
    // output rounding and the rounding of 60 steps
    cfg.trim_en = 1'b0;
    wait_tick();
    step(8);
    cfg.trim_en = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) model_trim[ch] = 0.0;
    for (int p = 0; p < 60; p++) begin
      wait_tick();
      step(8);
      compare_trims($sformatf("period %0d", p), 1.0);
    end
    if ($signed(trim[0]) <= 0 || $signed(trim[NUM_CH-2]) >= 0) fail("trim signs");

    // A ramp, or a single cycle of it in a period, holds the trims
    begin
      trim_t held[NUM_CH];
      for (int ch = 0; ch < NUM_CH; ch++) held[ch] = trim[ch];
      seq_ctrl.ramping = 1'b1;
      for (int p = 0; p < 20; p++) begin
        wait_tick();
        step(8);
        compare_trims($sformatf("ramp period %0d", p), 1.0);
      end
      seq_ctrl.ramping = 1'b0;
      for (int p = 0; p < 6; p++) begin
        wait_cycle_in_period($urandom_range(PERIOD - 1, 9));
        seq_ctrl.run = 1'b0;
        step();
        seq_ctrl.run = 1'b1;
        wait_tick();
        step(8);
        compare_trims($sformatf("period %0d with a cycle of run low", p), 1.0);
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (role[ch] == ROLE_ACTIVE && trim[ch] !== held[ch]) begin
          fail($sformatf("trim of channel %0d moved from %0d to %0d while not regulating", ch,
                         $signed(held[ch]), $signed(trim[ch])));
        end
      end
      wait_tick();
      step(8);
      compare_trims("after the ramp", 1.0);
    end

    // Clamp at trim_max
    cfg.trim_shift = 4'd2;
    wait_tick(40);
    step(8);
    if ($signed(trim[0]) != cfg.trim_max) fail($sformatf("trim %0d not clamped", trim[0]));

    // Trims drop to zero when disabled and start from zero again
    cfg.trim_en = 1'b0;
    step(2);
    if (trim != '0) fail("trims with trim_en low");
    step(2);
    cfg.trim_en = 1'b1;
    cfg.trim_shift = 4'd8;
    for (int ch = 0; ch < NUM_CH; ch++) model_trim[ch] = 0.0;
    for (int p = 0; p < 4; p++) begin
      wait_tick();
      step(8);
      compare_trims("restart", 1.0);
    end
  endtask

  task automatic test_trim_closed(input int unsigned trim_shift);
    real spread_start;
    real spread_end;
    real mean;
    noise_lsb = 3.0;
    load_lsb  = 160.0 * NUM_CH;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      mismatch[ch] = (ch % 2 == 0) ? 24.0 : -24.0;
      current[ch]  = load_lsb / NUM_CH + mismatch[ch];
    end
    spread_start = 24.0 / 160.0;
    gain_lsb = DUTY_LSB_V / r_phase / 0.05;
    alpha = 192.0 * 12.5e-9 * r_phase / 220.0e-9;
    $display("plant %0.1f mOhm per phase, trim_shift %0d", r_phase * 1.0e3, trim_shift);
    cfg.trim_shift = 4'(trim_shift);
    plant_closed   = 1'b1;
    wait_tick(CLOSED_PERIODS);
    step(8);
    mean = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) mean += real'($signed(iavg[ch]));
    mean /= real'(NUM_CH);
    spread_end = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real dev;
      dev = (real'($signed(iavg[ch])) - mean) / mean;
      if (dev < 0.0) dev = -dev;
      if (dev > spread_end) spread_end = dev;
    end
    $display("share spread %0.2f %% at start, %0.2f %% after %0d periods", 100.0 * spread_start,
             100.0 * spread_end, CLOSED_PERIODS);
    if (spread_end > 0.10) fail("shares not within 10 % of the average");
    if (spread_end > spread_start / 2.0) fail("trims did not halve the spread");
  endtask

  task automatic test_overcurrent();
    int unsigned fire_tick;
    int unsigned over_ch;
    over_ch   = 1;
    noise_lsb = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 100.0;
    wait_tick();

    // Level flag a cycle after the sample
    current[over_ch] = real'(cfg.oc_phase_limit) + 5.0;
    @(posedge clk iff isense_valid != '0);
    #1;
    if (!oc_fast[over_ch] || oc_fast[0]) fail("oc_fast level");

    // A quiet period in between restarts the count
    wait_tick(cfg.oc_persist - 2);
    current[over_ch] = 100.0;
    wait_tick(2);
    current[over_ch] = real'(cfg.oc_phase_limit) + 5.0;
    fire_tick = 0;
    for (int t = 1; t <= cfg.oc_persist + 2; t++) begin
      @(posedge clk iff period_tick);
      #1;
      if (phase_fault[over_ch]) begin
        fire_tick = t;
        if (!prot_event[over_ch].valid || prot_event[over_ch].code != FLT_OC_PHASE ||
            prot_event[over_ch].channel != 4'(over_ch) ||
            $signed(
                prot_event[over_ch].value
            ) != cfg.oc_phase_limit + 5) begin
          fail("OC_PHASE event fields");
        end
        break;
      end
      if (phase_fault != '0) fail("fault on the wrong channel");
    end
    if (fire_tick != cfg.oc_persist) begin
      fail($sformatf("phase fault after %0d periods, expected %0d", fire_tick, cfg.oc_persist));
    end
    step();
    if (phase_fault != '0) fail("phase fault longer than a pulse");

    // Ripple peaks over the limit, with samples under it in every period, never fault
    begin
      int unsigned over_cycles;
      current[over_ch] = real'(cfg.oc_phase_limit) - 8.0;
      noise_lsb = 30.0;
      over_cycles = 0;
      wait_tick();
      repeat (3 * cfg.oc_persist * PERIOD) begin
        @(posedge clk);
        #1;
        if (phase_fault[over_ch]) fail("phase fault on ripple peaks");
        if (oc_fast[over_ch]) over_cycles++;
      end
      if (over_cycles == 0) fail("no sample over the limit in the ripple case");
      noise_lsb = 0.0;
      current[over_ch] = 100.0;
    end

    // A sensor pinned at 511 counts, so its phase is retired with the
    // stuck detector off
    wait_tick();
    force_sample[over_ch] = 511;
    force_en[over_ch] = 1'b1;
    fire_tick = 0;
    for (int t = 1; t <= cfg.oc_persist + 2; t++) begin
      @(posedge clk iff period_tick);
      #1;
      if (phase_fault[over_ch]) begin
        fire_tick = t;
        if (!prot_event[over_ch].valid || prot_event[over_ch].code != FLT_OC_PHASE ||
            $signed(prot_event[over_ch].value) != 511) begin
          fail($sformatf("OC_PHASE event of a pinned sensor %p", prot_event[over_ch]));
        end
        break;
      end
      if (phase_fault != '0) fail("fault on the wrong channel");
    end
    if (fire_tick != cfg.oc_persist) begin
      fail($sformatf("pinned sensor faulted after %0d periods, expected %0d", fire_tick,
                     cfg.oc_persist));
    end

    // Pinned at -512 it is no overcurrent
    force_sample[over_ch] = -512;
    wait_tick();
    repeat (3 * cfg.oc_persist * PERIOD) begin
      @(posedge clk);
      #1;
      if (phase_fault[over_ch]) fail("OC_PHASE fault on a sensor pinned at -512");
      if (dut.g_persist[1].count_q != '0) fail("persistence counted samples of -512");
    end
    force_en[over_ch] = 1'b0;
    wait_tick();

    // Not counted on an unpowered channel
    role[over_ch] = ROLE_RETIRED;
    wait_tick(cfg.oc_persist + 2);
    if (dut.g_persist[1].count_q != '0) fail("persistence counted on a retired channel");

    // Negative limit and zero crossing
    current[2] = -real'(cfg.neg_limit) - 1.0;
    current[3] = 0.0;
    @(posedge clk iff isense_valid != '0);
    #1;
    if (!neg_limit[2] || !izero[2] || neg_limit[3] || !izero[3] || izero[0] || neg_limit[0]) begin
      fail("negative limit and izero flags");
    end
    current[2] = -real'(cfg.neg_limit);
    @(posedge clk iff isense_valid != '0);
    #1;
    if (neg_limit[2]) fail("negative limit at exactly the limit");
  endtask

  // A full-scale sample cuts the channel through the negative limit flag,
  // whatever the limits, and never raises a negative current event by itself
  task automatic test_full_scale_cut();
    noise_lsb = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 100.0;
    step(64);
    neg_check = 1'b1;

    // Pinned high with the phase limit off, so only the cut can act
    cfg.oc_phase_limit = 10'd511;
    force_sample[0] = 511;
    force_en[0] = 1'b1;
    @(posedge clk iff isense_valid[0]);
    step();
    if (!neg_limit[0] || oc_fast[0] || izero[0]) fail("sample of 511 without the cut");
    if (neg_limit[1]) fail("cut on a healthy channel");

    // With the phase limit on, the cut comes with oc_fast
    cfg.oc_phase_limit = 10'd280;
    @(posedge clk iff isense_valid[0]);
    step();
    if (!neg_limit[0] || !oc_fast[0]) fail("sample of 511 without the cut and oc_fast");

    // Pinned low, with -512 above -neg_limit
    cfg.neg_limit = 10'd600;
    force_sample[0] = -512;
    @(posedge clk iff isense_valid[0]);
    step();
    if (!neg_limit[0] || !izero[0]) fail("sample of -512 without the cut");

    // Just inside full scale there is no cut
    force_sample[0] = 510;
    @(posedge clk iff isense_valid[0]);
    step();
    if (neg_limit[0]) fail("cut on a sample of 510");
    force_sample[0] = -511;
    @(posedge clk iff isense_valid[0]);
    step();
    if (neg_limit[0]) fail("cut on a sample of -511 with neg_limit 600");
    force_en[0] = 1'b0;
    @(posedge clk iff isense_valid[0]);
    step();
    if (neg_limit[0]) fail("cut after the sensor recovered");
  endtask

  // A full-scale sample leaves the average and the total where they were,
  // and the samples below full scale still move them
  task automatic test_full_scale_total();
    isense_t held;
    itot_t total_before;
    noise_lsb = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 160.0;
    step(64 * SAMPLE_CYCLES);
    compare_averages("settled", 1.0);
    held = iavg[0];
    total_before = itotal;

    // Pinned sensor
    force_sample[0] = 511;
    force_en[0] = 1'b1;
    repeat (40) begin
      @(posedge clk iff isense_valid[0]);
      step(3);
      compare_averages("pinned at 511", 1.0);
      if (iavg[0] !== held || itotal !== total_before) begin
        fail($sformatf("pinned at 511: average %0d and total %0d, expected %0d and %0d",
                       $signed(iavg[0]), $signed(itotal), $signed(held), $signed(total_before)));
      end
    end
    force_sample[0] = -512;
    repeat (40) begin
      @(posedge clk iff isense_valid[0]);
      step(3);
      if (iavg[0] !== held) fail($sformatf("pinned at -512: average %0d", $signed(iavg[0])));
    end
    force_en[0] = 1'b0;

    // Every phase ramping into full scale, cut there and held just below it,
    // as in a short of the output
    for (int n = 0; n < 40; n++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        current[ch] = (n < 6) ? 160.0 + 90.0 * real'(n + 1) : 480.0 - real'(n % 3) * 20.0;
      end
      @(posedge clk iff isense_valid[0]);
      step(3);
      compare_averages($sformatf("rail sample %0d", n), 1.0);
    end
    if ($signed(itotal) < 400 * NUM_CH) begin
      fail($sformatf("total %0d after the rail held below full scale", $signed(itotal)));
    end
  endtask

  // A sensor stuck between oc_phase_limit and full scale moves its average,
  // and the total takes that average at the limit while another ACTIVE
  // average is under it. Over every ACTIVE phase the total follows again.
  task automatic wait_settled(input int unsigned samples);
    repeat (samples) begin
      @(posedge clk iff isense_valid[0]);
      step(3);
      compare_averages("settling", 1.0);
    end
  endtask

  task automatic check_total(input string tag, input int expected);
    if ($signed(itotal) != expected) begin
      fail($sformatf("%s: total %0d, expected %0d", tag, $signed(itotal), expected));
    end
  endtask

  task automatic test_phase_limit_total();
    int stuck_values[3] = '{281, 400, 510};
    int limit;
    noise_lsb = 0.0;
    limit = int'(cfg.oc_phase_limit);
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 160.0;
    wait_settled(64);
    check_total("healthy", 160 * NUM_CH);

    // One sensor stuck over the limit, the others at their share
    foreach (stuck_values[i]) begin
      force_sample[0] = stuck_values[i];
      force_en[0] = 1'b1;
      wait_settled(64);
      if ($signed(iavg[0]) != stuck_values[i]) begin
        fail($sformatf("stuck at %0d: average %0d", stuck_values[i], $signed(iavg[0])));
      end
      check_total($sformatf("stuck at %0d", stuck_values[i]), limit + 160 * (NUM_CH - 1));
    end

    // A SHED channel does not lift the clip, an ACTIVE one under the limit does
    current[NUM_CH-1] = 0.0;
    role[NUM_CH-1] = ROLE_SHED;
    for (int ch = 1; ch < NUM_CH - 1; ch++) current[ch] = 400.0;
    force_sample[0] = 400;
    wait_settled(64);
    check_total("every ACTIVE phase over", 400 * (NUM_CH - 1));
    role[NUM_CH-1] = ROLE_ACTIVE;
    wait_settled(64);
    check_total("one ACTIVE phase under", limit * (NUM_CH - 1));
    force_en[0] = 1'b0;

    // Rail overcurrent over every phase, and a rail overload under the limit
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 400.0;
    wait_settled(64);
    check_total("rail over the limit", 400 * NUM_CH);
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = real'(limit - 10);
    wait_settled(64);
    check_total("rail under the limit", (limit - 10) * NUM_CH);

    // A limit of 511 or more never clips
    cfg.oc_phase_limit = 10'd511;
    current[0] = 500.0;
    wait_settled(64);
    check_total("limit 511", 500 + (limit - 10) * (NUM_CH - 1));
  endtask

  task automatic test_upset();
    // An upset count copy is masked and the fault time is unchanged
    noise_lsb = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 100.0;
    wait_tick();
    current[0] = real'(cfg.oc_phase_limit) + 20.0;
    force dut.g_persist[0].u_persist.copy0_q = 10'h0ff;
    step();
    release dut.g_persist[0].u_persist.copy0_q;
    if (phase_fault[0]) fail("upset fired a fault");
    if (!tmr_err) fail("tmr error not reported");
    begin
      int unsigned ticks;
      ticks = 0;
      while (!phase_fault[0] && ticks < 20) begin
        @(posedge clk);
        if (period_tick) ticks++;
        #1;
      end
      if (ticks != cfg.oc_persist) fail($sformatf("fault after %0d ticks with an upset", ticks));
    end

    // An upset copy of the phase fault register retires nothing
    current[0] = 100.0;
    wait_tick(2);
    step(8);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      force dut.u_phase_fault.copy2_q = NUM_CH'(1) << ch;
      step();
      release dut.u_phase_fault.copy2_q;
      if (phase_fault != '0) fail("phase fault from an upset copy");
      if (!tmr_err) fail("phase fault upset not reported");
      step(3);
    end

    // An upset copy of the NEG_CURRENT flags drops no event, checked every
    // cycle against the model
    current[0] = 100.0;
    current[1] = -real'(cfg.neg_limit) - 1.0;
    wait_tick();
    neg_check  = 1'b1;
    neg_events = 0;
    for (int n = 0; n < 6; n++) begin
      wait_cycle_in_period(2 + 29 * n);
      force dut.u_neg_raised.copy1_q = '1;
      step();
      release dut.u_neg_raised.copy1_q;
      if (!tmr_err) fail("NEG_CURRENT flag upset not reported");
      wait_tick();
    end
    neg_check = 1'b0;
    if (neg_events < 5) fail($sformatf("%0d NEG_CURRENT events in 6 periods", neg_events));
    current[1] = 100.0;
  endtask

  task automatic test_gate();
    // One powered channel at light load keeps the gate mostly off
    for (int ch = 1; ch < NUM_CH; ch++) role[ch] = ROLE_RETIRED;
    noise_lsb  = 1.0;
    current[0] = 20.0;
    wait_tick();
    gate_cycles = 0;
    live_cycles = 0;
    wait_tick(20);
    $display("gate enabled in %0d of %0d cycles", gate_cycles, live_cycles);
    if (gate_cycles * 100 > live_cycles * 15) fail("gate enabled in more than 15 % of cycles");
    compare_averages("gated", 1.0);
  endtask

  task automatic test_gate_shed();
    // Light load with one ACTIVE phase, the others SHED and biased, stages
    // sampling in different cycles
    stagger = 1'b1;
    for (int ch = 1; ch < NUM_CH; ch++) role[ch] = ROLE_SHED;
    noise_lsb  = 1.0;
    current[0] = 20.0;
    for (int ch = 1; ch < NUM_CH; ch++) current[ch] = 0.0;
    wait_tick(2);
    gate_cycles = 0;
    live_cycles = 0;
    wait_tick(20);
    $display("gate enabled in %0d of %0d cycles", gate_cycles, live_cycles);
    if (gate_cycles * 100 > live_cycles * 15) fail("gate enabled in more than 15 % of cycles");
    step(8);
    if ($signed(itotal) < 19 || $signed(itotal) > 21) fail($sformatf("itotal %0d", itotal));
  endtask

  task automatic test_neg_current();
    int unsigned expected_floor;
    // Stages sample in cycles of their own, and channel 0 lands on the tick cycle
    stagger = 1'b1;
    stagger_shift = (PERIOD - 1 - 3) % SAMPLE_CYCLES;
    cfg.trim_en = 1'b0;
    noise_lsb = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 0.0;
    wait_tick();
    neg_check  = 1'b1;

    // Steady overshoot on channel 0 gives exactly one event per period, a
    // sample right at the limit gives none
    current[0] = -real'(cfg.neg_limit) - 1.0;
    current[1] = -real'(cfg.neg_limit);
    neg_events = 0;
    wait_tick(10);
    if (neg_events != 10) fail($sformatf("%0d events in 10 periods, expected 10", neg_events));

    // A limit of zero trips on any negative sample
    cfg.neg_limit = 10'd0;
    current[0] = 0.0;
    current[1] = -1.0;
    neg_events = 0;
    wait_tick(4);
    if (neg_events != 4) fail($sformatf("%0d events with a zero limit, expected 4", neg_events));

    // Channel 0 under the limit in the tick cycle and right after it: the
    // tick sample raises an event for the ending period, the next sample one
    // for the new period
    cfg.neg_limit = 10'd200;
    current[1] = 0.0;
    wait_tick();
    wait_cycle_in_period(PERIOD - 4);
    neg_events = 0;
    neg_tick_samples = 0;
    current[0] = -300.0;
    step(22);
    current[0] = 0.0;
    if (neg_events != 2 || neg_tick_samples != 1) begin
      fail($sformatf(
           "%0d events, %0d from the tick cycle, around one tick; expected 2 and 1",
           neg_events,
           neg_tick_samples
           ));
    end

    // Noise around the limit with roles changing, against the model
    noise_lsb = 40.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = -200.0 + 10.0 * (ch % 3);
    neg_events = 0;
    neg_tick_samples = 0;
    for (int p = 0; p < 120; p++) begin
      if (p % 3 == 0) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          case ($urandom_range(
              0, 5
          ))
            0: role[ch] = ROLE_SHED;
            1: role[ch] = ROLE_RETIRED;
            2: role[ch] = ROLE_SPARE;
            3: role[ch] = ROLE_JOINING;
            default: role[ch] = ROLE_ACTIVE;
          endcase
        end
      end
      wait_tick();
    end
    $display("%0d negative current events in the random part", neg_events);
    expected_floor = 120;
    if (neg_events < expected_floor) fail("too few events to mean anything");
    neg_check = 1'b0;
  endtask

  // Trims exported every cycle and loaded from the mirror at a takeover
  task automatic check_export(input string tag);
    for (int ch = 0; ch < MAX_CH; ch++) begin
      trim_t want;
      want = (ch < NUM_CH) ? trim[ch] : '0;
      if (xs_trim[ch] != want) begin
        fail($sformatf("%s: exported trim %0d of channel %0d, expected %0d", tag,
                       $signed(xs_trim[ch]), ch, $signed(want)));
      end
    end
  endtask

  task automatic xs_takeover(input bit resume_ok);
    xs_ctrl.takeover = 1'b1;
    xs_ctrl.resume_ok = resume_ok;
    step();
    xs_ctrl = '0;
  endtask

  task automatic test_xs_trim();
    int loaded[NUM_CH];
    noise_lsb = 2.0;
    cfg.trim_shift = 4'd8;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 100.0 + 6.0 * ch;
    for (int p = 0; p < 20; p++) begin
      wait_tick();
      step(8);
      check_export($sformatf("period %0d", p));
    end

    // Mirrored trims, one beyond trim_max and clamped, one on a SHED channel
    xs_mirror.set_valid = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      loaded[ch] = int'($urandom_range(120, 0)) - 60;
      if (ch == 1) loaded[ch] = 200;
      if (ch == 2) loaded[ch] = -300;
      xs_mirror.trim[ch] = trim_t'(loaded[ch]);
      if (loaded[ch] > int'(cfg.trim_max)) loaded[ch] = int'(cfg.trim_max);
      if (loaded[ch] < -int'(cfg.trim_max)) loaded[ch] = -int'(cfg.trim_max);
    end
    loaded[NUM_CH-1] = 0;

    // Without a valid image nothing is loaded
    wait_cycle_in_period(20);
    xs_takeover(1'b0);
    step(3);
    compare_trims("takeover without an image", 1.0);

    wait_cycle_in_period(20);
    role[NUM_CH-1] = ROLE_SHED;
    xs_takeover(1'b1);
    step(3);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if ($signed(trim[ch]) != loaded[ch]) begin
        fail($sformatf("trim of channel %0d is %0d after the load, expected %0d", ch,
                       $signed(trim[ch]), loaded[ch]));
      end
      model_trim[ch] = real'(loaded[ch]);
    end
    check_export("after the load");

    // The loop goes on from the loaded trims
    for (int p = 0; p < 20; p++) begin
      wait_tick();
      step(8);
      compare_trims($sformatf("period %0d after the load", p), 1.0);
      check_export("after the load");
    end

    // Unplanned: the phases wake with their outputs at 0, and each gets its
    // mirrored trim back when it is ACTIVE again
    role[NUM_CH-1] = ROLE_ACTIVE;
    loaded[NUM_CH-1] = int'($signed(xs_mirror.trim[NUM_CH-1]));
    if (loaded[NUM_CH-1] > int'(cfg.trim_max)) loaded[NUM_CH-1] = int'(cfg.trim_max);
    if (loaded[NUM_CH-1] < -int'(cfg.trim_max)) loaded[NUM_CH-1] = -int'(cfg.trim_max);
    wait_cycle_in_period(20);
    for (int ch = 0; ch < NUM_CH; ch++) role[ch] = ROLE_WAKING;
    xs_takeover(1'b1);
    step(3);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (trim[ch] !== '0) fail($sformatf("trim %0d on WAKING channel %0d", $signed(trim[ch]), ch));
      model_trim[ch] = real'(loaded[ch]);
    end
    wait_tick(3);
    wait_cycle_in_period(20);
    for (int ch = 0; ch < NUM_CH; ch++) role[ch] = ROLE_ACTIVE;
    step(3);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if ($signed(trim[ch]) != loaded[ch]) begin
        fail($sformatf("trim of channel %0d is %0d after waking, expected the mirrored %0d", ch,
                       $signed(trim[ch]), loaded[ch]));
      end
    end
  endtask

  task automatic test_reset();
    noise_lsb = 2.0;
    for (int ch = 0; ch < NUM_CH; ch++) current[ch] = 300.0 + 5.0 * ch;
    cfg.trim_shift = 4'd4;
    wait_tick(6);
    if (trim == '0 || !oc_fast[NUM_CH-1]) fail("no traffic before the reset");

    // Reset in mid-traffic clears every output at once
    @(posedge clk iff isense_valid != '0);
    #2;
    rst_n = 1'b0;
    #1;
    if (iavg != '0 || itotal != '0 || trim != '0 || oc_fast != '0 || neg_limit != '0 ||
        izero != '0 || phase_fault != '0 || gate_en || tmr_err) begin
      fail("outputs not cleared by reset");
    end
    step(5);
    rst_n = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      model_avg[ch]  = 0.0;
      model_sum[ch]  = 0.0;
      model_trim[ch] = 0.0;
    end

    // The first sample after reset is taken and the averages start from zero
    @(posedge clk iff isense_valid != '0);
    #1;
    if (!oc_fast[NUM_CH-1]) fail("first sample after reset not captured");
    repeat (40) begin
      @(posedge clk iff isense_valid != '0);
      step(3);
      compare_averages("after reset", 1.0);
    end
  endtask

`include "tb_balance_detect.svh"

  initial begin
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "TEST FAILED: watchdog");
      end
    join_none

    if (!$value$plusargs("test=%s", test_name)) test_name = "average";
    set_defaults();
    isense_valid = '0;
    isense = '0;
    temp_valid = '0;
    temp = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    step(2);

    case (test_name)
      "average": test_average();
      "average_exact": test_average_exact();
      "trim_open": test_trim_open();
      "trim_closed": test_trim_closed(13);
      "trim_closed_reset": begin
        // The reset trim_shift against a 1 mOhm plant
        reg_bal_t reset_bal;
        reset_bal = reg_bal_t'(cfg_reset_value(REG_BAL, NUM_CH));
        r_phase   = 1.0e-3;
        test_trim_closed(int'(reset_bal.trim_shift));
      end
      "overcurrent": test_overcurrent();
      "upset": test_upset();
      "gate": test_gate();
      "reset": test_reset();
      "gate_shed": test_gate_shed();
      "neg_current": test_neg_current();
      "full_scale_cut": test_full_scale_cut();
      "full_scale_total": test_full_scale_total();
      "phase_limit_total": test_phase_limit_total();
      "detect_modes": test_detect_modes();
      "detect_faults": test_detect_faults();
      "detect_takeover": test_detect_takeover();
      "detect_open_light": test_detect_open_light();
      "detect_override": test_detect_override();
      "detect_diode_frozen": test_detect_diode_frozen();
      "detect_pinned": test_detect_pinned();
      "detect_rail": test_detect_rail();
      "detect_upset": test_detect_upset();
      "detect_short_start": test_detect_short_start();
      "xs_trim": test_xs_trim();
      default: fail("unknown test");
    endcase

    step(8);
    if (errors == 0) begin
      $display("TEST PASSED %s NUM_CH=%0d", test_name, NUM_CH);
    end else begin
      $display("TEST FAILED %s NUM_CH=%0d errors=%0d", test_name, NUM_CH, errors);
    end
    $finish;
  end

endmodule
