// Compensator tests, included in tb_comp

// Small random error around a level
function automatic int noise(int level, int amplitude);
  int value = level + $urandom_range(0, 2 * amplitude) - amplitude;
  if (value > 255) value = 255;
  if (value < -256) value = -256;
  return value;
endfunction

task automatic preload_now(action_e source, int duty);
  longint at = cycle + 2;
  schedule(at, source, duty);
  wait_until(at + 3);
endtask

// adc_valid to err_s2 in cycle 2 and to duty_s6 in cycle 6
task automatic test_latency();
  longint start;
  longint seen_err;
  longint seen_duty;
  int failures = 0;

  preload_now(ACT_PRELOAD_SEQ, 768);
  idle_cycles(20);
  for (int n = 0; n < 40; n++) begin
    int value = noise(0, 20);
    send(value, start);
    seen_err  = -1;
    seen_duty = -1;
    for (int k = 0; k < SAMPLE_GAP; k++) begin
      @(posedge clk);
      #1;
      if (vloop_all_err_s2.valid && seen_err < 0) seen_err = k + 1;
      if (vloop_dpwm_duty_s6.valid && seen_duty < 0) seen_duty = k + 1;
    end
    if (seen_err != 2 || seen_duty != 6) begin
      failures++;
      $error("sample %0d: err_s2 in cycle %0d, duty_s6 in cycle %0d, expected 2 and 6", n,
             seen_err, seen_duty);
    end
  end
  idle_cycles(40);
  $display(
      "latency: adc_valid in cycle 0, err_s2 in cycle 2, duty_s6 in cycle 6 on %0d of 40 samples",
      40 - failures);
  if (failures != 0) sb.fail("latency");
  void'(finish("comp_latency"));
endtask

// Hold and preload from each source at every offset of a sample
task automatic test_offsets();
  longint start;
  action_e holds[3] = '{ACT_HOLD_SEQ, ACT_HOLD_TRANS, ACT_HOLD_PM};
  action_e preloads[3] = '{ACT_PRELOAD_SEQ, ACT_PRELOAD_TRANS, ACT_PRELOAD_PM};

  preload_now(ACT_PRELOAD_SEQ, 900);
  for (int n = 0; n < 8; n++) send_plain(noise(0, 30));

  // Hold pulses of one and three cycles
  for (int source = 0; source < 3; source++) begin
    for (int length = 1; length <= 3; length += 2) begin
      for (int offset = -1; offset <= 12; offset++) begin
        start = take_slot();
        schedule(start, ACT_ADC, noise(0, 30));
        schedule(start + offset, holds[source], 1);
        schedule(start + offset + length, holds[source], 0);
        wait_until(start);
        send_plain(noise(0, 30));
        send_plain(noise(0, 30));
      end
    end
  end

  // Single preloads
  for (int source = 0; source < 3; source++) begin
    for (int offset = -1; offset <= 13; offset++) begin
      start = take_slot();
      schedule(start, ACT_ADC, noise(0, 30));
      schedule(start + offset, preloads[source], $urandom_range(0, 4095));
      wait_until(start);
      send_plain(noise(0, 30));
      send_plain(noise(0, 30));
    end
  end

  // Two and three sources in one cycle, and back-to-back requests
  for (int mask = 3; mask < 8; mask++) begin
    send(noise(0, 30), start);
    for (int source = 0; source < 3; source++) begin
      if (mask[source]) schedule(start + 12, preloads[source], $urandom_range(200, 1400));
    end
    send_plain(noise(0, 30));
  end
  for (int spacing = 1; spacing <= 3; spacing++) begin
    send(noise(0, 30), start);
    schedule(start + 12, preloads[$urandom_range(0, 2)], $urandom_range(200, 1400));
    schedule(start + 12 + spacing, preloads[$urandom_range(0, 2)], $urandom_range(200, 1400));
    send_plain(noise(0, 30));
  end

  // Preload while a hold is high
  send(noise(0, 30), start);
  schedule(start + 3, ACT_HOLD_PM, 1);
  schedule(start + 20, ACT_PRELOAD_PM, 700);
  schedule(start + 60, ACT_HOLD_PM, 0);
  for (int n = 0; n < 6; n++) send_plain(noise(0, 30));

  // Sample spacing of 11 (starts in cycle 11) and 8 (skipped by the compensator)
  for (int n = 0; n < 6; n++) send_plain(noise(0, 30), 11);
  for (int n = 0; n < 6; n++) send_plain(noise(0, 30), 8);
  for (int n = 0; n < 6; n++) send_plain(noise(0, 30));

  // Reference step at every offset
  for (int offset = -2; offset <= 2; offset++) begin
    start = take_slot();
    schedule(start, ACT_ADC, noise(0, 30));
    schedule(start + offset, ACT_REF_STEP, 0);
    wait_until(start);
    for (int n = 0; n < 6; n++) send_plain(noise(-100, 40));
  end

  idle_cycles(40);
  void'(finish("comp_offsets"));
