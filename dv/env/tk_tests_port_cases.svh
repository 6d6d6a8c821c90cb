// Cases at the top's ports: pre-biased starts, hiccup restarts on one phase and phase faults

// Pre-biased start with the reset configuration, RAMP.ramp_div 10 and 0.1 A per channel. The
// pre-bias is drawn from +prebias_low_mv to +prebias_high_mv, and +one_phase=1 runs on
// PHASE.active_count 1 with no spare. +adc_phase sets the ADC's sample phase instead of the draw.
class tk_case_prebias extends tk_start_case;

  function new(tk_env env);
    int unsigned phase;
    super.new(env, "case_prebias");
    if ($value$plusargs("adc_phase=%d", phase)) env.adc.phase = phase;
  endfunction

  virtual task run();
    real took_us;
    real enabled_at_v;
    int unsigned low_mv;
    int unsigned high_mv;
    int unsigned prebias_mv;
    int unsigned one_phase;
    if (!$value$plusargs("prebias_low_mv=%d", low_mv)) low_mv = 680;
    if (!$value$plusargs("prebias_high_mv=%d", high_mv)) high_mv = 775;
    if (!$value$plusargs("one_phase=%d", one_phase)) one_phase = 0;
    prebias_mv = $urandom_range(high_mv, low_mv);
    if (one_phase != 0) write_field_phase(1, 0);
    $display("DRAW pre-bias %0d mV, %0d active, %0d spare", prebias_mv, active_count, spare_count);

    // Stages stay unbiased until the enable
    env.plant.vout_v = real'(prebias_mv) / 1000.0;
    env.plant.set_load(0.1 * real'(env.num_ch), 1000.0);
    env.wait_us(2.0);
    tk_draw_start_delay(env);
    enabled_at_v = env.plant.vout_v;
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    enable_rail(10);

    wait_pgood(2000.0, took_us);
    sb.info("enabled_at_mv", enabled_at_v * 1000.0, "mV");
    sb.info("start_to_pgood_us", took_us, "us");
    sb.info("start_lowest_vout_mv", env.vmon.window_min_v * 1000.0, "mV");
    sb.info("start_lowest_phase_a", env.plant.lowest_phase_a, "A");
    check_start_peak("start", enabled_at_v);
    check_no_faults("start");
    check_pins("case_prebias");
  endtask

endclass

// One phase with no spare at 1 A, retry_limit 15 and ramp_div 40. +restarts times (six when
// absent) while regulating, the last phase's stage reads 140 degC until HICCUP is entered and
// 40 degC after that. Each hiccup's hiccup_delay_us is drawn from 20 to 79 (or fixed by
// +restart_delay_us). Every restart is judged from the cycle it leaves HICCUP until power-good.
// +adc_phase sets the ADC's sample phase instead of the draw.
class tk_case_hiccup_restart extends tk_start_case;

  bit overheating;

  function new(tk_env env);
    int unsigned phase;
    super.new(env, "case_hiccup_restart");
    if ($value$plusargs("adc_phase=%d", phase)) env.adc.phase = phase;
  endfunction

  task hold_temperature(int unsigned channel);
    while (overheating) begin
      env.stages.temp_c[channel] = 140.0;
      env.wait_cycles(1);
    end
  endtask

  task set_hiccup(int unsigned delay_us);
    reg_hiccup_t hiccup;
    hiccup = env.regs.get(REG_HICCUP);
    hiccup.retry_limit = 4'd15;
    hiccup.hiccup_delay_us = 16'(delay_us);
    env.apb.write_reg(REG_HICCUP, hiccup);
  endtask

  virtual task run();
    real took_us;
    real restart_at_v;
    int unsigned fixed_delay_us;
    int unsigned delay_us;
    int unsigned channel;
    int unsigned restarts;
    logic [31:0] faults;
    logic [31:0] roles;
    longint unsigned entered;
    longint unsigned start;
    seq_state_e state;
    string label;
    if (!$value$plusargs("restart_delay_us=%d", fixed_delay_us)) fixed_delay_us = 0;
    if (!$value$plusargs("restarts=%d", restarts)) restarts = 6;
    write_field_phase(1, 0);
    channel = active_count - 1;
    set_hiccup(fixed_delay_us != 0 ? fixed_delay_us : 1000);
    env.plant.set_load(1.0, 1000.0);
    env.wait_us(2.0);
    tk_draw_start_delay(env);
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    enable_rail(40);
    wait_pgood(2000.0, took_us);
    check_start_peak("start", 0.0);
    check_no_faults("start");

    for (int r = 0; r < int'(restarts); r++) begin
      label = $sformatf("restart%0d", r);

      // Next off time, committed while regulating
      delay_us = fixed_delay_us != 0 ? fixed_delay_us : $urandom_range(79, 20);
      set_hiccup(delay_us);
      env.apb.commit();
      env.wait_us(real'($urandom_range(150, 60)));
      $display("DRAW %s: hiccup_delay_us %0d, overtemperature at %.1f mV", label, delay_us,
               env.plant.vout_v * 1000.0);

      overheating = 1'b1;
      fork
        hold_temperature(channel);
      join_none
      wait_state(SEQ_HICCUP, 50.0, {label, "_hiccup"}, entered);
      overheating = 1'b0;
      env.wait_cycles(1);
      env.stages.temp_c[channel] = 40.0;
      env.apb.read(ADDR_ROLES, roles);
      sb.check(role_e'(roles[4*channel+:3]) != ROLE_RETIRED, {label, "_last_phase_kept"},
               $sformatf("ROLES 0x%08h", roles));

      // The restart, from the first read outside HICCUP
      start = env.cycle;
      do begin
        read_state(state);
      end while (state == SEQ_HICCUP && env.cycle - start < longint'((delay_us + 50) * CLK_PER_US));
      sb.check(state != SEQ_HICCUP, {label, "_left_hiccup"}, $sformatf("still in HICCUP %0d us after entry",
               delay_us + 50));
      clear_fault_status();
      restart_at_v = env.plant.vout_v;
      env.plant.lowest_phase_a = 0.0;
      env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
      wait_pgood(2000.0, took_us);
      sb.info({label, "_at_mv"}, restart_at_v * 1000.0, "mV");
      sb.info({label, "_to_pgood_us"}, took_us, "us");
      sb.info({label, "_lowest_vout_mv"}, env.vmon.window_min_v * 1000.0, "mV");
      check_start_peak(label, restart_at_v);
      sb.measure_min({label, "_lowest_phase_a"}, env.plant.lowest_phase_a, -neg_limit_a(), "A");
      env.apb.read(ADDR_FAULT_STATUS, faults);
      sb.check(!faults[FLT_NEG_CURRENT], {label, "_no_neg_current"}, $sformatf("FAULT_STATUS 0x%08h", faults));
    end
    check_pins("case_hiccup_restart");
  endtask

endclass

// The port sweep's phase fault, with +adc_noise=1 adding 1 to 1.5 mV rms to the ADC's input
class tk_case_fault extends tk_sweep_fault;

  function new(tk_env env);
    super.new(env);
    name = "case_fault";
  endfunction

  virtual task run();
    int unsigned noise;
    if (!$value$plusargs("adc_noise=%d", noise)) noise = 0;
    if (noise != 0) env.adc.noise_mv = 1.0 + 0.5 * real'($urandom_range(1000, 0)) / 1000.0;
    $display("DRAW ADC noise %.3f mV rms", env.adc.noise_mv);
    super.run();
  endtask

endclass

// High side shorted 12 to 27 cycles before the period start of a random ACTIVE channel at full
// load, +short_faults times on one rail. Each fault is judged as in the port sweep, then the
// stage is mended and the channel cleared back to SPARE before the next one.
class tk_case_short_repeat extends tk_test_fault_case;

  function new(tk_env env);
    super.new(env);
    name = "case_short_repeat";
    extra_us = 80.0;
  endfunction

  task read_roles(output role_e roles[MAX_CH]);
    logic [31:0] word;
    env.apb.read(ADDR_ROLES, word);
    for (int k = 0; k < MAX_CH; k++) roles[k] = k < env.num_ch ? role_e'(word[4*k+:3]) : ROLE_OFF;
  endtask

  task one_fault(int unsigned index);
    string label;
    role_e roles[MAX_CH];
    int unsigned active[$];
    bit spare[MAX_CH];
    bit use_ch[MAX_CH];
    int unsigned channel;
    longint unsigned fault_cycle;
    longint unsigned released;
    longint unsigned spare_active;
    longint unsigned window;
    logic [31:0] faults;
    bit err;
    label = $sformatf("fault%0d", index);

    // Random ACTIVE channel, and the spares that may cover it
    read_roles(roles);
    for (int k = 0; k < env.num_ch; k++) begin
      if (roles[k] == ROLE_ACTIVE) active.push_back(k);
      spare[k] = roles[k] == ROLE_SPARE;
    end
    sb.check(active.size() == active_count, {label, "_active_count"}, $sformatf("%0d ACTIVE channels",
             active.size()));
    channel = active[$urandom_range(active.size() - 1, 0)];
    short_lead = $urandom_range(27, 12);
    $display("DRAW %s: high side of channel %0d shorted %0d cycles before its period start", label,
             channel, short_lead);

    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    before_period_start(channel);
    env.stages.inject(channel, STAGE_FAULT_SHORT);
    fault_cycle = env.cycle;

    // Release, and the spare's role every microsecond
    released = 0;
    spare_active = 0;
    while (env.cycle - fault_cycle < 500 * CLK_PER_US - SHARE_PERIODS * period) begin
      env.wait_cycles(1);
      if (released == 0 && env.rif.pad_bias_en[channel] !== 1'b1 && env.rif.pad_pwm_en[channel] !== 1'b1) begin
        env.retired[channel] = 1'b1;
        released = env.cycle;
      end
      if (spare_active == 0 && (env.cycle - fault_cycle) % CLK_PER_US == 0) begin
        read_roles(roles);
        for (int k = 0; k < env.num_ch; k++) if (spare[k] && roles[k] == ROLE_ACTIVE) spare_active = env.cycle;
      end
    end
    sb.check(released != 0, {label, "_channel_released"}, $sformatf("channel %0d still biased or driven", channel));
    if (released != 0) sb.info({label, "_to_release_cycles"}, real'(released - fault_cycle), "cycles");
    sb.check(spare_active != 0, {label, "_spare_active"}, "no spare ACTIVE within 500 us of the fault");
    if (spare_active != 0) begin
      sb.measure_max({label, "_to_spare_active_us"}, real'(spare_active - fault_cycle) / real'(CLK_PER_US),
                     500.0, "us");
    end

    // Shares over the 20 periods that end 500 us after the fault
    window = SHARE_PERIODS * period;
    env.share.start();
    env.pulses.clear_counts();
    env.wait_cycles(window);
    sb.measure_band({label, "_vout_min_mv"}, env.vmon.window_min_v * 1000.0,
                    (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_band({label, "_vout_max_mv"}, env.vmon.window_max_v * 1000.0,
                    (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    for (int k = 0; k < MAX_CH; k++) begin
      use_ch[k] = (k < env.num_ch) && !env.retired[k] && (env.pulses.pulses[k] > 0);
    end
    sb.measure_max({label, "_share_spread_pct"}, env.share.spread(use_ch) * 100.0, 10.0, "%");
    read_roles(roles);
    sb.check(roles[channel] == ROLE_RETIRED, {label, "_channel_retired"}, $sformatf("channel %0d reads %s",
             channel, roles[channel].name()));
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(!faults[FLT_SPARE_EXHAUSTED], {label, "_no_spare_exhausted"}, $sformatf("FAULT_STATUS 0x%08h", faults));

    // Mended stage, cleared back to SPARE
    env.plant.shorted_high_side[channel] = 1'b0;
    env.stages.fault[channel] = STAGE_FAULT_NONE;
    env.apb.write(ADDR_CMD, 32'(1) << (8 + channel), 4'hf, err);
    env.retired[channel] = 1'b0;
    fault_cycle = env.cycle;
    do begin
      env.wait_us(1.0);
      read_roles(roles);
    end while (roles[channel] != ROLE_SPARE && env.cycle - fault_cycle < 20 * CLK_PER_US);
    sb.check(roles[channel] == ROLE_SPARE, {label, "_cleared_to_spare"}, $sformatf("channel %0d reads %s",
             channel, roles[channel].name()));
    env.wait_us(50.0);
  endtask

  virtual task run();
    int unsigned faults;
    int unsigned noise;
    reg_dpwm_t dpwm;
    dpwm = env.regs.active[REG_DPWM];
    period = dpwm.period;
    if (!$value$plusargs("short_faults=%d", faults)) faults = 15;
    if (!$value$plusargs("adc_noise=%d", noise)) noise = 0;
    if (noise != 0) env.adc.noise_mv = 1.0 + 0.5 * real'($urandom_range(1000, 0)) / 1000.0;
    $display("DRAW ADC noise %.3f mV rms", env.adc.noise_mv);
    regulate_at(8.0 * active_count);
    for (int i = 0; i < int'(faults); i++) one_fault(i);
    check_pins("case_short_repeat");
  endtask

endclass

function automatic tk_test tk_port_case_make(tk_env env);
  string which;
  tk_case_prebias prebias;
  tk_case_hiccup_restart restart;
  tk_case_fault fault;
  tk_case_short_repeat repeat_short;
  if (!$value$plusargs("port_case=%s", which)) which = "";
  case (which)
    "prebias": begin
      prebias = new(env);
      return prebias;
    end
    "hiccup_restart": begin
      restart = new(env);
      return restart;
    end
    "fault": begin
      fault = new(env);
      return fault;
    end
    "short_repeat": begin
      repeat_short = new(env);
      return repeat_short;
    end
    default: begin
      $display("TEST FAILED");
      $fatal(1, "unknown port case '%s'", which);
    end
  endcase
  return null;
endfunction
