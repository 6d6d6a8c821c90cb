// Top-level tests

class tk_test;

  tk_env env;
  tk_scoreboard sb;
  string name;
  real target_v = 0.8;
  int unsigned active_count;
  int unsigned spare_count;

  function new(tk_env env, string name);
    reg_phase_t phase;
    this.env = env;
    this.sb = env.sb;
    this.name = name;
    phase = env.regs.get(REG_PHASE);
    active_count = phase.active_count;
    spare_count = phase.spare_count;
  endfunction

  virtual task run();
  endtask

  function real band_v(real fraction);
    return target_v * fraction;
  endfunction

  // Configuration writes are shadowed until start_rail commits them
  task write_field_phase(int unsigned active, int unsigned spares);
    reg_phase_t phase;
    phase = env.regs.get(REG_PHASE);
    phase.active_count = 4'(active);
    phase.spare_count = 2'(spares);
    env.apb.write_reg(REG_PHASE, phase);
    active_count = active;
    spare_count  = spares;
  endtask

  task write_ctrl(reg_ctrl_t value);
    env.apb.write_reg(REG_CTRL, value);
  endtask

  // The soft-start charge current is 240 A / ramp_div on 3 mF. We keep it near 4 A per phase, because a
  // faster ramp on few phases trips the per-phase overcurrent limit.
  task start_rail(int unsigned ramp_div = 0);
    reg_ctrl_t   ctrl;
    reg_vout_t   vout;
    int unsigned bank;
    if (ramp_div == 0) void'($value$plusargs("ramp_div=%d", ramp_div));
    if (ramp_div == 0) ramp_div = (active_count >= 6) ? 10 : (60 + active_count - 1) / active_count;
    env.apb.write_reg(REG_RAMP, 32'(ramp_div));
    ctrl = env.regs.get(REG_CTRL);
    ctrl.sw_en = 1'b1;
    if ($value$plusargs("bank_sel=%d", bank)) ctrl.bank_sel = bank[0];
    write_ctrl(ctrl);
    vout = env.regs.get(REG_VOUT);
    target_v = real'(vout.target_mv) / 1000.0;
    env.apb.commit();
    env.regs.rail_running = 1'b1;
  endtask

  task wait_pgood(real timeout_us, output real took_us);
    longint unsigned start;
    start = env.cycle;
    while (env.rif.pgood !== 1'b1 && env.cycle - start < longint'(timeout_us * CLK_PER_US)) begin
      env.wait_cycles(1);
    end
    took_us = real'(env.cycle - start) / real'(CLK_PER_US);
    sb.check(env.rif.pgood === 1'b1, "pgood", $sformatf("no power-good within %.1f us", timeout_us
             ));
    if (env.rif.pgood !== 1'b1) show_status("no_pgood");
  endtask

  // Status registers, printed to help the reader of a failing log
  task show_status(string label);
    logic [31:0] status;
    logic [31:0] faults;
    logic [31:0] roles;
    env.apb.read(ADDR_STATUS, status);
    env.apb.read(ADDR_FAULT_STATUS, faults);
    env.apb.read(ADDR_ROLES, roles);
    $display("STATUS %s: STATUS 0x%08h FAULT_STATUS 0x%08h ROLES 0x%08h Vout %.1f mV", label,
             status, faults, roles, env.plant.vout_v * 1000.0);
  endtask

  // Mean and extremes of Vout over a window, against a band around the target
  task measure_regulation(string label, real settle_us, real window_us, real fraction);
    real mean_v;
    env.wait_us(settle_us);
    env.vmon.start(env.cycle, target_v - band_v(fraction), target_v + band_v(fraction),
                   env.plant.vout_v);
    env.wait_us(window_us);
    mean_v = env.vmon.mean_v();
    sb.measure_band({label, "_mean_mv"}, mean_v * 1000.0, (target_v - band_v(fraction)) * 1000.0,
                    (target_v + band_v(fraction)) * 1000.0, "mV");
    sb.measure_band({label, "_min_mv"}, env.vmon.window_min_v * 1000.0, (target_v - band_v(fraction
                    )) * 1000.0, (target_v + band_v(fraction)) * 1000.0, "mV");
    sb.measure_band({label, "_max_mv"}, env.vmon.window_max_v * 1000.0, (target_v - band_v(fraction
                    )) * 1000.0, (target_v + band_v(fraction)) * 1000.0, "mV");
  endtask

  task check_pins(string label);
    show_status("end");
    sb.measure_max({label, "_pulse_violations"}, real'(env.pulses.violations()), 0.0, "count");
    if (env.pulses.first_violation != "") $display("  first: %s", env.pulses.first_violation);
    sb.measure_max({label, "_retired_driven"}, real'(env.retired_violations), 0.0, "cycles");
  endtask

  // Channels from first upward must stay unbiased and undriven
  function void check_idle_from(int unsigned first, string label);
    for (int k = first; k < env.num_ch; k++) begin
      sb.check(
          env.rif.pad_bias_en[k] !== 1'b1 && env.pulses.pulses[k] == 0, {label, "_idle"}, $sformatf(
          "channel %0d biased %0d with %0d pulses", k, env.rif.pad_bias_en[k], env.pulses.pulses[k]
          ));
    end
  endfunction

  // Interleave of the switching channels against k * PERIOD / N
  function void check_offsets(string label, int unsigned period);
    int unsigned channels[$];
    int unsigned used;
    real error;
    for (int k = 0; k < env.num_ch; k++) begin
      if (env.pulses.pulses[k] > 8) channels.push_back(k);
    end
    sb.check(channels.size() > 0, {label, "_switching"}, "no channel switching");
    foreach (channels[i]) begin
      if (i == 0) continue;
      error = env.pulses.offset_error(channels[0], channels[i], real'(i) * real'(period) /
                                      real'(channels.size()), period, used);
      if (error < 0.0) error = -error;
      sb.measure_max($sformatf("%s_offset_err_ch%0d", label, channels[i]), error, 1.0 / 16.0,
                     "count");
      sb.check(used >= 16, {label, "_offset_samples"}, $sformatf(
               "channel %0d has %0d turn-ons", channels[i], used));
    end
  endfunction

  // Sticky fault bits that a healthy run must not raise
  task check_no_faults(string label);
    logic [31:0] status;
    logic [31:0] unexpected;
    env.apb.read(ADDR_FAULT_STATUS, status);
    unexpected = status & ((32'(1) << FLT_OV) | (32'(1) << FLT_UV) | (32'(1) << FLT_OC_TOTAL) |
                           (32'(1) << FLT_OC_PHASE) | (32'(1) << FLT_NEG_CURRENT) | (32'(1) << FLT_HICCUP) |
                           (32'(1) << FLT_LATCHED) | (32'(1) << FLT_START_FAIL));
    sb.check(unexpected == 0, {label, "_no_faults"}, $sformatf("FAULT_STATUS 0x%08h", status));
  endtask

  function int unsigned switching_now(real window_us);
    return env.pulses.switching_count(env.cycle, longint'(window_us * CLK_PER_US));
  endfunction

endclass

// Start-up to 0.8 V and regulation at several loads
class tk_test_startup extends tk_test;

  function new(tk_env env);
    super.new(env, "startup");
  endfunction

  virtual task run();
    real took_us;
    real loads[3];
    reg_dpwm_t dpwm;
    reg_ocp_t ocp;
    int unsigned prebias_mv;
    real prebias_load_a;
    int unsigned active;
    bit use_ch[MAX_CH];
    logic [31:0] iout;
    reg_ctrl_t ctrl;
    if ($value$plusargs("active=%d", active)) write_field_phase(active, 0);
    loads[0] = 2.0;
    loads[1] = 4.0 * active_count;
    loads[2] = 8.0 * active_count;
    if (!$value$plusargs("prebias_mv=%d", prebias_mv)) prebias_mv = 0;
    if (!$value$plusargs("prebias_load_a=%f", prebias_load_a)) prebias_load_a = 0.0;

    // Pre-biased output, held there by nothing but the capacitor and a light load
    env.plant.vout_v = real'(prebias_mv) / 1000.0;
    env.plant.set_load(prebias_load_a, 1000.0);
    env.wait_us(2.0);
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    start_rail();
    wait_pgood(2000.0, took_us);
    sb.info("startup_to_pgood_us", took_us, "us");
    // The limit acts on samples 16 cycles apart, so the current may pass it by one interval of low-side slew
    ocp = env.regs.active[REG_OCP];
    sb.measure_min("startup_lowest_phase_a", env.plant.lowest_phase_a,
                   -0.05 * real'(ocp.neg_limit) - target_v / env.plant.inductance_h * ADC_SAMPLE_CYCLES * env.plant.step_s,
                   "A");
    if (prebias_mv > 0 && prebias_mv < 800) begin
      sb.measure_min("prebias_not_pulled_down_mv", env.vmon.window_min_v * 1000.0,
                     real'(prebias_mv) - 10.0, "mV");
    end
    if (real'(prebias_mv) < target_v * 1000.0) begin
      sb.measure_max("startup_peak_vout_mv", env.vmon.window_max_v * 1000.0,
                     (target_v + band_v(0.01)) * 1000.0, "mV");
    end else begin
      sb.info("startup_peak_vout_mv", env.vmon.window_max_v * 1000.0, "mV");
    end
    sb.info("startup_lowest_vout_mv", env.vmon.window_min_v * 1000.0, "mV");
    check_no_faults("startup");

    // The steps below are as fast as the transient path's design step, so they would start an
    // override, and the offsets and clock-enable share are figures of the linear loop
    env.apb.read(ADDR_IOUT_STATUS, iout);
    sb.measure_max("startup_transient_events", real'(iout[31:16]), 0.0, "count");
    ctrl = env.regs.get(REG_CTRL);
    ctrl.transient_en = 1'b0;
    write_ctrl(ctrl);
    env.apb.commit();
    foreach (loads[i]) begin
      env.plant.set_load(loads[i], 10.0);
      env.pulses.clear_counts();
      if (i == 1) begin
        env.gate_cycles = 0;
        foreach (env.gate_high[g]) env.gate_high[g] = 0;
        env.gate_counting = 1'b1;
      end
      env.wait_us(100.0);
      env.share.start();
      measure_regulation($sformatf("load_%0dA", int'(loads[i])), 50.0, 50.0, 0.01);
      env.gate_counting = 1'b0;
      for (int k = 0; k < MAX_CH; k++) use_ch[k] = k < active_count;
      sb.info($sformatf("load_%0dA_share_spread_pct", int'(loads[i])), 100.0 * env.share.spread(
              use_ch), "%");
      sb.measure_band($sformatf("load_%0dA_switching", int'(loads[i])), real'(switching_now(5.0)),
                      real'(active_count), real'(active_count), "phases");
    end
    dpwm = env.regs.active[REG_DPWM];
    check_offsets("startup", dpwm.period);

    // Linear mode: 10 of 16 cycles per sample and at most 2 per period for the loop, one in eight for scrub
    sb.measure_band("linear_vloop_gate_en_pct",
                    100.0 * real'(env.gate_high[0]) / real'(env.gate_cycles), 62.5,
                    62.5 + 200.0 / real'(dpwm.period), "%");
    sb.info("linear_bal_gate_en_pct", 100.0 * real'(env.gate_high[1]) / real'(env.gate_cycles),
            "%");
    sb.measure_band("linear_scrub_gate_en_pct",
                    100.0 * real'(env.gate_high[2]) / real'(env.gate_cycles), 12.4, 12.6, "%");
    check_idle_from(active_count, "spares");
    sb.check(env.rif.pgood === 1'b1, "pgood_held", "power-good dropped");
    sb.info("peak_phase_current_a", env.plant.peak_phase_a, "A");
    check_no_faults("regulation");
    check_pins("startup");
  endtask

endclass

// 12 A to 36 A in 1 us
class tk_test_load_step extends tk_test;

  function new(tk_env env);
    super.new(env, "load_step");
  endfunction

  virtual task run();
    real took_us;
    real before_v;
    real undershoot_mv;
    real settle_us;
    real low_a;
    real high_a;
    bit  target_case;
    int unsigned delay_cycles;

    // The requirement's step is 12 A to 36 A on six phases, and other builds take the same share per phase
    real slew_a_per_us;
    low_a = 2.0 * active_count;
    high_a = 6.0 * active_count;
    slew_a_per_us = high_a - low_a;
    target_case = active_count == 6;
    if ($value$plusargs("step_low_a=%f", low_a)) target_case = 1'b0;
    if ($value$plusargs("step_high_a=%f", high_a)) target_case = 1'b0;
    if ($value$plusargs("step_slew=%f", slew_a_per_us)) target_case = 1'b0;
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(low_a, 10.0);
    measure_regulation("before_step", 150.0, 20.0, 0.01);
    before_v = env.vmon.mean_v();

    // Moves the step against the sample grid and the switching period
    if ($value$plusargs("step_delay_cycles=%d", delay_cycles)) begin
      env.wait_cycles(delay_cycles);
      sb.info("step_delay_cycles", real'(delay_cycles), "cycles");
    end

    env.vmon.start(env.cycle, target_v - band_v(0.01), target_v + band_v(0.01), env.plant.vout_v);
    env.plant.set_load(high_a, slew_a_per_us);
    env.wait_us(100.0);
    undershoot_mv = ((before_v > target_v) ? before_v : target_v) - env.vmon.window_min_v;
    undershoot_mv = undershoot_mv * 1000.0;
    settle_us = real'(env.vmon.settle_cycles()) / real'(CLK_PER_US);
    if (target_case) begin
      sb.measure_max("step_undershoot_mv", undershoot_mv, 35.0, "mV");
      sb.measure_max("step_settle_1pct_us", settle_us, 25.0, "us");
    end else begin
      sb.info("step_undershoot_mv", undershoot_mv, "mV");
      sb.info("step_settle_1pct_us", settle_us, "us");
    end
    sb.info("step_low_a", low_a, "A");
    sb.info("step_high_a", high_a, "A");
    sb.info("step_min_vout_mv", env.vmon.window_min_v * 1000.0, "mV");
    measure_regulation("after_step", 0.0, 20.0, 0.01);
    check_no_faults("load_step");

    // Release back to the low load, reported only
    env.vmon.start(env.cycle, target_v - band_v(0.01), target_v + band_v(0.01), env.plant.vout_v);
    env.plant.set_load(low_a, slew_a_per_us);
    env.wait_us(100.0);
    sb.info("release_overshoot_mv", (env.vmon.window_max_v - target_v) * 1000.0, "mV");
    sb.info("release_settle_1pct_us", real'(env.vmon.settle_cycles()) / real'(CLK_PER_US), "us");
    check_pins("load_step");
  endtask

endclass

// ADC sample to channel duty registers
class tk_test_latency extends tk_test;

  function new(tk_env env);
    super.new(env, "latency");
  endfunction

  virtual task run();
    real took_us;
    reg_ctrl_t ctrl;
    int unsigned worst;
    int unsigned missing;
    int unsigned measured;
    duty_t duty_before[MAX_CH];
    logic [31:0] active_ctrl;
    int unsigned latency;
    bit all_changed;

    // Trim and transient overrides would move the duty between samples
    ctrl = env.regs.get(REG_CTRL);
    ctrl.trim_en = 1'b0;
    ctrl.transient_en = 1'b0;
    write_ctrl(ctrl);
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.apb.read(ADDR_ACTIVE_BASE + apb_addr_t'(4 * REG_CTRL), active_ctrl);
    env.plant.set_load(12.0, 10.0);
    env.wait_us(100.0);

    // Isolated impulses, because the compensator filters a sample-rate alternation down to almost nothing
    worst = 0;
    missing = 0;
    measured = 0;
    for (int s = 0; s < 24; s++) begin
      env.adc.forced_codes.push_back(adc_err_t'((s % 2 == 0) ? 12 : -12));

      // Cycle 0 is the one in which adc_valid is high at the port
      do begin
        @(negedge env.rif.clk);
        #1ps;
      end while (env.rif.adc_valid !== 1'b1);
      for (int k = 0; k < MAX_CH; k++) duty_before[k] = env.rif.chan_duty[k];
      latency = 0;
      all_changed = 1'b0;
      while (!all_changed && latency < 15) begin
        @(negedge env.rif.clk);
        #1ps;
        latency++;
        all_changed = 1'b1;
        for (int k = 0; k < active_count; k++) begin
          if (env.rif.chan_duty[k] === duty_before[k]) all_changed = 1'b0;
        end
      end
      for (int k = 0; k < active_count; k++) begin
        if (all_changed && (int'(env.rif.chan_duty[k]) - int'(duty_before[k]) < 50) &&
            (int'(duty_before[k]) - int'(env.rif.chan_duty[k]) < 50)) begin
          all_changed = 1'b0;
        end
      end
      if (!all_changed) missing++;
      else begin
        measured++;
        if (latency > worst) worst = latency;
      end

      // Let the states settle on the plant's own samples
      env.wait_cycles(8 * ADC_SAMPLE_CYCLES);
    end
    sb.measure_max("adc_to_duty_cycles", real'(worst), 8.0, "cycles");
    sb.measure_max("impulses_without_update", real'(missing), 0.0, "count");
    sb.check(measured > 0, "latency_measured", "no update seen");
    check_pins("latency");
  endtask

endclass

// Five and seven phases by configuration
class tk_test_interleave extends tk_test;

  function new(tk_env env);
    super.new(env, "interleave");
  endfunction

  virtual task run();
    real took_us;
    int unsigned active;
    int unsigned spares;
    int unsigned period;
    reg_dpwm_t dpwm;
    if (!$value$plusargs("active=%d", active)) active = active_count;
    if (!$value$plusargs("spares=%d", spares)) spares = 0;
    if (!$value$plusargs("period=%d", period)) period = 192;
    write_field_phase(active, spares);
    dpwm = env.regs.get(REG_DPWM);
    dpwm.period = count_t'(period);
    env.apb.write_reg(REG_DPWM, dpwm);
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(4.0 * active, 10.0);
    env.pulses.clear_counts();
    measure_regulation($sformatf("n%0d", active), 150.0, 100.0, 0.01);
    sb.measure_band($sformatf("n%0d_switching", active), real'(switching_now(5.0)), real'(active),
                    real'(active), "phases");
    check_offsets($sformatf("n%0d_p%0d", active, period), period);
    check_idle_from(active, "unused");
    check_pins("interleave");
  endtask

endclass

// A phase fault in the middle of a load step
class tk_test_phase_fault extends tk_test;

  function new(tk_env env);
    super.new(env, "phase_fault");
  endfunction

  virtual task run();
    real took_us;
    int unsigned channel;
    string kind;
    stage_fault_e fault;
    longint unsigned fault_cycle;
    longint unsigned bound;
    longint unsigned retire_cycles;
    bit retired_seen;
    if (!$value$plusargs("fault_ch=%d", channel)) channel = 2;
    if (!$value$plusargs("fault=%s", kind)) kind = "ready";
    case (kind)
      "ot": fault = STAGE_FAULT_OVERTEMP;
      "open": fault = STAGE_FAULT_OPEN;
      "short": fault = STAGE_FAULT_SHORT;
      "stuck": fault = STAGE_FAULT_STUCK_SENSOR;
      default: fault = STAGE_FAULT_READY_LOST;
    endcase

    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(2.0 * active_count, 10.0);
    measure_regulation("before_step", 150.0, 20.0, 0.01);

    // Fault half-way up the 1 us ramp, 12 A to 36 A on six phases
    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    env.plant.set_load(6.0 * active_count, 4.0 * active_count);
    env.wait_us(0.5);
    env.stages.inject(channel, fault);
    fault_cycle = env.cycle;

    // Detection bound: synchronizer and decision for ready, the persistence count for the others
    bound = fault == STAGE_FAULT_OVERTEMP ? 12 * 80 : (fault == STAGE_FAULT_READY_LOST ? 8 : 40 * 192);
    retired_seen = 1'b0;
    while (env.cycle - fault_cycle < 2 * bound + 1000) begin
      env.wait_cycles(1);
      if (env.rif.pad_bias_en[channel] !== 1'b1) begin
        retired_seen = 1'b1;
        break;
      end
    end
    retire_cycles = env.cycle - fault_cycle;
    sb.check(retired_seen, "fault_retired", $sformatf("channel %0d still biased", channel));
    sb.measure_max("fault_to_bias_off_cycles", real'(retire_cycles), real'(bound), "cycles");
    env.retired[channel] = 1'b1;

    env.wait_us(150.0);
    sb.info("fault_step_min_vout_mv", env.vmon.window_min_v * 1000.0, "mV");
    sb.info("fault_step_undershoot_mv", (target_v - env.vmon.window_min_v) * 1000.0, "mV");
    env.pulses.clear_counts();
    measure_regulation("recovered", 0.0, 50.0, 0.01);
    sb.measure_min("recovered_switching", real'(switching_now(5.0)), real'(active_count - 1),
                   "phases");
    sb.check(env.pulses.pulses[channel] == 0, "faulted_idle", "faulted channel still switching");
    check_pins("phase_fault");
  endtask

endclass

// A spare covers a failed phase at full load
class tk_test_spare_swap extends tk_test;

  // Share window in switching periods, as the specification gives it
  localparam int unsigned SHARE_PERIODS = 20;

  function new(tk_env env);
    super.new(env, "spare_swap");
  endfunction

  // Ready loss on a channel, which must lose its bias within the bound
  task fail_channel(int unsigned channel, string label);
    longint unsigned start;
    env.stages.inject(channel, STAGE_FAULT_READY_LOST);
    start = env.cycle;
    while (env.rif.pad_bias_en[channel] === 1'b1 && env.cycle - start < 1000) env.wait_cycles(1);
    sb.measure_max({label, "_bias_off_cycles"}, real'(env.cycle - start), 8.0, "cycles");
    env.retired[channel] = 1'b1;
  endtask

  virtual task run();
    real took_us;
    int unsigned channel;
    int unsigned spare;
    longint unsigned fault_cycle;
    bit joined;
    bit use_ch[MAX_CH];
    real join_us;
    int unsigned second_fault;
    real load_a;
    reg_dpwm_t dpwm;
    longint unsigned window;
    if (!$value$plusargs("fault_ch=%d", channel)) channel = 1;
    if (!$value$plusargs("second_fault=%d", second_fault)) second_fault = 0;
    if (!$value$plusargs("swap_load_a=%f", load_a)) load_a = 8.0 * active_count;
    spare = active_count;
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(4.0 * active_count, 10.0);
    env.wait_us(100.0);
    env.plant.set_load(load_a, 10.0);
    measure_regulation("before_fault", 150.0, 20.0, 0.01);

    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    env.pulses.clear_counts();
    fault_cycle = env.cycle;
    fail_channel(channel, "first_fault");

    // Second fault: 1 hits another active channel while the spare wakes, 2 hits the spare once it joins
    if (second_fault != 0) begin
      while (env.rif.pad_bias_en[spare] !== 1'b1 && env.cycle - fault_cycle < 100 * CLK_PER_US)
      env.wait_cycles(1);
      sb.check(env.rif.pad_bias_en[spare] === 1'b1, "spare_woken", $sformatf(
               "spare %0d never biased", spare));
      if (second_fault == 1) begin
        fail_channel(channel + 2, "second_fault");
      end else begin
        while (env.pulses.pulses[spare] == 0 && env.cycle - fault_cycle < 500 * CLK_PER_US)
        env.wait_cycles(1);
        sb.check(env.pulses.pulses[spare] > 0, "spare_joining", $sformatf(
                 "spare %0d never switched", spare));
        fail_channel(spare, "joining_spare_fault");
      end
      spare++;
      fault_cycle = env.cycle;
    end

    joined = 1'b0;
    while (env.cycle - fault_cycle < 500 * CLK_PER_US) begin
      env.wait_cycles(16);
      if (env.pulses.pulses[spare] > 16) begin
        joined = 1'b1;
        break;
      end
    end
    join_us = joined ? real'(env.cycle - fault_cycle) / real'(CLK_PER_US) : 1.0e9;
    sb.check(joined, "spare_joined", $sformatf("spare %0d not switching within 500 us", spare));
    sb.measure_max("spare_cover_us", join_us, 500.0, "us");
    sb.measure_band("swap_vout_min_mv", env.vmon.window_min_v * 1000.0, (target_v - band_v(0.03
                    )) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_band("swap_vout_max_mv", env.vmon.window_max_v * 1000.0, (target_v - band_v(0.03
                    )) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");

    // Shares over the whole periods that end when the 500 us allowed for the cover run out
    dpwm = env.regs.active[REG_DPWM];
    window = SHARE_PERIODS * ((dpwm.period < 8'd96) ? 96 : int'(dpwm.period));
    while (env.cycle - fault_cycle < 500 * CLK_PER_US - window) env.wait_cycles(1);
    env.share.start();
    env.wait_cycles(window);
    for (int k = 0; k < MAX_CH; k++) begin
      use_ch[k] = (k < env.num_ch) && !env.retired[k] && (env.pulses.pulses[k] > 0);
    end
    sb.measure_max("swap_share_spread_pct", env.share.spread(use_ch) * 100.0, 10.0, "%");
    for (int k = 0; k < MAX_CH; k++) begin
      if (use_ch[k]) sb.info($sformatf("swap_share_ch%0d_a", k), env.share.mean_a(k), "A");
    end
    check_pins("spare_swap");
  endtask

endclass

// Constrained-random configuration, load profile and host traffic
class tk_random_setup;

  int unsigned num_ch;
  rand int unsigned active;
  rand int unsigned spares;
  rand int unsigned period;
  rand int unsigned dead_time;
  rand int unsigned min_on;
  rand int unsigned min_off;
  rand int unsigned target_mv;
  rand int unsigned ramp_div;
  rand bit trim_en;
  rand bit dither_en;
  rand int unsigned load_a[4];
  rand int unsigned slew_a_per_us[4];
  rand int unsigned noise_uv;
  rand int unsigned spikes;

  constraint c_phases {
    active inside {[2 : num_ch]};
    spares <= 2;
    active + spares <= num_ch;
  }
  // Whole field ranges with the ends drawn often
  constraint c_dpwm {
    period inside {[160 : 224]};
    dead_time dist {0 := 2, [1 : 14] :/ 8, 15 := 2};
    min_on dist {0 := 1, [1 : 8] :/ 6, [9 : 63] :/ 4};
    min_off dist {0 := 1, [1 : 8] :/ 6, [9 : 62] :/ 4, 63 := 1};
  }
  // The host's limit on min_on, half the steady on-time at the 5 V input
  constraint c_min_on {
    2 * min_on * 5000 <= target_mv * period;
  }
  constraint c_rail {
    target_mv inside {[750 : 850]};
    ramp_div inside {[8 : 40]};
    ramp_div * active >= 60;
  }
  constraint c_adc {
    noise_uv <= 2000;
    spikes <= 8;
  }
  constraint c_load {
    foreach (load_a[i]) load_a[i] <= 7 * active;
    foreach (slew_a_per_us[i]) slew_a_per_us[i] inside {[1 : 20]};
  }

  function new(int unsigned num_ch);
    this.num_ch = num_ch;
  endfunction

endclass

class tk_test_random extends tk_test;

  bit traffic_on;

  function new(tk_env env);
    super.new(env, "random");
  endfunction

  // Host traffic beside regulation over the whole map, with no commit and no command
  task traffic();
    bit err;
    logic [31:0] data;
    int unsigned idx;
    apb_addr_t addr;
    apb_addr_t unmapped[6][2];
    unmapped = '{
        '{12'h0b0, 12'h0bf},
        '{12'h1b0, 12'h1ff},
        '{12'h220, 12'h23f},
        '{12'h260, 12'h2ff},
        '{12'h380, 12'h3ff},
        '{12'h610, 12'hffc}
    };
    while (traffic_on) begin
      idx = $urandom_range(CFG_REGS - 1, 0);
      case ($urandom_range(
          11, 0
      ))
        0, 1, 2:
        env.apb.write(ADDR_CFG_BASE + apb_addr_t'(4 * idx), $urandom(), 4'($urandom_range(15, 0)),
                      err);
        3, 4: env.apb.read(ADDR_CFG_BASE + apb_addr_t'(4 * idx), data);
        5: env.apb.read(ADDR_ACTIVE_BASE + apb_addr_t'(4 * idx), data);
        6: env.apb.write(ADDR_ACTIVE_BASE + apb_addr_t'(4 * idx), $urandom(), 4'hf, err);
        7: env.apb.read(apb_addr_t'(4 * $urandom_range(15, 0)), data);
        8: begin
          do
          addr = apb_addr_t'(4 * $urandom_range(15, 0));
          while (addr == ADDR_COMMIT || addr == ADDR_CMD || addr == ADDR_FAULT_STATUS);
          env.apb.write(addr, $urandom(), 4'hf, err);
        end
        9: env.apb.read(ADDR_CHAN_BASE + apb_addr_t'(4 * $urandom_range(31, 0)), data);
        10: begin
          idx  = $urandom_range(5, 0);
          addr = apb_addr_t'($urandom_range(int'(unmapped[idx][1]), int'(unmapped[idx][0])));
          if ($urandom_range(1, 0)) env.apb.write(addr, $urandom(), 4'($urandom_range(15, 0)), err);
          else env.apb.read(addr, data);
        end
        default: begin
          addr = ADDR_COEF_BASE + apb_addr_t'(ADDR_COEF_BANK_STRIDE * (1 - env.regs.active_bank())) +
                 apb_addr_t'(4 * $urandom_range(COEF_WORDS - 1, 0));
          if ($urandom_range(1, 0)) env.apb.write(addr, $urandom(), 4'($urandom_range(15, 0)), err);
          else env.apb.read(addr, data);
        end
      endcase
    end
  endtask

  // A +random_NAME=VALUE plusarg replaces a drawn value, so that a draw of the
  // other simulator can be run as a directed case
  function void apply_overrides(tk_random_setup setup);
    int unsigned value;
    string list;
    if ($value$plusargs("random_active=%d", value)) setup.active = value;
    if ($value$plusargs("random_spares=%d", value)) setup.spares = value;
    if ($value$plusargs("random_period=%d", value)) setup.period = value;
    if ($value$plusargs("random_dead=%d", value)) setup.dead_time = value;
    if ($value$plusargs("random_min_on=%d", value)) setup.min_on = value;
    if ($value$plusargs("random_min_off=%d", value)) setup.min_off = value;
    if ($value$plusargs("random_target_mv=%d", value)) setup.target_mv = value;
    if ($value$plusargs("random_ramp_div=%d", value)) setup.ramp_div = value;
    if ($value$plusargs("random_trim=%d", value)) setup.trim_en = value[0];
    if ($value$plusargs("random_dither=%d", value)) setup.dither_en = value[0];
    if ($value$plusargs("random_noise_uv=%d", value)) setup.noise_uv = value;
    if ($value$plusargs("random_spikes=%d", value)) setup.spikes = value;
    if ($value$plusargs("random_loads=%s", list)) parse_steps(list, setup.load_a);
    if ($value$plusargs("random_slews=%s", list)) parse_steps(list, setup.slew_a_per_us);
  endfunction

  // Comma-separated list of up to four values
  function void parse_steps(string list, ref int unsigned values[4]);
    int index;
    int first;
    index = 0;
    first = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if ((i == list.len() || list[i] == ",") && index < 4) begin
        values[index] = list.substr(first, i - 1).atoi();
        index++;
        first = i + 1;
      end
    end
  endfunction

  virtual task run();
    tk_random_setup setup;
    real took_us;
    string limits;
    reg_dpwm_t dpwm;
    reg_ctrl_t ctrl;
    reg_vout_t vout;
    reg_ovuv_t ovuv;
    setup = new(env.num_ch);
    sb.check(setup.randomize() == 1, "randomize", "configuration constraints failed");
    apply_overrides(setup);
    if (!$value$plusargs("random_limits=%s", limits)) limits = "target";
    $display(
        "RANDOM active %0d spares %0d period %0d dead %0d min_on %0d min_off %0d target %0d mV ramp_div %0d trim %0d dither %0d noise %0d uV spikes %0d",
        setup.active, setup.spares, setup.period, setup.dead_time, setup.min_on, setup.min_off,
        setup.target_mv, setup.ramp_div, setup.trim_en, setup.dither_en, setup.noise_uv,
        setup.spikes);
    env.apb.driver.gap_max = 5;
    env.wait_us(2.0);

    write_field_phase(setup.active, setup.spares);
    dpwm = env.regs.get(REG_DPWM);
    dpwm.period = count_t'(setup.period);
    dpwm.dead_time = 4'(setup.dead_time);
    dpwm.min_on = 6'(setup.min_on);
    dpwm.min_off = 6'(setup.min_off);
    env.apb.write_reg(REG_DPWM, dpwm);
    vout = env.regs.get(REG_VOUT);
    vout.target_mv = ref_mv_t'(setup.target_mv);
    env.apb.write_reg(REG_VOUT, vout);

    // OV and UV at 110 % and 90 % of the target, rounded to the millivolt
    if (limits == "target") begin
      ovuv = env.regs.get(REG_OVUV);
      ovuv.ov_mv = ref_mv_t'((110 * setup.target_mv + 50) / 100);
      ovuv.uv_mv = ref_mv_t'((90 * setup.target_mv + 50) / 100);
      env.apb.write_reg(REG_OVUV, ovuv);
    end
    $display("RANDOM limits %s: OV %0d mV UV %0d mV", limits, env.regs.get(REG_OVUV) & 32'h3ff,
             (env.regs.get(REG_OVUV) >> 16) & 32'h3ff);
    ctrl = env.regs.get(REG_CTRL);
    ctrl.trim_en = setup.trim_en;
    ctrl.dither_en = setup.dither_en;
    write_ctrl(ctrl);
    start_rail(setup.ramp_div);
    wait_pgood(2000.0, took_us);
    sb.info("startup_to_pgood_us", took_us, "us");

    // Noise on every sample, and single-sample spikes that the spike filter must absorb
    env.adc.noise_mv = real'(setup.noise_uv) / 1000.0;
    for (int i = 0; i < setup.spikes; i++) begin
      env.adc.spike_lsb[env.adc.sample_index+100+longint'($urandom_range(3000, 0))] =
          ($urandom_range(1, 0) ? 1 : -1) * int'($urandom_range(150, 80));
    end

    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    foreach (setup.load_a[i]) begin
      $display("RANDOM load %0d A at %0d A/us", setup.load_a[i], setup.slew_a_per_us[i]);
      env.plant.set_load(real'(setup.load_a[i]), real'(setup.slew_a_per_us[i]));
      env.pulses.clear_counts();
      measure_regulation($sformatf("step%0d", i), 150.0, 30.0, 0.01);
      sb.measure_band($sformatf("step%0d_switching", i), real'(switching_now(5.0)),
                      real'(setup.active), real'(setup.active), "phases");
    end
    traffic_on = 1'b0;
    env.wait_us(2.0);
    check_idle_from(setup.active, "unused");
    sb.measure_band("apb_monitor_vs_driver", real'(env.apb.monitor.completed_count),
                    real'(env.apb.driver.completed_count), real'(env.apb.driver.completed_count),
                    "count");
    sb.info("apb_transfers", real'(env.apb.driver.completed_count), "count");
    sb.info("apb_error_responses", real'(env.apb.monitor.error_count), "count");
    sb.info("apb_max_wait_states", real'(env.apb.driver.max_wait_states), "cycles");
    check_pins("random");
  endtask

endclass

// Reset alone in mid-traffic, then an access in the first cycle after it
class tk_test_reset extends tk_test;

  function new(tk_env env);
    super.new(env, "reset");
  endfunction

  // Every configuration register reads its reset value
  task check_reset_values(string label);
    logic [31:0] data;
    int unsigned errors_before;
    errors_before = sb.errors;
    for (int i = 0; i < CFG_REGS; i++) begin
      env.apb.read(ADDR_CFG_BASE + apb_addr_t'(4 * i), data);
      env.apb.read(ADDR_ACTIVE_BASE + apb_addr_t'(4 * i), data);
    end
    sb.check(sb.errors == errors_before, {label, "_reset_values"},
             "a register read back other than its reset value");
  endtask

  // Reset held for some cycles, and a read in the first cycle after its release
  task reset_with_access(string label);
    logic [31:0] data;
    int unsigned completed;
    completed = env.apb.driver.completed_count;
    fork
      env.reset(6);
      begin
        env.wait_cycles(6);
        env.apb.read(ADDR_CFG_BASE + apb_addr_t'(4 * REG_VOUT), data, 0);
      end
    join
    sb.check(env.apb.driver.completed_count == completed + 1, {label, "_first_access"},
             "not completed");
    sb.info({label, "_first_access_wait_states"}, real'(env.apb.driver.max_wait_states), "cycles");
    env.regs.rail_running = 1'b0;
  endtask

  task check_rail_off(string label);
    bit quiet;
    quiet = 1'b1;
    for (int c = 0; c < 50 * CLK_PER_US; c++) begin
      env.wait_cycles(1);
      if (env.rif.stage_bias_en != '0 || env.rif.stage_pwm_en != '0 || env.rif.pgood !== 1'b0)
        quiet = 1'b0;
    end
    sb.check(quiet, {label, "_rail_off"}, "bias, drive or power-good after reset");
  endtask

  task restart(string label);
    real took_us;
    start_rail();
    wait_pgood(2000.0, took_us);
    sb.info({label, "_restart_to_pgood_us"}, took_us, "us");
    measure_regulation({label, "_restart"}, 100.0, 20.0, 0.01);
  endtask

  virtual task run();
    real took_us;
    string point;
    tk_apb_transfer tr;
    if (!$value$plusargs("reset_at=%s", point)) point = "ramp";
    env.wait_us(2.0);
    case (point)
      "ramp": begin
        start_rail(20);
        while (env.rif.adc_ref_code < 10'd400) env.wait_cycles(1);
        sb.info("reset_at_ref_mv", real'(env.rif.adc_ref_code), "mV");
      end
      "regulate": begin
        start_rail();
        wait_pgood(2000.0, took_us);
        env.plant.set_load(24.0, 10.0);
        env.wait_us(100.0);
        sb.info("reset_at_vout_mv", env.plant.vout_v * 1000.0, "mV");
      end
      default: begin
        // Reset in the access phase of a shadow write
        start_rail();
        wait_pgood(2000.0, took_us);
        tr = new();
        tr.write = 1'b1;
        tr.addr = ADDR_CFG_BASE + apb_addr_t'(4 * REG_VOUT);
        tr.wdata = 32'd790;
        tr.strb = 4'hf;
        fork
          env.apb.driver.run(tr, 0);
          begin
            @(negedge env.rif.clk);
            @(negedge env.rif.clk);
            #(3ns);
            env.rif.rst_n = 1'b0;
          end
        join
        sb.check(!tr.completed, "apb_abandoned", "the write completed across reset");
        env.wait_cycles(4);
        env.regs.reset();
        env.rif.rst_n = 1'b1;
        env.wait_cycles(4);
      end
    endcase
    reset_with_access(point);
    check_rail_off(point);
    check_reset_values(point);
    restart(point);
    check_pins("reset");
  endtask

endclass

// Back-to-back commit and shadow writes
class tk_test_commit extends tk_test;

  function new(tk_env env);
    super.new(env, "commit");
  endfunction

  task commit_then_write(string label, int unsigned new_mv);
    bit err;
    logic [31:0] status;
    logic [31:0] data;
    int unsigned polls;
    tk_apb_transfer tr;
    env.apb.write(ADDR_COMMIT, 32'h1, 4'hf, err, 0);
    tr = new();
    tr.write = 1'b1;
    tr.addr = ADDR_CFG_BASE + apb_addr_t'(4 * REG_VOUT);
    tr.wdata = 32'(new_mv);
    tr.strb = 4'hf;
    env.apb.driver.run(tr, 0);
    sb.check(tr.completed && !tr.slverr, {label, "_held_write"}, tr.show());
    void'(env.regs.write(tr.addr, tr.wdata, tr.strb));
    sb.measure_max({label, "_held_write_wait_states"}, real'(tr.wait_states), 18.0, "cycles");
    polls = 0;
    do begin
      env.apb.read(ADDR_STATUS, status);
      polls++;
    end while (status[0] && polls < 64);
    sb.check(!status[0], {label, "_commit_done"}, "commit still pending");
    env.apb.read(ADDR_ACTIVE_BASE + apb_addr_t'(4 * REG_VOUT), data);
    env.apb.read(ADDR_CFG_BASE + apb_addr_t'(4 * REG_VOUT), data);
  endtask

  virtual task run();
    real took_us;
    env.wait_us(2.0);
    commit_then_write("rail_off", 790);
    env.apb.write_reg(REG_VOUT, 32'd800);
    start_rail();
    wait_pgood(2000.0, took_us);
    for (int i = 0; i < 8; i++) begin
      env.apb.write_reg(REG_VOUT, 32'd800);
      env.wait_cycles($urandom_range(15, 0));
      commit_then_write($sformatf("running%0d", i), 795 + i);
    end
    env.apb.write_reg(REG_VOUT, 32'd800);
    env.apb.commit();
    check_pins("commit");
  endtask

endclass

// Single upsets in voted registers, SECDED words and the offset table
class tk_test_upset extends tk_test;

  // TMR_STATUS has no nibble for this unit index
  localparam int unsigned NO_UNIT = TMR_UNITS;

  function new(tk_env env);
    super.new(env, "upset");
  endfunction

  // Per-path plusarg with a common fallback
  function int unsigned path_arg(string name, int unsigned index, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs($sformatf("%s%0d=%%d", name, index), value)) return value;
    if ($value$plusargs($sformatf("%s=%%d", name), value)) return value;
    return fallback;
  endfunction

  // Register address of a stored word, in hex
  function int unsigned path_addr(int unsigned index);
    int unsigned value;
    if ($value$plusargs($sformatf("upset_addr%0d=%%h", index), value)) return value;
    return 0;
  endfunction

  // A hiccup forced by ten samples at 690 mV, under the UV threshold and inside the spike threshold
  task force_hiccup(output longint unsigned hiccup_cycle);
    logic [31:0] status;
    longint unsigned start;
    for (int i = 0; i < 10; i++) env.adc.forced_codes.push_back(adc_err_t'(55));
    start = env.cycle;
    do begin
      env.apb.read(ADDR_STATUS, status);
    end while (status[7:5] != 3'(SEQ_HICCUP) && env.cycle - start < 200 * CLK_PER_US);
    hiccup_cycle = env.cycle;
    sb.check(status[7:5] == 3'(SEQ_HICCUP), "hiccup_forced", $sformatf("STATUS 0x%08h", status));
  endtask

  // Counters cleared by CMD.clear_counters, so no nibble is near saturation
  task clear_counts();
    bit err;
    env.apb.write(ADDR_CMD, 32'h4, 4'hf, err);
    env.wait_cycles(4);
  endtask

  virtual task run();
    real took_us;
    int unsigned paths;
    int unsigned bit_index;
    int unsigned unit;
    int unsigned readback;
    int unsigned repair_max;
    int unsigned gap_us;
    int unsigned fault_channel;
    bit stored;
    bit clear;
    bit swap;
    bit hiccup;
    string phase;
    logic [31:0] tmr_before;
    logic [31:0] tmr_after;
    logic [31:0] store_before;
    logic [31:0] store_after;
    logic [31:0] data;
    logic [31:0] expected_tmr;
    real band;
    longint unsigned fault_cycle;
    if (!$value$plusargs("upset_paths=%d", paths)) paths = 0;
    if (!$value$plusargs("upset_phase=%s", phase)) phase = $test$plusargs("upset_swap") ? "swap" : "regulate";
    if (!$value$plusargs("fault_ch=%d", fault_channel)) fault_channel = 1;
    stored = $test$plusargs("upset_store");
    clear  = $test$plusargs("upset_clear_counts");
    swap   = phase == "swap";
    hiccup = phase == "hiccup";
    band   = swap ? 0.03 : 0.01;
    if (!$value$plusargs("upset_gap_us=%d", gap_us)) gap_us = swap ? 1 : 20;
    sb.check(paths > 0, "upset_paths_given", "no upset path was given to the test");
    $display("UPSET phase %s, %0d paths, lockstep reference %0s", phase, paths,
             env.rif.lockstep_on === 1'b1 ? "on" : "off");
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(4.0 * active_count, 10.0);
    env.wait_us(100.0);
    env.vmon.start(env.cycle, target_v - band_v(band), target_v + band_v(band), env.plant.vout_v);

    // Upsets while a spare wakes for a phase that lost ready
    if (swap) begin
      env.stages.inject(fault_channel, STAGE_FAULT_READY_LOST);
      fault_cycle = env.cycle;
      while (env.rif.pad_bias_en[active_count] !== 1'b1 && env.cycle - fault_cycle < 100 * CLK_PER_US) begin
        env.wait_cycles(1);
      end
      sb.check(env.rif.pad_bias_en[active_count] === 1'b1, "swap_started",
               "first spare never biased");
      env.retired[fault_channel] = 1'b1;
      env.pulses.clear_counts();
    end

    // Upsets in the hiccup delay after an undervoltage
    if (hiccup) begin
      force_hiccup(fault_cycle);
      env.apb.read(ADDR_PROT_STATUS, data);
      sb.measure_band("hiccup_retry_count", real'(data[3:0]), 1.0, 1.0, "count");
    end

    for (int i = 0; i < paths; i++) begin
      bit_index = path_arg("upset_bit", i, 0);
      unit = path_arg("upset_unit", i, NO_UNIT);
      readback = path_addr(i);
      repair_max = path_arg("upset_repair_max", i, 4096);
      if (clear) clear_counts();
      env.apb.read(ADDR_TMR_STATUS, tmr_before);
      env.apb.read(ADDR_STORE_STATUS, store_before);
      env.rif.upset_index = i;
      env.rif.upset_bit   = bit_index;
      env.rif.upset_req   = 1'b1;

      // A stored word reads back corrected while the flipped bit is still in it
      if (readback != 0) begin
        env.wait_cycles(8);
        env.apb.read(apb_addr_t'(readback), data);
      end
      @(posedge env.rif.upset_done);
      env.rif.upset_req = 1'b0;
      sb.check(env.rif.upset_ok === 1'b1, $sformatf("upset%0d_repaired", i),
               "upset not masked or not repaired");
      sb.measure_max($sformatf("upset%0d_bit%0d_repair_cycles", i, env.rif.upset_bit_used),
                     env.rif.upset_ok === 1'b1 ? real'(env.rif.upset_repair_cycles) : 1.0e9,
                     real'(repair_max), "cycles");
      if (readback != 0) env.apb.read(apb_addr_t'(readback), data);
      env.apb.read(ADDR_TMR_STATUS, tmr_after);
      env.apb.read(ADDR_STORE_STATUS, store_after);
      if (unit < NO_UNIT) begin
        expected_tmr = tmr_before;
        expected_tmr[4*unit+:4] = tmr_before[4*unit+:4] == 4'hf ? 4'hf : tmr_before[4*unit+:4] + 4'd1;
        sb.check(tmr_after == expected_tmr, $sformatf("upset%0d_tmr_count", i), $sformatf(
                 "TMR_STATUS 0x%08h before, 0x%08h after, expected 0x%08h", tmr_before, tmr_after,
                 expected_tmr));
      end else if (!stored) begin
        sb.info($sformatf("upset%0d_tmr_status_change", i), real'(tmr_after != tmr_before), "flag");
      end
      if (stored) begin
        sb.check(store_after == store_before + 32'd1, $sformatf("upset%0d_corrected_count", i),
                 $sformatf("STORE_STATUS 0x%08h before, 0x%08h after", store_before, store_after));
      end
      env.wait_us(real'(gap_us));
    end
    if (swap) begin
      while (env.pulses.pulses[active_count] < 16 && env.cycle - fault_cycle < 500 * CLK_PER_US)
      env.wait_cycles(16);
      sb.measure_max("upset_swap_cover_us",
                     env.pulses.pulses[active_count] >= 16 ?
                     real'(env.cycle - fault_cycle) / real'(CLK_PER_US) : 1.0e9,
                     500.0, "us");
      env.wait_us(50.0);
    end
    if (hiccup) begin
      env.apb.read(ADDR_STATUS, data);
      sb.check(data[7:5] == 3'(SEQ_HICCUP), "upsets_inside_hiccup", $sformatf(
               "the hiccup ended before the last upset, STATUS 0x%08h", data));
      wait_pgood(3000.0, took_us);
      sb.info("hiccup_to_pgood_us", real'(env.cycle - fault_cycle) / real'(CLK_PER_US), "us");
      measure_regulation("after_hiccup", 100.0, 20.0, 0.01);
    end else begin
      sb.measure_band("upset_vout_min_mv", env.vmon.window_min_v * 1000.0, (target_v - band_v(band
                      )) * 1000.0, (target_v + band_v(band)) * 1000.0, "mV");
      sb.measure_band("upset_vout_max_mv", env.vmon.window_max_v * 1000.0, (target_v - band_v(band
                      )) * 1000.0, (target_v + band_v(band)) * 1000.0, "mV");
    end
    // The whole log through the port, which the lockstep reference compares
    // word by word, so an entry dropped, added or changed by an upset shows
    if (env.rif.lockstep_on === 1'b1) begin
      env.apb.read(ADDR_LOG_STATUS, data);
      sb.info("upset_log_entries", real'(data[15:8]), "entries");
      sb.check(data[15:8] != 8'd0, "upset_log_compared", "the log is empty, so nothing was compared");
      for (int slot = 0; slot < int'(env.regs.log_depth()); slot++) begin
        env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * slot), data);
        env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * slot + 4), data);
      end
      sb.measure_max("lockstep_output_mismatch_cycles", real'(env.rif.lockstep_mismatches), 0.0,
                     "cycles");
    end
    check_pins("upset");
  endtask

endclass

// 1 A: pulse skipping on one phase and the gated groups' duty
class tk_test_light_load extends tk_test;

  function new(tk_env env);
    super.new(env, "light_load");
  endfunction

  virtual task run();
    real took_us;
    reg_ctrl_t ctrl;
    ctrl = env.regs.get(REG_CTRL);
    ctrl.skip_en = 1'b1;
    ctrl.shed_en = 1'b1;
    write_ctrl(ctrl);
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(1.0, 10.0);
    env.wait_us(600.0);
    env.pulses.clear_counts();
    env.gate_counting = 1'b1;
    measure_regulation("light", 0.0, 200.0, 0.03);
    env.gate_counting = 1'b0;
    sb.measure_band("light_switching_phases", real'(switching_now(200.0)), 1.0, 1.0, "phases");
    sb.measure_max("vloop_gate_en_pct", 100.0 * real'(env.gate_high[0]) / real'(env.gate_cycles),
                   15.0, "%");
    sb.measure_max("bal_gate_en_pct", 100.0 * real'(env.gate_high[1]) / real'(env.gate_cycles),
                   15.0, "%");
    sb.measure_max("scrub_gate_en_pct", 100.0 * real'(env.gate_high[2]) / real'(env.gate_cycles),
                   15.0, "%");
    sb.measure_max("telem_gate_en_pct", 100.0 * real'(env.gate_high[3]) / real'(env.gate_cycles),
                   15.0, "%");
    check_pins("light_load");
  endtask

endclass