endtask

// Long clamps on both rails, no wrap and recovery without windup
task automatic test_clamp();
  longint start;
  int rail_errors = 0;
  int recovery_hi = -1;
  int recovery_lo = -1;
  cfg_vloop_t value = default_cfg();

  for (int pass = 0; pass < 2; pass++) begin
    duty_t low = pass == 0 ? 12'd200 : 12'd0;
    duty_t high = pass == 0 ? 12'd1400 : 12'd4095;
    value.duty_min  = low;
    value.duty_max  = high;
    value.spike_max = 4'd0;
    commit(value);
    preload_now(ACT_PRELOAD_SEQ, 800);

    // High rail
    for (int n = 0; n < 3000; n++) begin
      send(255, start);
      if (n >= 4) begin
        wait_until(start + 6);
        #1;
        if (vloop_dpwm_duty_s6.valid && vloop_dpwm_duty_s6.duty != high) rail_errors++;
      end
    end
    recovery_hi = -1;
    for (int n = 0; n < 40; n++) begin
      send(-20, start);
      wait_until(start + 6);
      #1;
      if (recovery_hi < 0 && vloop_dpwm_duty_s6.valid && vloop_dpwm_duty_s6.duty < high)
        recovery_hi = n;
    end

    // Low rail
    for (int n = 0; n < 3000; n++) begin
      send(-256, start);
      if (n >= 4) begin
        wait_until(start + 6);
        #1;
        if (vloop_dpwm_duty_s6.valid && vloop_dpwm_duty_s6.duty != low) rail_errors++;
      end
    end
    recovery_lo = -1;
    for (int n = 0; n < 40; n++) begin
      send(20, start);
      wait_until(start + 6);
      #1;
      if (recovery_lo < 0 && vloop_dpwm_duty_s6.valid && vloop_dpwm_duty_s6.duty > low)
        recovery_lo = n;
    end

    $display(
        "clamp [%0d, %0d]: %0d samples off the rail while clamped, left the high rail after %0d samples, the low rail after %0d",
        low, high, rail_errors, recovery_hi + 1, recovery_lo + 1);
    if (rail_errors != 0) sb.fail("duty left the rail while the error held it there");
    if (recovery_hi < 0 || recovery_hi > 4)
      sb.fail("no recovery from the high rail within 5 samples");
    if (recovery_lo < 0 || recovery_lo > 4)
      sb.fail("no recovery from the low rail within 5 samples");
  end
  // Long enough on the rail for the saturation count to reach its top and hold there
  for (int n = 0; n < 54000; n++) send_plain(255);
  idle_cycles(40);
  $display("clamp: sat_count %0d after the long clamp", vloop_cfg_status.sat_count);
  if (vloop_cfg_status.sat_count !== 16'hffff) sb.fail("sat_count did not hold at 65535");
  void'(finish("comp_clamp"));
endtask

// Samples at a fixed error with a feed-forward step in every cycle between
// them, then three samples without steps to fold what is left. Returns x0 at
// the end and its lowest and highest value at the start of each sample.
task automatic ff_run(input int error, input int step, input int count, output longint x0_end,
                      output longint x0_low, output longint x0_high, inout int off_rail);
  longint start;
  x0_low  = longint'(vloop_xs_state.x0);
  x0_high = x0_low;
  for (int n = 0; n < count + 3; n++) begin
    send(error, start);
    if (longint'(vloop_xs_state.x0) < x0_low) x0_low = longint'(vloop_xs_state.x0);
    if (longint'(vloop_xs_state.x0) > x0_high) x0_high = longint'(vloop_xs_state.x0);
    if (n < count) begin
      for (int k = 1; k <= SAMPLE_GAP; k++) schedule(start + k, ACT_FF, step);
    end
    wait_until(start + 7);
    #1;
    if (!(error > 0 ? vloop_cfg_status.clamp_hi : vloop_cfg_status.clamp_lo)) off_rail++;
  end
  idle_cycles(40);
  x0_end = longint'(vloop_xs_state.x0);
  if (x0_end < x0_low) x0_low = x0_end;
  if (x0_end > x0_high) x0_high = x0_end;
endtask

// Feed-forward fold while the sample sits on a rail
task automatic test_ff_clamp();
  cfg_vloop_t value = default_cfg();
  longint hi_bound;
  longint lo_bound;
  longint x0_end;
  longint x0_low;
  longint x0_high;
  int off_rail = 0;
  int failures = 0;

  value.duty_min  = 12'd200;
  value.duty_max  = 12'd1400;
  value.spike_max = 4'd0;
  commit(value);
  hi_bound = longint'(value.duty_max) * 1024;
  lo_bound = longint'(value.duty_min) * 1024;

  // A fall on the low rail far from duty_min is folded whole
  preload_now(ACT_PRELOAD_SEQ, 800);
  ff_run(-256, -1000, 3, x0_end, x0_low, x0_high, off_rail);
  $display("ff_clamp: fall on the low rail from 800, x0 %0d, expected %0d", x0_end,
           800 * 1024 - 48 * 1000);
  if (x0_end != 800 * 1024 - 48 * 1000) failures++;

  // A longer fall stops at duty_min
  ff_run(-256, -1000, 50, x0_end, x0_low, x0_high, off_rail);
  $display("ff_clamp: long fall on the low rail, x0 %0d, lowest %0d, bound %0d", x0_end, x0_low,
           lo_bound);
  if (x0_end != lo_bound || x0_low < lo_bound) failures++;

  // Below duty_min the fall leaves x0 where it is
  idle_cycles(40);
  preload_now(ACT_PRELOAD_SEQ, 100);
  ff_run(-256, -1000, 5, x0_end, x0_low, x0_high, off_rail);
  $display("ff_clamp: fall below the low rail, x0 %0d, lowest %0d, expected %0d", x0_end, x0_low,
           100 * 1024);
  if (x0_end != 100 * 1024 || x0_low != 100 * 1024) failures++;

  // A rise on the high rail far from duty_max is folded whole
  idle_cycles(40);
  preload_now(ACT_PRELOAD_SEQ, 800);
  ff_run(255, 1000, 3, x0_end, x0_low, x0_high, off_rail);
  $display("ff_clamp: rise on the high rail from 800, x0 %0d, expected %0d", x0_end,
           800 * 1024 + 48 * 1000);
  if (x0_end != 800 * 1024 + 48 * 1000) failures++;

  // A longer rise stops at duty_max
  ff_run(255, 1000, 50, x0_end, x0_low, x0_high, off_rail);
  $display("ff_clamp: long rise on the high rail, x0 %0d, highest %0d, bound %0d", x0_end,
           x0_high, hi_bound);
  if (x0_end != hi_bound || x0_high > hi_bound) failures++;

  // Above duty_max the rise leaves x0 where it is
  idle_cycles(40);
  preload_now(ACT_PRELOAD_SEQ, 1500);
  ff_run(255, 1000, 5, x0_end, x0_low, x0_high, off_rail);
  $display("ff_clamp: rise above the high rail, x0 %0d, highest %0d, expected %0d", x0_end,
           x0_high, 1500 * 1024);
  if (x0_end != 1500 * 1024 || x0_high != 1500 * 1024) failures++;

  // A fall on the high rail moves away from it and is folded whole
  idle_cycles(40);
  preload_now(ACT_PRELOAD_SEQ, 1300);
  ff_run(255, -1000, 3, x0_end, x0_low, x0_high, off_rail);
  $display("ff_clamp: fall on the high rail from 1300, x0 %0d, expected %0d", x0_end,
           1300 * 1024 - 48 * 1000);
  if (x0_end != 1300 * 1024 - 48 * 1000) failures++;

  $display("ff_clamp: %0d of 7 cases differ, %0d samples off the rail", failures, off_rail);
  if (failures != 0) sb.fail("feed-forward fold on a rail differs from the rule");
  if (off_rail != 0) sb.fail("a sample of the fold cases left its rail");
  if (sb.ff_limited_seen == 0) sb.fail("no fold stopped at a rail");
  void'(finish("comp_ff_clamp"));
endtask

// Constrained-random traffic with every loop feature
task automatic test_random();
  longint start;
  cfg_vloop_t value;
  coef_t words[COEF_WORDS];
  int samples = 0;
  int level = 0;
  int amplitude = 10;
  int segments;
  int ff_period;
  int ff_step;
  action_e holds[3] = '{ACT_HOLD_SEQ, ACT_HOLD_TRANS, ACT_HOLD_PM};
  action_e preloads[3] = '{ACT_PRELOAD_SEQ, ACT_PRELOAD_TRANS, ACT_PRELOAD_PM};

  if (!$value$plusargs("segments=%d", segments)) segments = 60;
  tick_period = 192;
  preload_now(ACT_PRELOAD_SEQ, $urandom_range(300, 1200));

  for (int segment = 0; segment < segments; segment++) begin
    int kind = $urandom_range(0, 9);

    // New configuration or coefficients between segments
    value = cfg_vloop_cfg;
    case ($urandom_range(
        0, 7
    ))
      0: value.bank_sel = ~value.bank_sel;
      1: begin
        random_bank(words, $urandom_range(0, 2));
        write_inactive_bank(words);
        value.bank_sel = ~cfg_vloop_cfg.bank_sel;
      end
      2: begin
        value.spike_thr = 9'($urandom_range(0, 200));
        value.spike_max = 4'($urandom_range(0, 15));
        value.settle_samples = 4'($urandom_range(0, 6));
      end
      3: begin
        value.avp_en   = 1'($urandom);
        value.avp_gain = 18'($urandom);
      end
      4: begin
        value.duty_min = 12'($urandom_range(0, 1000));
        value.duty_max = 12'($urandom_range(800, 4095));
      end
      5: begin
        for (int w = 0; w < COEF_WORDS; w++)
        words[w] = cfg_vloop_cfg.bank_sel ? COEF_BANK0_RESET[w] : COEF_BANK1_RESET[w];
        write_inactive_bank(words);
        value.bank_sel = ~cfg_vloop_cfg.bank_sel;
      end
      default: ;
    endcase
    if (value != cfg_vloop_cfg) commit(value);

    // Reference ramp of the segment, one feed-forward step every ff_period cycles
    ff_period = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, 40);
    ff_step = $urandom_range(0, 1024);
    if ($urandom_range(0, 1) == 0) ff_step = -ff_step;
    if ($urandom_range(0, 3) == 0) schedule(cycle + 3, ACT_ITOTAL, $urandom_range(0, 8191) - 4096);

    // Error pattern of the segment
    case (kind)
      0: begin
        level = 255;
        amplitude = 0;
      end
      1: begin
        level = -256;
        amplitude = 0;
      end
      2: begin
        level = $urandom_range(0, 120) - 60;
        amplitude = $urandom_range(0, 60);
      end
      default: begin
        level = $urandom_range(0, 20) - 10;
        amplitude = $urandom_range(0, 12);
      end
    endcase

    for (int n = 0; n < 100; n++) begin
      int sample_value = noise(level, amplitude);
      int gap = SAMPLE_GAP;
      if ($urandom_range(0, 40) == 0) sample_value = $urandom_range(0, 511) - 256;
      if ($urandom_range(0, 60) == 0) gap = $urandom_range(11, 24);
      send(sample_value, start, gap);
      samples++;

      // Side traffic relative to this sample
      if ($urandom_range(0, 40) == 0) begin
        int offset = $urandom_range(1, 30);
        int length = $urandom_range(1, 40);
        action_e source = holds[$urandom_range(0, 2)];
        schedule(start + offset, source, 1);
        schedule(start + offset + length, source, 0);
      end
      if ($urandom_range(0, 40) == 0) begin
        schedule(start + $urandom_range(1, 15), preloads[$urandom_range(0, 2)], $urandom_range(
                 0, 4095));
      end
      if ($urandom_range(0, 60) == 0) schedule(start + $urandom_range(1, 15), ACT_REF_STEP, 0);
      if ($urandom_range(0, 30) == 0)
        schedule(start + $urandom_range(1, 15), ACT_ITOTAL, $urandom_range(0, 8191) - 4096);
      if ($urandom_range(0, 100) == 0) schedule(start + $urandom_range(1, 15), ACT_TICK, 0);
      if (ff_period != 0) begin
        for (int k = 1; k <= gap; k++)
        if ((start + k) % ff_period == 0) schedule(start + k, ACT_FF, ff_step);
      end
    end

    // Reset in mid-traffic, then a sample in the first cycle after it
    if (segment == segments / 2) begin
      do_reset(3);
      schedule(cycle + 1, ACT_ADC, noise(0, 10));
      next_slot = cycle + 1 + SAMPLE_GAP;
      send_plain(noise(0, 10));
      preload_now(ACT_PRELOAD_SEQ, 700);
    end
  end
  idle_cycles(60);
  $display("random: %0d samples, %0d commits, %0d bank switches", samples, commit_count,
           bank_switches);
  $display(
      "random: holds seq %0d trans %0d pm %0d, preloads seq %0d trans %0d pm %0d, reference steps %0d",
      action_count[ACT_HOLD_SEQ], action_count[ACT_HOLD_TRANS], action_count[ACT_HOLD_PM],
      action_count[ACT_PRELOAD_SEQ], action_count[ACT_PRELOAD_TRANS], action_count[ACT_PRELOAD_PM],
      action_count[ACT_REF_STEP]);

  // The stimulus must have reached every feature
  if (action_count[ACT_HOLD_SEQ] == 0 || action_count[ACT_HOLD_TRANS] == 0 || action_count[ACT_HOLD_PM] == 0)
    sb.fail("a hold source was never used");
  if (action_count[ACT_PRELOAD_SEQ] == 0 || action_count[ACT_PRELOAD_TRANS] == 0
      || action_count[ACT_PRELOAD_PM] == 0)
    sb.fail("a preload source was never used");
  if (bank_switches == 0) sb.fail("no bank switch");
  if (sb.seeds_seen == 0) sb.fail("no reseed after a reference step");
  if (sb.replaced_seen == 0) sb.fail("no spike replaced");
  if (sb.clamp_hi_seen == 0 || sb.clamp_lo_seen == 0) sb.fail("a clamp rail was never reached");
  if (sb.saturated_samples == 0) sb.fail("no saturation");
  if (sb.avp_updates == 0) sb.fail("no AVP update");
  if (sb.ff_folded == 0 || sb.ff_limited_seen == 0 || sb.integrator_holds == 0)
    sb.fail("feed-forward never folded, stopped at a clamp or holding the integrator");
  void'(finish("comp_random"));
endtask

// Open-loop vectors against the double-precision lfilter reference
task automatic test_lfilter();
  string name;
  string path;
  string line;
  longint start;
  int fd;
  int bank;
  int vectors = 0;
  longint total = 0;
  longint close_count = 0;
  longint model_close = 0;
  real worst = 0.0;
  real model_worst = 0.0;
  longint starts[$];
  real refs[$];
  tk_ref_comp shadow = new();
  cfg_vloop_t value = default_cfg();
  string prefixes[5] = '{"", "../", "../../", "../../../", "../../../../"};

  if (!$value$plusargs("vectors=%s", name)) name = "dv/tests/cases/vloop_open_loop_bank0.txt";
  if (!$value$plusargs("bank=%d", bank)) bank = 0;
  // Relative to the working folder, or to the repository that holds this file
  fd = 0;
  begin
    string here = `__FILE__;
    for (int k = 0; k + 12 <= here.len(); k++) begin
      if (fd == 0 && here.substr(k, k + 11) == "dv/unit/comp") begin
        path = {here.substr(0, k - 1), name};
        fd   = $fopen(path, "r");
      end
    end
  end
  foreach (prefixes[k]) begin
    if (fd == 0) begin
      path = {prefixes[k], name};
      fd   = $fopen(path, "r");
    end
  end
  if (fd == 0) begin
    $display("TEST FAILED");
    $fatal(1, "cannot open %s", name);
  end

  value.bank_sel = 1'(bank);
  value.duty_min = 12'd0;
  value.duty_max = 12'd1536;
  value.avp_en = 1'b0;
  value.spike_max = 4'd0;
  commit(value);
  for (int w = 0; w < COEF_WORDS; w++) shadow.coef[bank][w] = sb.model.coef[bank][w];

  while ($fgets(
      line, fd
  )) begin
    int index;
    int start_duty;
    int length;
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "V %d %d %d", index, start_duty, length) != 3) begin
      sb.fail($sformatf("unparsed line in %s: %s", path, line));
      break;
    end
    vectors++;
    idle_cycles(12);
    preload_now(ACT_PRELOAD_SEQ, start_duty);
    void'(shadow.preload(duty_t'(start_duty), value));
    for (int n = 0; n < length; n++) begin
      int error;
      longint reference;
      tk_ref_comp::sample_result_t result;
      if ($fgets(line, fd) == 0 || $sscanf(line, "%d %d", error, reference) != 2) begin
        sb.fail($sformatf("short vector %0d in %s", index, path));
        break;
      end
      send(error, start);
      starts.push_back(start);
      refs.push_back(real'(reference) / 65536.0);

      // The model alone against the reference
      result = shadow.sample(adc_err_t'(error), '{default: 1'b0}, value);
      begin
        real gap = real'(result.duty) - real'(reference) / 65536.0;
        if (gap < 0) gap = -gap;
        if (gap <= 1.0) model_close++;
        if (gap > model_worst) model_worst = gap;
      end

      // DUT duties arrive 6 cycles after each sample, compared once the scoreboard has them
      while (starts.size() > 0 && starts[0] + 20 <= cycle) begin
        longint at = starts.pop_front();
        real expected = refs.pop_front();
        real gap;
        total++;
        if (!sb.sample_duty.exists(at)) begin
          sb.fail($sformatf("no duty for the sample at cycle %0d", at));
          continue;
        end
        gap = real'(sb.sample_duty[at]) - expected;
        if (gap < 0) gap = -gap;
        if (gap <= 1.0) close_count++;
        if (gap > worst) worst = gap;
        sb.sample_duty.delete(at);
      end
    end
  end
  $fclose(fd);
  idle_cycles(30);
  while (starts.size() > 0) begin
    longint at = starts.pop_front();
    real expected = refs.pop_front();
    real gap;
    total++;
    if (!sb.sample_duty.exists(at)) begin
      sb.fail($sformatf("no duty for the sample at cycle %0d", at));
      continue;
    end
    gap = real'(sb.sample_duty[at]) - expected;
    if (gap < 0) gap = -gap;
    if (gap <= 1.0) close_count++;
    if (gap > worst) worst = gap;
  end

  $display("lfilter bank %0d: %0d vectors, %0d samples from %s", bank, vectors, total, path);
  if (total > 0) begin
    $display(
        "lfilter bank %0d: design %0.3f %% within 1 duty LSB, largest deviation %0.3f duty LSB (target 99.9 %%, 2)",
        bank, 100.0 * close_count / total, worst);
    $display(
        "lfilter bank %0d: model  %0.3f %% within 1 duty LSB, largest deviation %0.3f duty LSB",
        bank, 100.0 * model_close / total, model_worst);
  end
  if (total < 100000) sb.fail($sformatf("only %0d samples compared, 100000 required", total));
  else if (close_count * 1000 < total * 999 || worst > 2.0) sb.fail("lfilter target missed");
  void'(finish($sformatf("comp_lfilter_bank%0d", bank)));
endtask

// Banks whose products land exactly on a rounding tie, so round half up and
// truncation give different duty words
task automatic rounding_case(string label, coef_t kd, coef_t ki, coef_t p1, coef_t r1, coef_t p2,
                             coef_t r2, int shift_d, int shift_ki, int shift_r1, int shift_r2,
                             logic cascade, int first_error);
  coef_t words[COEF_WORDS];
  cfg_vloop_t value = cfg_vloop_cfg;
  words[COEF_KD] = kd;
  words[COEF_KI] = ki;
  words[COEF_P1] = p1;
  words[COEF_R1] = r1;
  words[COEF_P2] = p2;
  words[COEF_R2] = r2;
  words[COEF_SHIFT] = coef_t'({
    1'b0, cascade, 4'(shift_r2), 4'(shift_r1), 4'(shift_ki), 4'(shift_d)
  });
  words[COEF_SPARE] = '0;
  write_inactive_bank(words);
  value.bank_sel = ~cfg_vloop_cfg.bank_sel;
  commit(value);
  preload_now(ACT_PRELOAD_SEQ, $urandom_range(400, 1100));
  send_plain(first_error);
  for (int n = 0; n < 3; n++) send_plain(0);
endtask

task automatic test_rounding();
  cfg_vloop_t value = default_cfg();
  value.spike_max = 4'd0;
  commit(value);

  for (int shift = 1; shift <= 7; shift++) begin
    int steps = (131071 >> shift) - 512;
    for (int sign = -1; sign <= 1; sign += 2) begin
      int m = (steps >= 1024) ? $urandom_range(0, steps / 1024) : 0;
      int tie = sign * (512 + 1024 * m) * (1 << shift) - (1 << (shift - 1));
      rounding_case("d", coef_t'(tie), 0, 0, 0, 0, 0, shift, 0, 0, 0, 1'b0, 1);
      rounding_case("ki", 0, coef_t'(tie), 0, 0, 0, 0, 0, shift, 0, 0, 1'b0, 1);
      rounding_case("r1", 0, 0, 0, coef_t'(tie), 0, 0, 0, 0, shift, 0, 1'b0, 1);
      rounding_case("r2", 0, 0, 0, 0, 0, coef_t'(tie), 0, 0, 0, shift, 1'b0, 1);
      rounding_case("d, e = -1", coef_t'(-tie), 0, 0, 0, 0, 0, shift, 0, 0, 0, 1'b0, -1);
    end
  end

  // Pole product on a tie, operand rounding on a tie, cascade drive on a tie
  rounding_case("p1", 0, 0, 65472, 1024, 0, 0, 0, 0, 0, 0, 1'b0, 1);
  rounding_case("p2", 0, 0, 0, 0, 65472, 1024, 0, 0, 0, 0, 1'b0, 1);
  rounding_case("op1", 0, 0, 131071, 480, 0, 0, 0, 0, 0, 0, 1'b0, 1);
  rounding_case("op2", 0, 0, 0, 0, 131071, 480, 0, 0, 0, 0, 1'b0, 1);
  rounding_case("cascade", 0, 0, 0, 1024, 0, 1023, 0, 0, 0, 5, 1'b1, 1);

  idle_cycles(40);
  void'(finish("comp_rounding"));
endtask

// Clock-gate enable: its share at the nominal rate, and low under the phase-manager hold
task automatic test_gating();
  longint start;
  longint first;
  longint last;
  int unsigned high_cycles = 0;
  int unsigned ticks = 0;
  int unsigned samples = 200;
  int unsigned allowed;
  int unsigned held_high = 0;
  longint preload_at;

  tick_period = 192;
  preload_now(ACT_PRELOAD_SEQ, 768);
  idle_cycles(40);

  // Nominal rate
  first = cycle;
  for (int n = 0; n < samples; n++) begin
    send(noise(0, 20), start);
    for (int k = 0; k < SAMPLE_GAP; k++) begin
      @(posedge clk);
      #1;
      if (vloop_gate_en) high_cycles++;
      if (dpwm_all_period_tick) ticks++;
    end
  end
  last = cycle;
  allowed = 10 * samples + 2 * (ticks + 1);
  $display(
      "gating: enable high in %0d of %0d cycles with %0d samples and %0d ticks (at most %0d allowed)",
      high_cycles, last - first, samples, ticks, allowed);
  if (high_cycles > allowed)
    sb.fail("gate enable high in more cycles than the nominal schedule needs");
  if (high_cycles < 10 * samples) sb.fail("gate enable high in fewer cycles than the samples need");

  // Phase-manager hold: samples and ticks go on, only preloads raise the enable
  start = take_slot();
  schedule(start, ACT_HOLD_PM, 1);
  wait_until(start);
  idle_cycles(20);
  preload_at = -1;
  for (int n = 0; n < 100; n++) begin
    send(noise(0, 20), start);
    if (n == 50) begin
      preload_at = start + 5;
      schedule(preload_at, ACT_PRELOAD_PM, 600);
    end
    for (int k = 0; k < SAMPLE_GAP; k++) begin
      @(posedge clk);
      #1;
      // The cycle just entered is the one observed
      if (vloop_gate_en && !(preload_at >= 0 && cycle >= preload_at + 1 && cycle <= preload_at + 2)) begin
        held_high++;
        $display("gating: enable high in cycle %0d under the hold (preload at %0d)", cycle,
                 preload_at);
      end
    end
  end
  $display("gating: enable high in %0d cycles under the phase-manager hold outside the preload",
           held_high);
  if (held_high != 0) sb.fail("gate enable high while the phase-manager hold is high");
  start = take_slot();
  schedule(start, ACT_HOLD_PM, 0);
  wait_until(start);
  for (int n = 0; n < 10; n++) send_plain(noise(0, 20));
  idle_cycles(40);
  void'(finish("comp_gating"));
endtask

// AVP request timing: product slot against multiplier B, ticks during a
// request, and the phase manager's hold in each cycle of a request
task automatic test_avp();
  longint start;
  longint tick_at;
  cfg_vloop_t value = default_cfg();
  int current = 0;

  value.spike_max = 4'd0;
  value.avp_en = 1'b1;
  value.avp_gain = 18'h10000;
  commit(value);
  preload_now(ACT_PRELOAD_SEQ, 768);

  // itotal changes between t + 2 and t + 3, so the product slot shows in e[n]
  for (int offset = -4; offset <= 14; offset++) begin
    start = take_slot();
    schedule(start, ACT_ADC, noise(0, 5));
    tick_at = start + offset;
    schedule(tick_at, ACT_TICK, 0);
    current = (current == 10) ? 30 : 10;
    schedule(tick_at + 3, ACT_ITOTAL, current + 40);
    schedule(tick_at + 1, ACT_ITOTAL, current);
    wait_until(start);
    for (int n = 0; n < 3; n++) send_plain(noise(0, 5));
  end

  // A second tick while the first request runs
  for (int spacing = 1; spacing <= 6; spacing++) begin
    start = take_slot();
    schedule(start, ACT_ADC, noise(0, 5));
    schedule(start + 12, ACT_TICK, 0);
    schedule(start + 12 + spacing, ACT_TICK, 0);
    schedule(start + 13, ACT_ITOTAL, 20 * spacing);
    schedule(start + 12 + spacing + 1, ACT_ITOTAL, -20 * spacing);
    wait_until(start);
    for (int n = 0; n < 3; n++) send_plain(noise(0, 5));
  end

  // The phase manager's hold for one cycle at each cycle of a request
  for (int offset = 0; offset <= 6; offset++) begin
    start = take_slot();
    schedule(start, ACT_ADC, noise(0, 5));
    schedule(start + 12, ACT_TICK, 0);
    schedule(start + 13, ACT_ITOTAL, 15 * (offset + 1));
    schedule(start + 12 + offset, ACT_HOLD_PM, 1);
    schedule(start + 13 + offset, ACT_HOLD_PM, 0);
    wait_until(start);
    for (int n = 0; n < 3; n++) send_plain(noise(0, 5));
  end

  // Gains and currents that saturate the correction
  value.avp_gain = 18'h3ffff;
  commit(value);
  for (int n = 0; n < 4; n++) begin
    start = take_slot();
    schedule(start, ACT_ADC, noise(0, 5));
    schedule(start + 12, ACT_TICK, 0);
    schedule(start + 13, ACT_ITOTAL, (n % 2) ? 4095 : -4096);
    wait_until(start);
    for (int k = 0; k < 3; k++) send_plain((n % 2) ? -256 : 255);
  end

  idle_cycles(40);
  if (sb.avp_updates < 30) sb.fail($sformatf("only %0d AVP updates", sb.avp_updates));
  void'(finish("comp_avp"));
endtask

// A sample 8 cycles after one that was not admitted, and after one dropped
// by a hold in its cycle 4
task automatic test_early_sample();
  longint start;
  preload_now(ACT_PRELOAD_SEQ, 768);
  for (int n = 0; n < 4; n++) send_plain(noise(0, 10));

  for (int drop_cycle = 1; drop_cycle <= 4; drop_cycle += 3) begin
    start = take_slot(8);
    schedule(start, ACT_ADC, noise(0, 10));
    schedule(start + drop_cycle, ACT_HOLD_TRANS, 1);
    schedule(start + drop_cycle + 1, ACT_HOLD_TRANS, 0);
    wait_until(start);
    send_plain(noise(0, 10), 8);
    for (int n = 0; n < 4; n++) send_plain(noise(0, 10));
  end
  idle_cycles(40);
  void'(finish("comp_early_sample"));
endtask

// Integrator against the current limit: held for a positive error while every
// ACTIVE channel was cut in the last two periods, free otherwise
task automatic test_current_limit();
  cfg_vloop_t value = default_cfg();
  duty_t first;
  duty_t last;
  int rise[4];
  string label[4] = '{"every ACTIVE channel cut", "one ACTIVE channel never cut",
                      "only a channel that is not ACTIVE cut", "every ACTIVE channel cut, error -10"};

  value.spike_max = 4'd0;
  commit(value);
  tick_period = 192;

  // Four cases on a constant error, 300 samples each from the same preload
  for (int pass = 0; pass < 4; pass++) begin
    active_level = 8'b0000_0111;
    case (pass)
      0: cut_mask = 8'b0000_0111;
      1: cut_mask = 8'b0000_0011;
      2: cut_mask = 8'b0000_1000;
      default: cut_mask = 8'b0000_0111;
    endcase
    preload_now(ACT_PRELOAD_SEQ, 768);
    for (int n = 0; n < 300; n++) begin
      longint start;
      send(pass == 3 ? -10 : 10, start);
      wait_until(start + 6);
      #1;
      if (n == 100) first = vloop_dpwm_duty_s6.duty;
      if (n == 299) last = vloop_dpwm_duty_s6.duty;
    end
    rise[pass] = int'(last) - int'(first);
    $display("current_limit: %s, duty %0d after 100 samples, %0d after 300", label[pass], first,
             last);
  end

  // With the branches settled, only x0 moves the duty: 200 samples of +10 at
  // bank 0's ki (0.0424) add about 85 duty LSB when free
  if (rise[0] != 0) sb.fail("integrator moved on a positive error while every ACTIVE channel was cut");
  if (rise[1] < 60) sb.fail("integrator held although an ACTIVE channel was never cut");
  if (rise[2] < 60) sb.fail("integrator held by the cut of a channel that is not ACTIVE");
  if (rise[3] > -60) sb.fail("integrator held on a negative error under the current limit");

  // Random cuts, roles and errors against the model, window edges included
  cut_mask = '0;
  cut_random = 1'b1;
  preload_now(ACT_PRELOAD_SEQ, 768);
  for (int n = 0; n < 4000; n++) begin
    if (n % 8 == 0) active_level = MAX_CH'($urandom_range(0, 15));
    tick_period = 96 + $urandom_range(0, 1) * 96;
    send_plain(noise(0, 12));
  end
  cut_random = 1'b0;
  idle_cycles(40);
  if (sb.limit_holds < 100 || sb.limit_passes < 100)
    sb.fail($sformatf("current limit seen on too few samples (%0d held, %0d passed)",
                      sb.limit_holds, sb.limit_passes));
  void'(finish("comp_current_limit"));
endtask
