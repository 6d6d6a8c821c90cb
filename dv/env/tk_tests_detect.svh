// Top-level tests of the stuck-sensor, open-phase and shorted-phase detectors

// Fault log reads and the check that no detector fired
class tk_detect_probe;

  localparam logic [31:0] DETECT_FAULTS = (32'(1) << FLT_STUCK) | (32'(1) << FLT_OPEN) |
      (32'(1) << FLT_SHORT);

  tk_env env;
  tk_scoreboard sb;

  // Entries of the last read, oldest first
  logic [31:0] entry_time[$];
  logic [31:0] entry_word[$];

  function new(tk_env env);
    this.env = env;
    this.sb = env.sb;
  endfunction

  static function bit is_detector(fault_code_e code);
    return code == FLT_STUCK || code == FLT_OPEN || code == FLT_SHORT;
  endfunction

  static function fault_code_e entry_code(logic [31:0] word);
    return fault_code_e'(word[24:20]);
  endfunction

  task read_log();
    logic [31:0] status;
    logic [31:0] word0;
    logic [31:0] word1;
    int unsigned depth;
    int unsigned count;
    int unsigned oldest;
    entry_time.delete();
    entry_word.delete();
    depth = env.regs.log_depth();
    env.apb.read(ADDR_LOG_STATUS, status);
    count = status[15:8];
    oldest = (int'(status[7:0]) + depth - count) % depth;
    if (status[31:16] != 0) sb.info("log_overflow", real'(status[31:16]), "entries");
    for (int unsigned age = 0; age < count; age++) begin
      int unsigned slot;
      fault_code_e code;
      slot = (oldest + age) % depth;
      env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * slot), word0);
      env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * slot + 4), word1);
      code = entry_code(word1);
      $display("LOG %0d slot %0d: t %0d us %s ch %0d value 0x%04h", age, slot, word0, code.name(),
               word1[19:16], word1[15:0]);
      sb.check(!word1[31], "log_entry_clean", $sformatf("slot %0d flagged uncorrectable", slot));
      entry_time.push_back(word0);
      entry_word.push_back(word1);
    end
  endtask

  function int unsigned detector_entries();
    int unsigned count;
    count = 0;
    foreach (entry_word[i]) if (is_detector(entry_code(entry_word[i]))) count++;
    return count;
  endfunction

  // Index of the first entry with the code and channel, -1 when there is none
  function int find(fault_code_e code, int unsigned channel);
    foreach (entry_word[i]) begin
      if (entry_code(entry_word[i]) == code && entry_word[i][19:16] == channel) return i;
    end
    return -1;
  endfunction

  task count_retired(output int unsigned count);
    logic [31:0] roles;
    env.apb.read(ADDR_ROLES, roles);
    count = 0;
    for (int k = 0; k < env.num_ch; k++) if (roles[4*k+:3] == ROLE_RETIRED) count++;
  endtask

  task read_role(int unsigned channel, output role_e role);
    logic [31:0] roles;
    env.apb.read(ADDR_ROLES, roles);
    role = role_e'(roles[4*channel+:3]);
  endtask

  // A healthy run: no detector status bit, no detector entry and no retirement
  task check_quiet(string label);
    logic [31:0] faults;
    int unsigned retired;
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check((faults & DETECT_FAULTS) == 0, {label, "_detector_status"}, $sformatf(
             "FAULT_STATUS 0x%08h", faults));
    read_log();
    sb.measure_max({label, "_detector_entries"}, real'(detector_entries()), 0.0, "entries");
    count_retired(retired);
    sb.measure_max({label, "_retired_channels"}, real'(retired), 0.0, "channels");
  endtask

endclass

// Existing stimulus with the quiet check added at the end
class tk_test_detect_quiet_load_step extends tk_test_load_step;
  tk_detect_probe probe;
  function new(tk_env env);
    super.new(env);
    probe = new(env);
  endfunction
  virtual task run();
    super.run();
    probe.check_quiet("quiet");
  endtask
endclass

class tk_test_detect_quiet_startup extends tk_test_startup;
  tk_detect_probe probe;
  function new(tk_env env);
    super.new(env);
    probe = new(env);
  endfunction
  virtual task run();
    super.run();
    probe.check_quiet("quiet");
  endtask
endclass

class tk_test_detect_quiet_light_load extends tk_test_light_load;
  tk_detect_probe probe;
  function new(tk_env env);
    super.new(env);
    probe = new(env);
  endfunction
  virtual task run();
    super.run();
    probe.check_quiet("quiet");
  endtask
endclass

class tk_test_detect_quiet_soft_stop extends tk_test_soft_stop;
  tk_detect_probe probe;
  function new(tk_env env);
    super.new(env);
    probe = new(env);
  endfunction
  virtual task run();
    super.run();
    probe.check_quiet("quiet");
  endtask
endclass

// Faults, spare cover and the quiet runs of our own
class tk_test_detect extends tk_test_rail;

  localparam int unsigned SHARE_PERIODS = 20;

  tk_detect_probe probe;
  int unsigned period;
  int unsigned next_spare;

  // Expected outcome of the fault being watched
  fault_code_e expect_code;
  int unsigned expect_condition;
  int expect_value;
  logic [31:0] fault_us;
  logic [31:0] retired_us;

  // Transient override met by a running stuck or open count
  int unsigned override_periods;
  longint unsigned override_cycles;
  longint unsigned allon_cycles;
  bit override_in_period;
  bit watching_override;

  function new(tk_env env);
    super.new(env, "detect");
    probe = new(env);
  endfunction

  function int neg_limit_lsb();
    reg_ocp_t ocp;
    ocp = env.regs.active[REG_OCP];
    return int'(ocp.neg_limit);
  endfunction

  function int short_rise_lsb();
    reg_detect_t detect;
    detect = env.regs.active[REG_DETECT];
    return int'(detect.short_rise);
  endfunction

  // Makes the fault and sets the code, the condition and the stuck value it must log
  function void make_fault(int unsigned channel, string form, real share_a);
    int stuck;
    stuck = -1000;
    expect_value = -1000;
    case (form)
      "stuck": begin
        stuck = int'(tk_stage_model::current_code(share_a));
        expect_code = FLT_STUCK;
        expect_condition = 0;
      end
      "pinned": begin
        stuck = 511;
        expect_code = FLT_STUCK;
        expect_condition = 1;
      end
      "stuck_zero": begin
        stuck = 0;
        expect_code = FLT_OPEN;
        expect_condition = 0;
      end
      "stuck_high": begin
        stuck = 400;
        expect_code = FLT_SHORT;
        expect_condition = 2;
      end
      "open": begin
        env.stages.inject(channel, STAGE_FAULT_OPEN);
        expect_code = FLT_OPEN;
        expect_condition = 0;
        expect_value = 0;
      end
      "short": begin
        env.stages.inject(channel, STAGE_FAULT_SHORT);
        expect_code = FLT_SHORT;
        expect_condition = 0;
      end
      "short_low": begin
        env.plant.shorted_low_side[channel] = 1'b1;
        expect_code = FLT_SHORT;
        expect_condition = 1;
      end
      default: begin
        sb.check(1'b0, "detect_form", $sformatf("unknown fault form %s", form));
      end
    endcase
    if (stuck != -1000) begin
      env.stages.inject(channel, STAGE_FAULT_STUCK_SENSOR);
      env.stages.stuck_value[channel] = isense_t'(stuck);
      expect_value = stuck;
    end
  endfunction

  function int unsigned touched_periods();
    return override_periods + (override_in_period ? 1 : 0);
  endfunction

  // A stuck or open count needs its field's number of counted periods after the partial period
  // of the fault. Every period that the override touches holds the count and adds one more. The
  // decision tick is then at most stuck_periods (open_periods) + 1 + touched periods after the
  // fault, and the release waits for the end of the next pulse, at most one more period and the
  // longest pulse. The pads are tri-stated and unbiased three cycles after the release.
  function real override_bound(string form);
    reg_detect_time_t detect;
    int unsigned count;
    detect = env.regs.active[REG_DETECT_TIME];
    count = (form == "open" || form == "stuck_zero" || form == "open_override") ?
        detect.open_periods : detect.stuck_periods;
    if (count == 0) count = 1;
    return real'(count + 1 + touched_periods() + 1);
  endfunction

  // Counts the periods in which the transient path overrode the duty in at least one cycle
  task watch_override();
    watching_override = 1'b1;
    override_periods = 0;
    override_cycles = 0;
    allon_cycles = 0;
    override_in_period = 1'b0;
    fork
      while (watching_override) begin
        env.wait_cycles(1);
        if (env.oif.trans_ctrl.allon === 1'b1 || env.oif.trans_ctrl.blank === 1'b1) begin
          override_cycles++;
          if (env.oif.trans_ctrl.allon === 1'b1) allon_cycles++;
          override_in_period = 1'b1;
        end
        if (env.oif.period_tick === 1'b1) begin
          if (override_in_period) override_periods++;
          override_in_period = 1'b0;
        end
      end
    join_none
  endtask

  task wait_ticks(int unsigned count);
    int unsigned seen;
    seen = 0;
    while (seen < count) begin
      env.wait_cycles(1);
      if (env.oif.period_tick === 1'b1) seen++;
    end
  endtask

  // Waits until the channel's bias and drive are both low at the pads and checks the time against
  // the form's bound
  task watch_retire(int unsigned channel, string form, longint unsigned fault_cycle, string label);
    longint unsigned crossing;
    longint unsigned reference;
    longint unsigned off_cycle;
    real bound;
    real width;
    bit crossed;
    int unsigned allon_high;
    int unsigned own_run;
    int unsigned own_width;
    crossed = 1'b0;
    crossing = 0;
    allon_high = 0;
    own_run = 0;
    own_width = 0;
    while (!(env.rif.pad_bias_en[channel] !== 1'b1 && env.rif.pad_pwm_en[channel] !== 1'b1) &&
           env.cycle - fault_cycle < 300 * CLK_PER_US) begin
      env.wait_cycles(1);
      if (!crossed && env.plant.phase_a[channel] < -(real'(neg_limit_lsb()) + 0.5) * 0.05) begin
        crossed = 1'b1;
        crossing = env.cycle;
      end

      // An all-on that holds the pins high adds its length to the SHORT bound, and the
      // channel's own pulse is its high time outside the all-on
      if (env.rif.pad_pwm[channel] === 1'b1 && env.rif.pad_pwm_en[channel] === 1'b1) begin
        if (env.oif.trans_ctrl.allon === 1'b1) allon_high++;
        else own_run++;
      end else begin
        if (own_run > own_width) own_width = own_run;
        own_run = 0;
      end
    end
    if (own_run > own_width) own_width = own_run;
    off_cycle = env.cycle;
    env.retired[channel] = 1'b1;
    env.apb.read(ADDR_TIMESTAMP, retired_us, 0);
    sb.check(env.rif.pad_bias_en[channel] !== 1'b1 && env.rif.pad_pwm_en[channel] !== 1'b1,
             {label, "_retired"}, $sformatf("channel %0d still biased or driven 300 us after the fault",
             channel));

    width = real'(env.pulses.max_high[channel]);
    reference = fault_cycle;
    case (form)
      "stuck", "pinned", "open", "stuck_zero", "stuck_override", "open_override": begin
        bound = override_bound(form) * period + width + 3.0;
        sb.info({label, "_override_periods"}, real'(touched_periods()), "periods");
        sb.info({label, "_bound_periods"}, override_bound(form), "periods");
      end
      "stuck_high": bound = 2.0 * period + width + 3.0;
      "short": begin
        bound = real'(own_width) + 75.0 + real'(allon_high);
        if (width + 75.0 > bound) bound = width + 75.0;
        sb.info({label, "_allon_high_cycles"}, real'(allon_high), "cycles");
      end
      default: begin
        bound = 51.0;
        sb.check(crossed, {label, "_negative_crossing"}, "the phase current never passed the limit");
        if (crossed) reference = crossing;
        sb.info({label, "_fault_to_crossing_cycles"}, real'(crossing - fault_cycle), "cycles");
      end
    endcase
    sb.info({label, "_longest_pulse_counts"}, width, "counts");
    sb.measure_max({label, "_retire_cycles"}, real'(off_cycle - reference), bound, "cycles");
  endtask

  // The log must hold the fault with its code, channel and value
  function void check_entry(int unsigned channel, string label);
    int index;
    logic [15:0] value;
    int sample;
    index = probe.find(expect_code, channel);
    sb.check(index >= 0, {label, "_logged"}, $sformatf("no %s entry for channel %0d",
             expect_code.name(), channel));
    if (index < 0) return;
    value = probe.entry_word[index][15:0];
    sb.measure_band({label, "_time_us"}, real'(probe.entry_time[index]), real'(fault_us),
                    real'(retired_us), "us");
    sample = int'($signed(value[11:0]));
    sb.measure_band({label, "_value_top_bits"}, real'(value[15:14]), 0.0, 0.0, "");
    sb.measure_band({label, "_condition"}, real'(value[13:12]), real'(expect_condition),
                    real'(expect_condition), "");
    if (expect_value != -1000) begin
      sb.measure_band({label, "_sample"}, real'(sample), real'(expect_value), real'(expect_value),
                      "LSB");
    end else if (expect_condition == 0) begin
      sb.measure_band({label, "_sample"}, real'(sample), real'(short_rise_lsb()), 511.0, "LSB");
    end else begin
      sb.measure_band({label, "_sample"}, real'(sample), -512.0, real'(-neg_limit_lsb() - 1), "LSB");
    end
  endfunction

  // Time from the start of the load change, or from regulation, to the fault. Extensions place it
  // against a pin event instead.
  virtual task wait_fault_instant(int unsigned channel, real default_us);
    if (default_us > 0.0) env.wait_us(default_us);
  endtask

  virtual task regulate_at(real load_a);
    real took_us;
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(4.0 * active_count, 10.0);
    env.wait_us(100.0);
    env.plant.set_load(load_a, 10.0);
    env.wait_us(150.0);
    env.pulses.clear_counts();
    measure_regulation("before_fault", 0.0, 20.0, 0.01);
  endtask

  // One fault at 12 A, at full load or in the middle of the step, and its spare cover
  task fault_run();
    int unsigned channel;
    int unsigned spare;
    string form;
    string load;
    real load_a;
    real share_a;
    longint unsigned fault_cycle;
    longint unsigned window;
    bit joined;
    bit use_ch[MAX_CH];
    role_e role;
    logic [31:0] faults;
    reg_trans_t trans;
    int unsigned trans_level;
    int unsigned trans_slope;
    int unsigned trans_span;
    bit override;
    real override_to_a;
    int unsigned override_after;
    real override_from_a;
    if (!$value$plusargs("fault_ch=%d", channel)) channel = 1;
    if (!$value$plusargs("detect_fault=%s", form)) form = "open";
    if (!$value$plusargs("detect_load=%s", load)) load = "low";
    override = $value$plusargs("override_to_a=%f", override_to_a);
    if (!$value$plusargs("override_after=%d", override_after)) override_after = 2;

    // Transient thresholds written before the start, when level and slope are given
    if ($value$plusargs("trans_level=%d", trans_level) &&
        $value$plusargs("trans_slope=%d", trans_slope)) begin
      trans = env.regs.get(REG_TRANS);
      trans.level_thr = 9'(trans_level);
      trans.slope_thr = 8'(trans_slope);
      if ($value$plusargs("trans_span=%d", trans_span)) trans.span_thr = 8'(trans_span);
      env.apb.write_reg(REG_TRANS, trans);
    end
    spare = active_count;
    load_a = load == "full" ? 8.0 * active_count : 2.0 * active_count;
    if ($value$plusargs("detect_load_a=%f", override_from_a)) load_a = override_from_a;
    regulate_at(load_a);
    share_a = load_a / real'(active_count);

    // The step runs 1 us, and the fault comes half-way through it
    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    if (load == "step") begin
      env.plant.set_load(6.0 * active_count, 4.0 * active_count);
      env.apb.read(ADDR_TIMESTAMP, fault_us, 0);
      wait_fault_instant(channel, 0.5);
      share_a = 4.0;
    end else begin
      env.apb.read(ADDR_TIMESTAMP, fault_us, 0);
      wait_fault_instant(channel, 0.0);
    end
    make_fault(channel, form, share_a);
    fault_cycle = env.cycle;
    if (override) begin
      // Load step a few periods into the count, so that the all-on falls inside it
      watch_override();
      fork
        begin
          wait_ticks(override_after);
          $display("[%0t] load step %0.1f A to %0.1f A", $time, load_a, override_to_a);
          env.plant.set_load(override_to_a, override_to_a - load_a);
          env.wait_us(50.0);
          env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03),
                         env.plant.vout_v);
        end
      join_none
      watch_retire(channel, {form, "_override"}, fault_cycle, "fault");
      sb.measure_min("override_periods_before_retire", real'(touched_periods()), 1.0, "periods");
      sb.info("retire_us", real'(env.cycle - fault_cycle) / real'(CLK_PER_US), "us");
      env.wait_us(100.0);
      watching_override = 1'b0;
      sb.info("override_periods_total", real'(touched_periods()), "periods");
      sb.info("override_cycles_total", real'(override_cycles), "cycles");
      sb.measure_min("override_allon_cycles", real'(allon_cycles), 1.0, "cycles");
    end else begin
      watch_override();
      watch_retire(channel, form, fault_cycle, "fault");
      watching_override = 1'b0;
    end

    joined = 1'b0;
    while (env.cycle - fault_cycle < 500 * CLK_PER_US) begin
      env.wait_cycles(16);
      if (env.pulses.pulses[spare] > 16) begin
        joined = 1'b1;
        break;
      end
    end
    sb.check(joined, "spare_joined", $sformatf("spare %0d not switching within 500 us", spare));
    if (joined) sb.info("spare_switching_us", real'(env.cycle - fault_cycle) / real'(CLK_PER_US), "us");

    // Shares over the whole periods that end 500 us after the fault
    window = SHARE_PERIODS * period;
    while (env.cycle - fault_cycle < 500 * CLK_PER_US - window) env.wait_cycles(1);
    env.share.start();
    env.pulses.clear_counts();
    env.wait_cycles(window);
    sb.measure_band("fault_vout_min_mv", env.vmon.window_min_v * 1000.0,
                    (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_band("fault_vout_max_mv", env.vmon.window_max_v * 1000.0,
                    (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    for (int k = 0; k < MAX_CH; k++) begin
      use_ch[k] = (k < env.num_ch) && !env.retired[k] && (env.pulses.pulses[k] > 0);
      if (use_ch[k]) sb.info($sformatf("share_ch%0d_a", k), env.share.mean_a(k), "A");
    end
    sb.measure_max("share_spread_pct", env.share.spread(use_ch) * 100.0, 10.0, "%");
    probe.read_role(spare, role);
    sb.check(role == ROLE_ACTIVE, "spare_active", $sformatf("spare %0d reads %s at 500 us", spare,
             role.name()));
    probe.read_role(channel, role);
    sb.check(role == ROLE_RETIRED, "channel_retired", $sformatf("channel %0d reads %s", channel,
             role.name()));

    // Log and sticky bits
    probe.read_log();
    sb.measure_band("detector_entries", real'(probe.detector_entries()), 1.0, 1.0, "entries");
    check_entry(channel, "entry");
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[expect_code], "status_bit", $sformatf("FAULT_STATUS 0x%08h", faults));
    sb.check((faults & tk_detect_probe::DETECT_FAULTS) == (32'(1) << expect_code), "status_only_bit",
             $sformatf("FAULT_STATUS 0x%08h", faults));
    sb.check(!faults[FLT_SPARE_EXHAUSTED], "status_no_exhausted", $sformatf("FAULT_STATUS 0x%08h",
             faults));
    check_pins("detect");
  endtask

  // Primaries fail one after the other until no spare is left
  task exhaust_run();
    int unsigned channels[$];
    string forms[$];
    real load_a;
    longint unsigned fault_cycle;
    longint unsigned start;
    logic [31:0] faults;
    logic [31:0] status;
    role_e role;
    int index;
    int last_fault_index;
    logic [31:0] fault_times[$];
    logic [31:0] retired_times[$];
    if (env.num_ch == SMALL_NUM_CH) begin
      channels = '{0, 1};
      forms = '{"open", "stuck"};
    end else begin
      channels = '{1, 3, 4};
      forms = '{"open", "short", "stuck"};
    end
    load_a = 8.0 * real'(active_count - 1);
    regulate_at(load_a);

    foreach (channels[i]) begin
      string label;
      label = $sformatf("fault%0d", i);
      env.apb.read(ADDR_TIMESTAMP, fault_us, 0);
      make_fault(channels[i], forms[i], load_a / real'(active_count));
      fault_cycle = env.cycle;
      watch_retire(channels[i], forms[i], fault_cycle, label);
      fault_times.push_back(fault_us);
      retired_times.push_back(retired_us);
      if (i + 1 < channels.size()) begin
        // The next spare must be ACTIVE before the next fault
        start = env.cycle;
        do begin
          env.wait_us(5.0);
          probe.read_role(active_count + i, role);
        end while (role != ROLE_ACTIVE && env.cycle - start < 1000 * CLK_PER_US);
        sb.check(role == ROLE_ACTIVE, {label, "_spare_active"}, $sformatf("spare %0d reads %s",
                 active_count + i, role.name()));
        env.apb.read(ADDR_FAULT_STATUS, faults);
        sb.check(!faults[FLT_SPARE_EXHAUSTED], {label, "_not_exhausted"}, $sformatf(
                 "FAULT_STATUS 0x%08h", faults));
        env.wait_us(50.0);
      end
    end

    // Last fault with no spare left
    start = env.cycle;
    do begin
      env.apb.read(ADDR_FAULT_STATUS, faults, 0);
    end while (!faults[FLT_SPARE_EXHAUSTED] && env.cycle - start < 100 * CLK_PER_US);
    sb.check(faults[FLT_SPARE_EXHAUSTED], "exhausted_status", $sformatf("FAULT_STATUS 0x%08h",
             faults));
    env.wait_us(200.0);
    env.pulses.clear_counts();
    measure_regulation("fewer_phases", 0.0, 50.0, 0.01);
    sb.measure_band("fewer_phases_switching", real'(switching_now(5.0)), real'(active_count - 1),
                    real'(active_count - 1), "phases");
    env.apb.read(ADDR_STATUS, status);
    sb.measure_band("fewer_phases_n_active", real'(status[11:8]), real'(active_count - 1),
                    real'(active_count - 1), "phases");

    probe.read_log();
    sb.measure_band("detector_entries", real'(probe.detector_entries()), real'(channels.size()),
                    real'(channels.size()), "entries");
    last_fault_index = -1;
    foreach (channels[i]) begin
      case (forms[i])
        "open": begin
          expect_code = FLT_OPEN;
          expect_condition = 0;
          expect_value = 0;
        end
        "short": begin
          expect_code = FLT_SHORT;
          expect_condition = 0;
          expect_value = -1000;
        end
        default: begin
          expect_code = FLT_STUCK;
          expect_condition = 0;
          expect_value = int'(tk_stage_model::current_code(load_a / real'(active_count)));
        end
      endcase
      fault_us = fault_times[i];
      retired_us = retired_times[i];
      check_entry(channels[i], $sformatf("fault%0d_entry", i));
      index = probe.find(expect_code, channels[i]);
      if (index > last_fault_index) last_fault_index = index;
    end
    index = probe.find(FLT_SPARE_EXHAUSTED, 15);
    sb.check(index >= 0, "exhausted_logged", "no SPARE_EXHAUSTED entry with channel 15");
    if (index >= 0) begin
      sb.measure_band("exhausted_value", real'(probe.entry_word[index][15:0]), 0.0, 0.0, "");
      sb.check(index > last_fault_index, "exhausted_after_last_fault", $sformatf(
               "SPARE_EXHAUSTED at entry %0d, last fault at entry %0d", index, last_fault_index));
    end
    check_pins("exhaust");
  endtask

  // Shedding and adding on a slow ramp, with pulse skipping off
  task shed_run();
    reg_ctrl_t ctrl;
    real took_us;
    real high_a;
    logic [31:0] status;
    int unsigned n;
    int unsigned lowest_before;
    int unsigned highest;
    int unsigned lowest_after;
    bit reached_full;
    longint unsigned start;
    ctrl = env.regs.get(REG_CTRL);
    ctrl.shed_en = 1'b1;
    write_ctrl(ctrl);
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(2.0, 10.0);
    env.wait_us(100.0);

    high_a = 8.0 * active_count;
    lowest_before = 15;
    lowest_after = 15;
    highest = 0;
    reached_full = 1'b0;
    env.plant.set_load(high_a, 0.2);
    start = env.cycle;
    while (env.cycle - start < longint'((2.0 * (high_a - 2.0) / 0.2 + 200.0) * CLK_PER_US)) begin
      if (env.cycle - start >= longint'(((high_a - 2.0) / 0.2 + 100.0) * CLK_PER_US) &&
          env.plant.load_target_a > 2.0) begin
        env.plant.set_load(2.0, 0.2);
      end
      env.wait_us(2.0);
      env.apb.read(ADDR_STATUS, status, 0);
      n = status[11:8];
      if (n > highest) highest = n;
      if (!reached_full && n < lowest_before) lowest_before = n;
      if (n == active_count) reached_full = 1'b1;
      if (reached_full && n < lowest_after) lowest_after = n;
    end
    sb.measure_max("shed_lowest_n_before", real'(lowest_before), real'(active_count - 1), "phases");
    sb.measure_band("shed_highest_n", real'(highest), real'(active_count), real'(active_count),
                    "phases");
    sb.measure_max("shed_lowest_n_after", real'(lowest_after), real'(active_count - 1), "phases");
    probe.check_quiet("quiet");
    check_pins("shed");
  endtask

  // Release from 36 A to 12 A with transient thresholds that start a blank
  task release_run();
    reg_trans_t trans;
    logic [31:0] iout;
    int unsigned events_before;
    real took_us;
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(6.0 * active_count, 10.0);
    measure_regulation("before_release", 150.0, 20.0, 0.01);
    trans = env.regs.get(REG_TRANS);
    trans.level_thr = 9'd10;
    trans.slope_thr = 8'd1;
    env.apb.write_reg(REG_TRANS, trans);
    env.apb.commit();
    env.wait_us(50.0);
    env.apb.read(ADDR_IOUT_STATUS, iout);
    events_before = iout[31:16];
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    env.plant.set_load(2.0 * active_count, 4.0 * active_count);
    env.wait_us(200.0);
    env.apb.read(ADDR_IOUT_STATUS, iout);
    sb.info("release_transient_events", real'(int'(iout[31:16]) - int'(events_before)), "events");
    sb.info("release_vout_max_mv", env.vmon.window_max_v * 1000.0, "mV");
    sb.info("release_vout_min_mv", env.vmon.window_min_v * 1000.0, "mV");
    probe.check_quiet("quiet");
    check_pins("release");
  endtask

  virtual task run();
    string mode;
    reg_dpwm_t dpwm;
    dpwm = env.regs.active[REG_DPWM];
    period = dpwm.period;
    if (!$value$plusargs("detect_case=%s", mode)) mode = "fault";
    case (mode)
      "exhaust": exhaust_run();
      "shed": shed_run();
      "release": release_run();
      default: fault_run();
    endcase
  endtask

endclass

function automatic tk_test tk_detect_make(tk_env env);
  string mode;
  tk_test_detect_quiet_load_step load_step;
  tk_test_detect_quiet_startup startup;
  tk_test_detect_quiet_light_load light_load;
  tk_test_detect_quiet_soft_stop soft_stop;
  tk_test_detect detect;
  if (!$value$plusargs("detect_case=%s", mode)) mode = "fault";
  case (mode)
    "quiet_load_step": begin
      load_step = new(env);
      return load_step;
    end
    "quiet_startup": begin
      startup = new(env);
      return startup;
    end
    "quiet_light_load": begin
      light_load = new(env);
      return light_load;
    end
    "quiet_soft_stop": begin
      soft_stop = new(env);
      return soft_stop;
    end
    default: begin
      detect = new(env);
      return detect;
    end
  endcase
endfunction
