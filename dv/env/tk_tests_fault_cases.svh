// Top-level fault cases: shorts against a period start, faults in a load step, repeated shorts,
// a join at rate 0

// Detector fault run with drawn phase resistances and the fault placed against a pin event
class tk_test_fault_case extends tk_test_detect;

  string place;
  int unsigned short_lead;
  real extra_us;

  function new(tk_env env);
    int unsigned seed;
    super.new(env);
    if (!$value$plusargs("place=%s", place)) place = "default";
    if (!$value$plusargs("short_lead=%d", short_lead)) short_lead = 21;
    if (!$value$plusargs("fault_after_us=%f", extra_us)) extra_us = 0.0;
    if ($value$plusargs("phase_mohm_seed=%d", seed)) draw_resistance(seed);
  endfunction

  // Uniform in 2 to 4 mOhm. The generator is our own, so both simulators draw the same values.
  function void draw_resistance(int unsigned seed);
    int unsigned state;
    state = seed * 32'd2654435761;
    for (int k = 0; k < MAX_CH; k++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      env.plant.phase_ohm[k] = (2.0 + 2.0 * real'(state >> 16) / 65535.0) * 1.0e-3;
      if (k < env.num_ch) sb.info($sformatf("phase%0d_resistance_mohm", k), env.plant.phase_ohm[k] * 1.0e3, "mOhm");
    end
  endfunction

  virtual task regulate_at(real load_a);
    super.regulate_at(load_a);
    if (extra_us > 0.0) env.wait_us(extra_us);
  endtask

  virtual task wait_fault_instant(int unsigned channel, real default_us);
    case (place)
      "period_start": before_period_start(channel);
      "allon": at_allon();
      default: super.wait_fault_instant(channel, default_us);
    endcase
  endtask

  // The pins go high dead time + 1 cycles after the channel's period start, so the next start
  // follows a turn-on by one period less that
  task before_period_start(int unsigned channel);
    reg_dpwm_t dpwm;
    int unsigned rises;
    longint unsigned start;
    longint unsigned next_start;
    dpwm = env.regs.active[REG_DPWM];
    rises = env.pulses.pulses[channel];
    start = env.cycle;
    while (env.pulses.pulses[channel] == rises && env.cycle - start < 4 * period) env.wait_cycles(1);
    sb.check(env.pulses.pulses[channel] != rises, "fault_channel_switching",
             $sformatf("channel %0d had no pulse in four periods", channel));
    next_start = env.pulses.last_rise[channel] - (dpwm.dead_time + 1) + period;
    while (env.cycle + short_lead < next_start) env.wait_cycles(1);
    sb.info("fault_before_period_start_cycles", real'(next_start - env.cycle), "cycles");
    fork
      trace_samples(channel);
    join_none
  endtask

  // Current samples and pins of the faulted channel until it is released, for the log reader
  task trace_samples(int unsigned channel);
    longint unsigned start;
    start = env.cycle;
    while (env.rif.pad_bias_en[channel] === 1'b1 && env.cycle - start < 2000) begin
      env.wait_cycles(1);
      if (env.rif.stage_isense_valid[channel] === 1'b1)
        $display("SAMPLE ch%0d +%0d cycles: isense %0d pwm %0d en %0d phase %.2f A", channel, env.cycle - start,
                 int'($signed(env.stages.isense[channel])), env.rif.pad_pwm[channel], env.rif.pad_pwm_en[channel],
                 env.plant.phase_a[channel]);
    end
  endtask

  task at_allon();
    longint unsigned start;
    start = env.cycle;
    while (env.oif.trans_ctrl.allon !== 1'b1 && env.cycle - start < 20 * CLK_PER_US) env.wait_cycles(1);
    sb.check(env.oif.trans_ctrl.allon === 1'b1, "step_allon", "the step started no all-on within 20 us");
    sb.info("step_to_allon_us", real'(env.cycle - start) / real'(CLK_PER_US), "us");
  endtask

endclass

// A spare joins after a host retirement with JOIN.join_rate 0, and the join must end within the
// spare cover time
class tk_test_join_rate_zero extends tk_test_retire_mask;

  function new(tk_env env);
    super.new(env);
    name = "join_rate_zero";
  endfunction

  virtual task run();
    int unsigned masked;
    int unsigned spare;
    real load_a;
    real phase_ohm;
    longint unsigned since;
    logic [31:0] roles;
    bit joining_seen;
    if (!$value$plusargs("mask_ch=%d", masked)) masked = 1;
    if (!$value$plusargs("mask_load_a=%f", load_a)) load_a = 6.0 * active_count;
    if (!$value$plusargs("phase_mohm=%f", phase_ohm)) phase_ohm = 12.0;
    for (int k = 0; k < MAX_CH; k++) env.plant.phase_ohm[k] = phase_ohm * 1.0e-3;
    spare = active_count;

    env.apb.write_reg(REG_JOIN, 32'd0);
    env.wait_us(2.0);
    regulate(load_a);
    measure_regulation("before_mask", 20.0, 20.0, 0.01);
    expect_role(masked, ROLE_ACTIVE, "masked_was_active");

    // Retire by the mask, then poll the spare's role
    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    write_mask(8'(1) << masked);
    since = env.cycle;
    commit_mask(masked, "join_mask");
    joining_seen = 1'b0;
    do begin
      env.wait_us(2.0);
      env.apb.read(ADDR_ROLES, roles);
      if (role_of(roles, spare) == ROLE_JOINING) joining_seen = 1'b1;
    end while (role_of(roles, spare) != ROLE_ACTIVE && env.cycle - since < SPARE_COVER_US * CLK_PER_US);
    sb.check(joining_seen, "spare_joining_seen", $sformatf("spare %0d never read JOINING", spare));
    sb.check(role_of(roles, spare) == ROLE_ACTIVE, "join_ended", $sformatf(
             "spare %0d reads %s %0d us after the mask", spare, role_of(roles, spare).name(), SPARE_COVER_US));
    sb.measure_max("mask_to_spare_active_us", real'(env.cycle - since) / real'(CLK_PER_US),
                   real'(SPARE_COVER_US), "us");
    sb.info("spare_duty", real'(env.rif.chan_duty[spare]), "LSB");
    sb.info("active_duty", real'(env.rif.chan_duty[masked == 0 ? 1 : 0]), "LSB");
    sb.measure_band("join_vout_min_mv", env.vmon.window_min_v * 1000.0, (target_v - band_v(0.03)) * 1000.0,
                    (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_band("join_vout_max_mv", env.vmon.window_max_v * 1000.0, (target_v - band_v(0.03)) * 1000.0,
                    (target_v + band_v(0.03)) * 1000.0, "mV");
    check_pins("join_rate_zero");
  endtask

endclass

// Repeated high-side shorts on one rail at full load, each placed +short_lead cycles before the
// channel's period start. Each retired channel is cleared back to SPARE 500 us after its fault,
// before the next one. Vout is held to 3 % from the first fault to the end, every spare must read
// ACTIVE within 500 us of its fault, and the shares are taken over the 20 whole periods that end
// 500 us after each fault.
class tk_test_fault_repeat extends tk_test_fault_case;

  function new(tk_env env);
    super.new(env);
    name = "fault_repeat";
    place = "period_start";
  endfunction

  task wait_released(int unsigned channel, longint unsigned fault_cycle, output longint unsigned released);
    released = 0;
    while (env.cycle - fault_cycle < 500 * CLK_PER_US) begin
      env.wait_cycles(1);
      if (env.rif.pad_bias_en[channel] !== 1'b1 && env.rif.pad_pwm_en[channel] !== 1'b1) begin
        released = env.cycle;
        break;
      end
    end
  endtask

  virtual task run();
    int unsigned faults;
    int unsigned channel;
    int unsigned candidates[$];
    int unsigned active;
    real load_a;
    real lowest_v;
    real highest_v;
    real spread;
    real worst_spread;
    real worst_cover_us;
    longint unsigned fault_cycle;
    longint unsigned released;
    longint unsigned covered;
    longint unsigned window;
    bit use_ch[MAX_CH];
    bit err;
    role_e role;
    logic [31:0] status;
    reg_dpwm_t dpwm;
    dpwm = env.regs.active[REG_DPWM];
    period = dpwm.period;
    window = SHARE_PERIODS * period;
    if (!$value$plusargs("repeat_faults=%d", faults)) faults = 30;
    load_a = 8.0 * active_count;
    regulate_at(load_a);
    lowest_v = env.plant.vout_v;
    highest_v = env.plant.vout_v;
    worst_spread = 0.0;
    worst_cover_us = 0.0;

    for (int i = 0; i < faults; i++) begin
      candidates.delete();
      for (int k = 0; k < env.num_ch; k++) begin
        probe.read_role(k, role);
        if (role == ROLE_ACTIVE) candidates.push_back(k);
      end
      channel = candidates[$urandom_range(candidates.size() - 1, 0)];
      $display("DRAW fault %0d short on channel %0d, %0d cycles before its period start", i, channel,
               short_lead);

      // Fault, release and cover
      env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
      wait_fault_instant(channel, 0.0);
      env.stages.inject(channel, STAGE_FAULT_SHORT);
      fault_cycle = env.cycle;
      wait_released(channel, fault_cycle, released);
      sb.check(released != 0, $sformatf("fault%0d_released", i),
               $sformatf("channel %0d still biased or driven", channel));
      if (released != 0) begin
        env.retired[channel] = 1'b1;
        sb.info($sformatf("fault%0d_to_release_cycles", i), real'(released - fault_cycle), "cycles");
      end
      covered = 0;
      while (covered == 0 && env.cycle - fault_cycle < 500 * CLK_PER_US) begin
        env.wait_us(1.0);
        active = 0;
        for (int k = 0; k < env.num_ch; k++) begin
          probe.read_role(k, role);
          if (role == ROLE_ACTIVE) active++;
        end
        if (active == active_count) covered = env.cycle;
      end
      sb.check(covered != 0, $sformatf("fault%0d_covered", i),
               $sformatf("%0d ACTIVE channels 500 us after the fault", active));
      if (covered != 0 && real'(covered - fault_cycle) / real'(CLK_PER_US) > worst_cover_us) begin
        worst_cover_us = real'(covered - fault_cycle) / real'(CLK_PER_US);
      end

      // Shares at 500 us
      while (env.cycle - fault_cycle < 500 * CLK_PER_US - window) env.wait_cycles(1);
      env.share.start();
      env.pulses.clear_counts();
      env.wait_cycles(window);
      for (int k = 0; k < MAX_CH; k++) begin
        use_ch[k] = (k < env.num_ch) && !env.retired[k] && (env.pulses.pulses[k] > 0);
      end
      spread = env.share.spread(use_ch) * 100.0;
      if (spread > worst_spread) worst_spread = spread;
      sb.info($sformatf("fault%0d_vout_min_mv", i), env.vmon.window_min_v * 1000.0, "mV");
      sb.info($sformatf("fault%0d_vout_max_mv", i), env.vmon.window_max_v * 1000.0, "mV");
      sb.info($sformatf("fault%0d_share_spread_pct", i), spread, "%");
      if (env.vmon.window_min_v < lowest_v) lowest_v = env.vmon.window_min_v;
      if (env.vmon.window_max_v > highest_v) highest_v = env.vmon.window_max_v;
      probe.read_role(channel, role);
      sb.check(role == ROLE_RETIRED, $sformatf("fault%0d_retired", i),
               $sformatf("channel %0d reads %s", channel, role.name()));

      // Repair and host clear back to SPARE
      env.stages.fault[channel] = STAGE_FAULT_NONE;
      env.plant.shorted_high_side[channel] = 1'b0;
      env.apb.write(ADDR_CMD, 32'(1) << (8 + channel), 4'hf, err);
      env.wait_cycles(4);
      probe.read_role(channel, role);
      sb.check(role == ROLE_SPARE, $sformatf("fault%0d_cleared", i),
               $sformatf("channel %0d reads %s after the clear", channel, role.name()));
      env.retired[channel] = 1'b0;
      env.wait_us(20.0);
    end

    sb.measure_band("fault_vout_min_mv", lowest_v * 1000.0, (target_v - band_v(0.03)) * 1000.0,
                    (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_band("fault_vout_max_mv", highest_v * 1000.0, (target_v - band_v(0.03)) * 1000.0,
                    (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_max("fault_to_cover_us", worst_cover_us, 500.0, "us");
    sb.measure_max("share_spread_pct", worst_spread, 10.0, "%");
    env.apb.read(ADDR_FAULT_STATUS, status);
    sb.check(!status[FLT_SPARE_EXHAUSTED], "no_spare_exhausted", $sformatf("FAULT_STATUS 0x%08h", status));
    check_pins("fault_repeat");
  endtask

endclass

function automatic tk_test tk_fault_case_make(tk_env env);
  string mode;
  tk_test_fault_case fault;
  tk_test_join_rate_zero join_case;
  tk_test_fault_repeat repeat_case;
  if (!$value$plusargs("fault_case=%s", mode)) mode = "detect";
  if (mode == "repeat") begin
    repeat_case = new(env);
    return repeat_case;
  end
  if (mode == "join_rate_zero") begin
    join_case = new(env);
    return join_case;
  end
  fault = new(env);
  return fault;
endfunction
