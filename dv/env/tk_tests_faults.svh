// Top-level tests of protection, restart, phase count changes and spare timeouts

class tk_test_rail extends tk_test;

  localparam logic [31:0] BAD_START_FAULTS = (32'(1) << FLT_OV) | (32'(1) << FLT_UV) |
      (32'(1) << FLT_OC_TOTAL) | (32'(1) << FLT_OC_PHASE) | (32'(1) << FLT_NEG_CURRENT) |
      (32'(1) << FLT_HICCUP) | (32'(1) << FLT_LATCHED) | (32'(1) << FLT_START_FAIL);

  // Cycles with any stage enabled, counted by watch_drive
  longint unsigned drive_cycles;
  longint unsigned bias_cycles;
  bit watching;

  function new(tk_env env, string name);
    super.new(env, name);
  endfunction

  // Back-to-back reads, so a state is seen within a few cycles of its change
  task read_state(output seq_state_e state);
    logic [31:0] status;
    env.apb.read(ADDR_STATUS, status, 0);
    state = seq_state_e'(status[7:5]);
  endtask

  // Polls STATUS until the sequencer shows the state, and returns the cycle of the first read that did
  task wait_state(seq_state_e state, real timeout_us, string label, output longint unsigned seen_cycle);
    seq_state_e now;
    longint unsigned start;
    start = env.cycle;
    do begin
      read_state(now);
    end while (now != state && env.cycle - start < longint'(timeout_us * CLK_PER_US));
    seen_cycle = env.cycle;
    sb.check(now == state, label, $sformatf("state %s instead of %s after %.1f us", now.name(),
             state.name(), real'(env.cycle - start) / real'(CLK_PER_US)));
  endtask

  task clear_fault_status();
    bit err;
    env.apb.write(ADDR_FAULT_STATUS, 32'h001f_fffe, 4'hf, err);
  endtask

  task watch_drive();
    watching = 1'b1;
    drive_cycles = 0;
    bias_cycles = 0;
    fork
      while (watching) begin
        env.wait_cycles(1);
        for (int k = 0; k < env.num_ch; k++) begin
          if (env.rif.pad_pwm_en[k] === 1'b1) begin
            drive_cycles++;
            break;
          end
        end
        for (int k = 0; k < env.num_ch; k++) begin
          if (env.rif.pad_bias_en[k] === 1'b1) begin
            bias_cycles++;
            break;
          end
        end
      end
    join_none
  endtask

  // The negative limit acts on current samples 16 cycles apart and cuts from the next cycle, so the
  // current may pass it by the low-side slew over one sample interval and the cut latency
  function real negative_bound_a(real vout_v);
    reg_ocp_t ocp;
    ocp = env.regs.active[REG_OCP];
    return -0.05 * real'(ocp.neg_limit) - vout_v / env.plant.inductance_h *
        real'(ADC_SAMPLE_CYCLES + 3) * env.plant.step_s;
  endfunction

  function real neg_limit_a();
    reg_ocp_t ocp;
    ocp = env.regs.active[REG_OCP];
    return 0.05 * real'(ocp.neg_limit);
  endfunction

endclass

// Overvoltage in CCM regulation, in pulse skipping and during PREBIAS
class tk_test_ov extends tk_test_rail;

  function new(tk_env env);
    super.new(env, "ov");
  endfunction

  // Polls PROT_STATUS.ov_hold and STATUS.seq_state until the hiccup, and returns the observed hold
  task watch_hold(real timeout_us, output longint unsigned hold_start, output longint unsigned hold_end,
                  output bit hold_seen, output bit hiccup_seen);
    logic [31:0] prot;
    logic [31:0] status;
    longint unsigned start;
    hold_seen = 1'b0;
    hiccup_seen = 1'b0;
    hold_start = 0;
    hold_end = 0;
    start = env.cycle;
    while (!hiccup_seen && env.cycle - start < longint'(timeout_us * CLK_PER_US)) begin
      env.apb.read(ADDR_PROT_STATUS, prot, 0);
      if (prot[5] && !hold_seen) begin
        hold_seen  = 1'b1;
        hold_start = env.cycle;
      end
      if (!prot[5] && hold_seen && hold_end == 0) hold_end = env.cycle;
      env.apb.read(ADDR_STATUS, status, 0);
      if (status[7:5] == 3'(SEQ_HICCUP)) begin
        hiccup_seen = 1'b1;
        if (hold_seen && hold_end == 0) hold_end = env.cycle;
      end
    end
  endtask

  // High-side turn-ons of every channel between two cycles
  function int unsigned rises_between(longint unsigned first, longint unsigned last);
    int unsigned count;
    count = 0;
    for (int k = 0; k < env.num_ch; k++) begin
      for (int i = 0; i < env.pulses.rise_cycles[k].size(); i++) begin
        if (env.pulses.rise_cycles[k][i] > first && env.pulses.rise_cycles[k][i] < last) count++;
      end
    end
    return count;
  endfunction

  virtual task run();
    real took_us;
    string ov_case;
    real ov_load_a;
    real ov_pulse_us;
    real ov_tail_a;
    real base_load_a;
    reg_ctrl_t ctrl;
    reg_prot_time_t prot_time;
    logic [31:0] status;
    logic [31:0] faults;
    logic [31:0] prot;
    longint unsigned hold_start;
    longint unsigned hold_end;
    longint unsigned hiccup_cycle;
    bit hold_seen;
    bit hiccup_seen;
    real hold_us;
    real poll_us;
    if (!$value$plusargs("ov_case=%s", ov_case)) ov_case = "ccm";
    if (!$value$plusargs("ov_load_a=%f", ov_load_a)) ov_load_a = -80.0;
    if (!$value$plusargs("ov_pulse_us=%f", ov_pulse_us)) ov_pulse_us = 10.0;
    if (!$value$plusargs("ov_tail_a=%f", ov_tail_a)) ov_tail_a = 0.0;
    base_load_a = ov_case == "skip" ? 1.0 : 1.0 * active_count;
    prot_time = env.regs.get(REG_PROT_TIME);

    // A PROT_STATUS read and a STATUS read with no gap take about 8 cycles
    poll_us = 16.0 / real'(CLK_PER_US);

    if (ov_case == "prebias") begin
      reg_ovuv_t ovuv;
      real prebias_mv;
      real prebias_load_a;
      longint unsigned enable_cycle;
      if (!$value$plusargs("ov_prebias_mv=%f", prebias_mv)) prebias_mv = 950.0;
      if (!$value$plusargs("ov_prebias_load_a=%f", prebias_load_a)) prebias_load_a = 0.1;
      ovuv = env.regs.active[REG_OVUV];

      // Output parked above the OV threshold before the start, with nothing switching
      env.plant.vout_v = prebias_mv / 1000.0;
      env.plant.set_load(prebias_load_a, 1000.0);
      env.wait_us(2.0);
      env.plant.lowest_phase_a = 0.0;
      env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
      watch_drive();
      enable_cycle = env.cycle;
      start_rail();
      watch_hold(300.0, hold_start, hold_end, hold_seen, hiccup_seen);
      hiccup_cycle = env.cycle;
      watching = 1'b0;
      sb.check(hiccup_seen, "prebias_ov_hiccup", "no hiccup within 300 us of the start");
      sb.check(hold_seen, "prebias_discharge", "no OV discharge with the stages ready");
      hold_us = hold_seen ? real'(hold_end - hold_start) / real'(CLK_PER_US) : 0.0;
      sb.measure_max("prebias_discharge_us", hold_us, real'(prot_time.ov_hold_us) + poll_us, "us");
      sb.info("prebias_discharge_start_us", real'(hold_start - enable_cycle) / real'(CLK_PER_US),
              "us");
      sb.info("prebias_drive_cycles", real'(drive_cycles), "cycles");
      sb.measure_max("prebias_turn_ons", real'(rises_between(enable_cycle, hiccup_cycle)), 0.0,
                     "count");
      sb.measure_min("prebias_lowest_phase_a", env.plant.lowest_phase_a,
                     negative_bound_a(env.vmon.window_max_v), "A");
      sb.measure_max("prebias_vout_at_hiccup_mv", env.plant.vout_v * 1000.0, real'(ovuv.ov_mv),
                     "mV");
      env.apb.read(ADDR_FAULT_STATUS, faults);
      sb.check(faults[FLT_OV] && faults[FLT_HICCUP] && faults[FLT_START_FAIL], "prebias_ov_logged",
               $sformatf("FAULT_STATUS 0x%08h, expected OV, HICCUP and START_FAIL", faults));
      env.apb.read(ADDR_PROT_STATUS, prot);
      sb.measure_band("prebias_retry_count", real'(prot[3:0]), 1.0, 1.0, "count");
      sb.check(!prot[5], "prebias_hold_ended", "OV hold still running in the hiccup");

      // The restart from the discharged output is an ordinary start
      wait_pgood(3000.0, took_us);
      sb.info("hiccup_to_pgood_us", real'(env.cycle - hiccup_cycle) / real'(CLK_PER_US), "us");
      env.apb.read(ADDR_PROT_STATUS, prot);
      sb.measure_band("prebias_retry_count_at_pgood", real'(prot[3:0]), 1.0, 1.0, "count");
      measure_regulation("after_discharge", 100.0, 50.0, 0.01);
      check_pins("ov_prebias");
      return;
    end

    if (ov_case == "skip") begin
      ctrl = env.regs.get(REG_CTRL);
      ctrl.skip_en = 1'b1;
      ctrl.shed_en = 1'b1;
      write_ctrl(ctrl);
    end
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(base_load_a, 10.0);
    env.wait_us(ov_case == "skip" ? 600.0 : 100.0);
    env.apb.read(ADDR_STATUS, status);
    if (ov_case == "skip") begin
      sb.measure_band("skip_loop_mode", real'(status[13:12]), 2.0, 2.0, "mode");
    end else begin
      sb.measure_band("ccm_loop_mode", real'(status[13:12]), 1.0, 1.0, "mode");
    end
    check_no_faults("before_ov");
    clear_fault_status();

    // Current pushed into the output, beyond what the phases may sink
    env.plant.lowest_phase_a = 0.0;
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    env.plant.set_load(ov_load_a, 100.0);
    fork
      begin
        env.wait_us(ov_pulse_us);
        env.plant.set_load(ov_tail_a, 100.0);
      end
    join_none
    watch_hold(ov_pulse_us + 200.0, hold_start, hold_end, hold_seen, hiccup_seen);
    hiccup_cycle = env.cycle;
    env.plant.set_load(base_load_a, 100.0);
    sb.check(hiccup_seen, "ov_hiccup", "no hiccup after the overvoltage");
    hold_us = hold_seen ? real'(hold_end - hold_start) / real'(CLK_PER_US) : 0.0;
    sb.info("ov_hold_seen", real'(hold_seen), "flag");
    if (ov_case == "ccm") sb.check(hold_seen, "ccm_ov_hold", "no OV hold with the phases switching");
    sb.measure_max("ov_hold_us", hold_us, real'(prot_time.ov_hold_us) + poll_us, "us");
    if (hold_seen) begin
      sb.measure_max("ov_hold_turn_ons", real'(rises_between(hold_start + 16, hold_end - 16)), 0.0,
                     "count");
    end
    sb.info("ov_peak_vout_mv", env.vmon.window_max_v * 1000.0, "mV");
    sb.measure_min("ov_lowest_phase_a", env.plant.lowest_phase_a,
                   negative_bound_a(env.vmon.window_max_v), "A");
    sb.info("ov_neg_limit_a", -neg_limit_a(), "A");
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_OV] && faults[FLT_HICCUP], "ov_logged", $sformatf(
             "FAULT_STATUS 0x%08h, expected OV and HICCUP", faults));
    sb.info("ov_start_fail_logged", real'(faults[FLT_START_FAIL]), "flag");
    env.apb.read(ADDR_PROT_STATUS, prot);
    sb.measure_band("ov_retry_count", real'(prot[3:0]), 1.0, 1.0, "count");
    sb.check(!prot[5], "ov_hold_ended", "OV hold still running in the hiccup");

    // The rail comes back after the hiccup delay
    wait_pgood(3000.0, took_us);
    sb.info("hiccup_to_pgood_us", real'(env.cycle - hiccup_cycle) / real'(CLK_PER_US), "us");
    env.apb.read(ADDR_PROT_STATUS, prot);
    sb.info("ov_retry_count_at_pgood", real'(prot[3:0]), "count");
    check_pins("ov");
  endtask

endclass

// Restart after a hiccup, from 0 V or from a pre-biased output
class tk_test_restart extends tk_test_rail;

  function new(tk_env env);
    super.new(env, "restart");
  endfunction

  virtual task run();
    real took_us;
    string from;
    real hiccup_load_a;
    real restart_v;
    logic [31:0] iout;
    logic [31:0] faults;
    logic [31:0] prot;
    longint unsigned hiccup_cycle;
    longint unsigned prebias_cycle;
    int unsigned events_before;
    reg_ocp_t ocp;
    if (!$value$plusargs("restart_from=%s", from)) from = "zero";

    // The load during the hiccup sets the output at the restart: 24 A empties it, 1 A leaves about 0.45 V
    hiccup_load_a = from == "zero" ? 24.0 : 1.0;
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(4.0 * active_count, 10.0);
    env.wait_us(100.0);
    check_no_faults("before_hiccup");

    // Undervoltage seen by the ADC alone, so the plant is healthy at the restart
    for (int i = 0; i < 10; i++) env.adc.forced_codes.push_back(adc_err_t'(55));
    wait_state(SEQ_HICCUP, 50.0, "hiccup_entered", hiccup_cycle);
    env.plant.set_load(hiccup_load_a, 100.0);
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_UV] && faults[FLT_HICCUP], "uv_hiccup_logged", $sformatf(
             "FAULT_STATUS 0x%08h", faults));
    env.wait_us(20.0);
    clear_fault_status();
    env.apb.read(ADDR_IOUT_STATUS, iout);
    events_before = iout[31:16];

    // Restart
    wait_state(SEQ_PREBIAS, 1100.0, "restart_prebias", prebias_cycle);
    restart_v = env.plant.vout_v;
    sb.info("restart_vout_mv", restart_v * 1000.0, "mV");
    if (from == "zero") sb.measure_max("restart_from_zero_vout_mv", restart_v * 1000.0, 10.0, "mV");
    else sb.measure_band("restart_prebias_vout_mv", restart_v * 1000.0, 300.0, 600.0, "mV");
    sb.info("hiccup_us", real'(prebias_cycle - hiccup_cycle) / real'(CLK_PER_US), "us");
    env.plant.lowest_phase_a = 0.0;
    env.plant.peak_phase_a = 0.0;
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    wait_pgood(2500.0, took_us);
    sb.info("restart_to_pgood_us", took_us, "us");
    if (from != "zero") begin
      sb.measure_min("prebias_not_pulled_down_mv", env.vmon.window_min_v * 1000.0,
                     restart_v * 1000.0 - 10.0, "mV");
    end
    // The per-phase limit also acts on samples, so a pulse may pass it by one interval of high-side slew
    ocp = env.regs.active[REG_OCP];
    sb.measure_max("restart_peak_phase_a", env.plant.peak_phase_a,
                   0.05 * real'(ocp.oc_phase_limit) + env.plant.vin_v / env.plant.inductance_h *
                   real'(ADC_SAMPLE_CYCLES + 3) * env.plant.step_s, "A");
    sb.measure_min("restart_lowest_phase_a", env.plant.lowest_phase_a,
                   negative_bound_a(target_v), "A");
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check((faults & BAD_START_FAULTS) == 0, "restart_no_faults", $sformatf(
             "FAULT_STATUS 0x%08h", faults));
    env.apb.read(ADDR_IOUT_STATUS, iout);
    sb.measure_max("restart_transient_events", real'(int'(iout[31:16]) - int'(events_before)),
                   0.0, "count");
    env.apb.read(ADDR_PROT_STATUS, prot);
    sb.measure_band("restart_retry_count", real'(prot[3:0]), 1.0, 1.0, "count");
    env.plant.set_load(4.0 * active_count, 10.0);
    measure_regulation("after_restart", 100.0, 50.0, 0.01);
    check_pins("restart");
  endtask

endclass

// Changes of N through PHASE.n_max at run time
class tk_test_n_change extends tk_test_rail;

  function new(tk_env env);
    super.new(env, "n_change");
  endfunction

  virtual task run();
    real took_us;
    int unsigned limits[$];
    int unsigned expected;
    reg_phase_t phase;
    reg_dpwm_t dpwm;
    logic [31:0] status;
    if (env.num_ch == SMALL_NUM_CH) limits = '{2, 1, 4, 3, 0, 3};
    else limits = '{4, 5, 2, 8, 1, 3, 0, 6};
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(1.0 * active_count, 10.0);
    env.wait_us(100.0);
    dpwm = env.regs.active[REG_DPWM];
    foreach (limits[i]) begin
      phase = env.regs.get(REG_PHASE);
      phase.n_max = 4'(limits[i]);
      env.apb.write_reg(REG_PHASE, phase);
      env.apb.commit();

      // Limit 0 counts as 1, and N never exceeds the channels started as primaries
      expected = limits[i] == 0 ? 1 : limits[i];
      if (expected > active_count) expected = active_count;

      // A drop to one phase rings at the one-phase LC frequency (about 6 kHz), so we settle for 400 us
      env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
      env.wait_us(400.0);
      sb.info($sformatf("nmax%0d_step%0d_change_min_mv", limits[i], i), env.vmon.window_min_v * 1000.0,
              "mV");
      sb.info($sformatf("nmax%0d_step%0d_change_max_mv", limits[i], i), env.vmon.window_max_v * 1000.0,
              "mV");
      env.pulses.clear_counts();
      measure_regulation($sformatf("nmax%0d_step%0d", limits[i], i), 0.0, 80.0, 0.01);
      sb.measure_band($sformatf("nmax%0d_step%0d_switching", limits[i], i), real'(switching_now(5.0)),
                      real'(expected), real'(expected), "phases");
      env.apb.read(ADDR_STATUS, status);
      sb.measure_band($sformatf("nmax%0d_step%0d_n_active", limits[i], i), real'(status[11:8]),
                      real'(expected), real'(expected), "phases");
      check_offsets($sformatf("nmax%0d_step%0d", limits[i], i), dpwm.period);
    end
    check_idle_from(active_count, "unused");
    check_no_faults("n_change");
    check_pins("n_change");
  endtask

endclass

// A waking spare whose ready never rises
class tk_test_ready_timeout extends tk_test_rail;

  function new(tk_env env);
    super.new(env, "ready_timeout");
  endfunction

  task wait_bias(int unsigned channel, bit level, real timeout_us, output longint unsigned seen_cycle);
    longint unsigned start;
    start = env.cycle;
    while ((env.rif.pad_bias_en[channel] === 1'b1) != level &&
           env.cycle - start < longint'(timeout_us * CLK_PER_US)) begin
      env.wait_cycles(1);
    end
    seen_cycle = env.cycle;
    sb.check((env.rif.pad_bias_en[channel] === 1'b1) == level, $sformatf(
             "ch%0d_bias_%0d", channel, level), $sformatf("not seen within %.1f us", timeout_us));
  endtask

  virtual task run();
    real took_us;
    int unsigned channel;
    int unsigned dead_spare;
    int unsigned next_spare;
    longint unsigned fault_cycle;
    longint unsigned wake_cycle;
    longint unsigned timeout_cycle;
    longint unsigned next_cycle;
    real timeout_us;
    bit joined;
    reg_phase_t phase;
    reg_dpwm_t dpwm;
    logic [31:0] faults;
    logic [31:0] roles;
    if (!$value$plusargs("fault_ch=%d", channel)) channel = env.num_ch == SMALL_NUM_CH ? 0 : 1;
    dead_spare = active_count;
    next_spare = active_count + 1;
    phase = env.regs.get(REG_PHASE);
    dpwm  = env.regs.get(REG_DPWM);
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(4.0 * active_count, 10.0);
    env.wait_us(100.0);
    check_no_faults("before_fault");

    // The first spare's stage never raises ready once biased
    env.stages.inject(dead_spare, STAGE_FAULT_READY_LOST);
    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    env.stages.inject(channel, STAGE_FAULT_READY_LOST);
    fault_cycle = env.cycle;
    wait_bias(channel, 1'b0, 1.0, fault_cycle);
    env.retired[channel] = 1'b1;
    wait_bias(dead_spare, 1'b1, 10.0, wake_cycle);
    sb.info("fault_to_spare_bias_cycles", real'(wake_cycle - fault_cycle), "cycles");

    // Retired between ready_timeout_us - 1 and ready_timeout_us after its bias rose
    wait_bias(dead_spare, 1'b0, real'(phase.ready_timeout_us) + 20.0, timeout_cycle);
    env.retired[dead_spare] = 1'b1;
    timeout_us = real'(timeout_cycle - wake_cycle) / real'(CLK_PER_US);
    sb.measure_band("spare_ready_timeout_us", timeout_us, real'(phase.ready_timeout_us) - 1.0,
                    real'(phase.ready_timeout_us) + 4.0 / real'(CLK_PER_US), "us");
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_READY], "ready_event", $sformatf("FAULT_STATUS 0x%08h", faults));
    env.apb.read(ADDR_ROLES, roles);
    sb.measure_band("timed_out_spare_role", real'(roles[4*dead_spare+:3]), real'(ROLE_RETIRED),
                    real'(ROLE_RETIRED), "role");
    sb.measure_band("failed_channel_role", real'(roles[4*channel+:3]), real'(ROLE_RETIRED),
                    real'(ROLE_RETIRED), "role");

    if (next_spare < env.num_ch && next_spare < active_count + spare_count) begin
      // The next spare is tried at once and covers
      wait_bias(next_spare, 1'b1, 10.0, next_cycle);
      sb.measure_max("next_spare_wake_cycles", real'(next_cycle - timeout_cycle),
                     real'(dpwm.period) + 8.0, "cycles");
      env.pulses.clear_counts();
      joined = 1'b0;
      while (env.cycle - next_cycle < 500 * CLK_PER_US && !joined) begin
        env.wait_cycles(16);
        joined = env.pulses.pulses[next_spare] > 16;
      end
      sb.check(joined, "next_spare_joined", $sformatf("spare %0d not switching", next_spare));
      sb.info("next_spare_cover_us", real'(env.cycle - next_cycle) / real'(CLK_PER_US), "us");
    end else begin
      // No spare left
      env.wait_us(5.0);
      env.apb.read(ADDR_FAULT_STATUS, faults);
      sb.check(faults[FLT_SPARE_EXHAUSTED], "spare_exhausted_event", $sformatf(
               "FAULT_STATUS 0x%08h", faults));
    end
    sb.measure_band("timeout_vout_min_mv", env.vmon.window_min_v * 1000.0, (target_v - band_v(0.03
                    )) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_band("timeout_vout_max_mv", env.vmon.window_max_v * 1000.0, (target_v - band_v(0.03
                    )) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    env.pulses.clear_counts();
    measure_regulation("after_timeout", 50.0, 50.0, 0.01);
    sb.measure_band("after_timeout_switching", real'(switching_now(5.0)),
                    real'(active_count - (next_spare < active_count + spare_count ? 0 : 1)),
                    real'(active_count - (next_spare < active_count + spare_count ? 0 : 1)),
                    "phases");
    check_pins("ready_timeout");
  endtask

endclass

// Hiccup retries up to the limit, latch-off and the host clear
class tk_test_latch extends tk_test_rail;

  function new(tk_env env);
    super.new(env, "latch");
  endfunction

  virtual task run();
    real took_us;
    reg_hiccup_t hiccup;
    int unsigned delay_us;
    logic [31:0] prot;
    logic [31:0] faults;
    logic [31:0] status;
    longint unsigned entered;
    longint unsigned left;
    longint unsigned latched_cycle;
    longint unsigned cleared;
    seq_state_e state;
    bit err;
    if (!$value$plusargs("hiccup_delay_us=%d", delay_us)) delay_us = 200;
    hiccup = env.regs.get(REG_HICCUP);
    hiccup.hiccup_delay_us = 16'(delay_us);
    env.apb.write_reg(REG_HICCUP, hiccup);

    // Every start meets an output above the OV threshold with nothing switching.
    // The ADC reads 950 mV against the 512 mV reference of PREBIAS and HICCUP
    // until the latch, so that every OV discharge runs into its time limit.
    env.plant.vout_v = 0.95;
    env.plant.set_load(0.1, 1000.0);
    for (int i = 0; i < 20000; i++) env.adc.forced_codes.push_back(adc_err_t'(-219));
    env.wait_us(2.0);
    start_rail();
    for (int r = 1; r <= hiccup.retry_limit; r++) begin
      wait_state(SEQ_HICCUP, 300.0, $sformatf("hiccup%0d", r), entered);
      env.apb.read(ADDR_PROT_STATUS, prot);
      sb.measure_band($sformatf("hiccup%0d_retry_count", r), real'(prot[3:0]), real'(r), real'(r),
                      "count");
      wait_state(SEQ_PREBIAS, real'(delay_us) + 50.0, $sformatf("hiccup%0d_restart", r), left);
      // HICCUP lasts hiccup_delay_us to hiccup_delay_us + 1 us, seen through polls a few cycles apart
      sb.measure_band($sformatf("hiccup%0d_delay_us", r), real'(left - entered) / real'(CLK_PER_US),
                      real'(delay_us) - 8.0 / real'(CLK_PER_US), real'(delay_us) + 1.0 + 8.0 / real'(CLK_PER_US),
                      "us");
    end

    // The next request latches the rail off
    wait_state(SEQ_LATCHED, 300.0, "latched", latched_cycle);
    env.adc.forced_codes.delete();
    env.apb.read(ADDR_PROT_STATUS, prot);
    sb.check(prot[4], "prot_latched", $sformatf("PROT_STATUS 0x%08h", prot));
    sb.measure_band("latched_retry_count", real'(prot[3:0]), real'(hiccup.retry_limit),
                    real'(hiccup.retry_limit), "count");
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_LATCHED] && faults[FLT_HICCUP] && faults[FLT_START_FAIL], "latched_logged",
             $sformatf("FAULT_STATUS 0x%08h", faults));
    env.wait_cycles(2);
    sb.check(env.rif.irq === 1'b1, "latched_irq", "irq low with LATCHED set and unmasked");

    // Held off with nothing biased or driven while the output is discharged
    watch_drive();
    env.plant.set_load(20.0, 100.0);
    env.wait_us(400.0);
    watching = 1'b0;
    read_state(state);
    sb.check(state == SEQ_LATCHED, "latch_held", $sformatf("state %s", state.name()));
    // The phase manager leaves the roles alone in LATCHED, so waking stages keep their bias
    sb.info("latched_bias_cycles", real'(bias_cycles), "cycles");
    sb.measure_max("latched_drive_cycles", real'(drive_cycles), 0.0, "cycles");
    sb.info("discharged_vout_mv", env.plant.vout_v * 1000.0, "mV");

    // Host clear: OFF, then a new start since sw_en is still set
    env.plant.set_load(0.0, 100.0);
    env.apb.write(ADDR_CMD, 32'h1, 4'hf, err);
    cleared = env.cycle;
    env.apb.read(ADDR_PROT_STATUS, prot);
    sb.check(prot[4:0] == 5'd0, "clear_latch_prot", $sformatf("PROT_STATUS 0x%08h", prot));
    clear_fault_status();
    env.wait_cycles(4);
    sb.check(env.rif.irq === 1'b0, "irq_cleared", "irq still high after FAULT_STATUS cleared");
    wait_pgood(2500.0, took_us);
    sb.info("clear_to_pgood_us", real'(env.cycle - cleared) / real'(CLK_PER_US), "us");
    env.plant.set_load(4.0 * active_count, 10.0);
    measure_regulation("after_clear", 100.0, 50.0, 0.01);
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check((faults & BAD_START_FAULTS) == 0, "after_clear_no_faults", $sformatf(
             "FAULT_STATUS 0x%08h", faults));
    env.apb.read(ADDR_STATUS, status);
    sb.measure_band("after_clear_retry_count", real'(status[19:16]), 0.0, 0.0, "count");
    check_pins("latch");
  endtask

endclass
