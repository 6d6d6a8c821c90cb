// Top-level tests of margining, tracking, soft stop, protection, transient path, bank switch and load sweep

class tk_test_feature extends tk_test_rail;

  function new(tk_env env, string name);
    super.new(env, name);
  endfunction

  task commit_ctrl(reg_ctrl_t ctrl);
    env.apb.write_reg(REG_CTRL, ctrl);
    env.apb.commit();
  endtask

  function int unsigned ref_mv();
    return int'(env.rif.adc_ref_code);
  endfunction

  function int unsigned ramp_div();
    reg_ramp_t ramp;
    ramp = env.regs.active[REG_RAMP];
    return ramp.ramp_div == 0 ? 1 : int'(ramp.ramp_div);
  endfunction

  function bit any_stage_enabled();
    for (int k = 0; k < env.num_ch; k++) if (env.rif.pad_pwm_en[k] === 1'b1) return 1'b1;
    return 1'b0;
  endfunction

  task read_faults(output logic [31:0] faults);
    env.apb.read(ADDR_FAULT_STATUS, faults);
  endtask

  task transient_events(output int unsigned count);
    logic [31:0] iout;
    env.apb.read(ADDR_IOUT_STATUS, iout);
    count = int'(iout[31:16]);
  endtask

  // Polls until the reference shows a value, and returns the cycle it did
  task wait_ref(int unsigned mv, real timeout_us, string label, output longint unsigned seen_cycle);
    longint unsigned start;
    start = env.cycle;
    while (ref_mv() != mv && env.cycle - start < longint'(timeout_us * CLK_PER_US)) env.wait_cycles(1);
    seen_cycle = env.cycle;
    sb.check(ref_mv() == mv, label, $sformatf("reference %0d mV instead of %0d mV", ref_mv(), mv));
  endtask

  task start_and_regulate(real load_a);
    real took_us;
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(load_a, 10.0);
  endtask

endclass

// Margin up, down and back, with the reference slewed at the ramp rate
class tk_test_margin extends tk_test_feature;

  // Reference steps seen by the slew watcher
  int unsigned big_steps;
  int unsigned early_steps;
  int unsigned steps_seen;
  longint unsigned pgood_low_cycles;
  bit watching_ref;

  function new(tk_env env);
    super.new(env, "margin");
  endfunction

  task watch_reference();
    int unsigned last;
    longint unsigned last_step;
    bit first;
    watching_ref = 1'b1;
    last = ref_mv();
    last_step = env.cycle;
    first = 1'b1;
    fork
      while (watching_ref) begin
        int unsigned now;
        env.wait_cycles(1);
        now = ref_mv();
        if (env.rif.pgood !== 1'b1) pgood_low_cycles++;
        if (now == last) continue;
        steps_seen++;
        if (now > last + 1 || last > now + 1) big_steps++;
        if (!first && env.cycle - last_step < longint'(ramp_div())) early_steps++;
        first = 1'b0;
        last = now;
        last_step = env.cycle;
      end
    join_none
  endtask

  virtual task run();
    reg_ctrl_t ctrl;
    longint unsigned seen;
    logic [31:0] faults;

    start_and_regulate(2.0 * active_count);
    measure_regulation("nominal", 100.0, 50.0, 0.01);
    watch_reference();
    for (int i = 0; i < 3; i++) begin
      longint unsigned committed;
      margin_e margin;
      int unsigned expected;
      string name;
      margin = i == 0 ? MARGIN_UP : i == 1 ? MARGIN_DOWN : MARGIN_NONE;
      expected = i == 0 ? 840 : i == 1 ? 760 : 800;
      name = i == 0 ? "margin_up" : i == 1 ? "margin_down" : "margin_none";
      ctrl = env.regs.get(REG_CTRL);
      ctrl.margin = margin;
      commit_ctrl(ctrl);
      committed = env.cycle;
      wait_ref(expected, 100.0, {name, "_reference"}, seen);
      sb.info({name, "_slew_us"}, real'(seen - committed) / real'(CLK_PER_US), "us");
      target_v = real'(expected) / 1000.0;
      if (env.cycle - committed < 100 * CLK_PER_US) env.wait_cycles(100 * CLK_PER_US - (env.cycle - committed));
      measure_regulation(name, 0.0, 50.0, 0.01);
      sb.measure_band({name, "_reference_mv"}, real'(ref_mv()), real'(expected),
                      real'(expected), "mV");
    end
    watching_ref = 1'b0;
    sb.measure_max("margin_reference_steps_over_1mv", real'(big_steps), 0.0, "count");
    sb.measure_max("margin_reference_steps_early", real'(early_steps), 0.0, "count");
    sb.measure_band("margin_reference_steps", real'(steps_seen), 160.0, 160.0, "count");
    sb.info("margin_pgood_low_cycles", real'(pgood_low_cycles), "cycles");
    read_faults(faults);
    sb.check((faults & BAD_START_FAULTS) == 0, "margin_no_faults", $sformatf("FAULT_STATUS 0x%08h",
             faults));
    check_pins("margin");
  endtask

endclass

// Tracking input below the target, rising, released, and a falling step in regulation
class tk_test_tracking extends tk_test_feature;

  int unsigned above_count;
  int unsigned below_count;
  bit watching_track;

  function new(tk_env env);
    super.new(env, "tracking");
  endfunction

  // The reference must never pass trk_code of two cycles before, nor lag it by more than 1 mV once a
  // ramp step has had time to follow
  task watch_tracking();
    int unsigned history[$];
    longint unsigned last_rise;
    watching_track = 1'b1;
    last_rise = env.cycle;
    fork
      while (watching_track) begin
        int unsigned limit;
        env.wait_cycles(1);
        history.push_back(int'(env.rif.trk_code));
        if (history.size() < 3) continue;
        limit = history[0];
        if (history[1] > history[0]) last_rise = env.cycle;
        void'(history.pop_front());
        if (ref_mv() > limit) begin
          above_count++;
          if (above_count <= 4) $display("[%0t] reference %0d mV above trk_code %0d mV", $time, ref_mv(), limit);
        end
        if (env.cycle - last_rise > longint'(ramp_div()) + 2 && ref_mv() + 1 < limit) begin
          below_count++;
          if (below_count <= 4) $display("[%0t] reference %0d mV lags trk_code %0d mV", $time, ref_mv(), limit);
        end
      end
    join_none
  endtask

  virtual task run();
    reg_ctrl_t ctrl;
    real took_us;
    seq_state_e state;
    longint unsigned seen;
    longint unsigned change_cycle;
    longint unsigned step_cycle;
    int unsigned events_before;
    int unsigned events_after;
    logic [31:0] faults;
    bit reseeded;

    ctrl = env.regs.get(REG_CTRL);
    ctrl.track_en = 1'b1;
    env.apb.write_reg(REG_CTRL, ctrl);
    env.rif.trk_code = 10'd400;
    env.rif.trk_valid = 1'b1;
    env.wait_us(2.0);
    start_rail();
    env.plant.set_load(1.0 * active_count, 10.0);
    env.wait_us(200.0);

    // Held at the tracking input in RAMP
    sb.measure_band("held_reference_mv", real'(ref_mv()), 400.0, 400.0, "mV");
    read_state(state);
    sb.check(state == SEQ_RAMP, "held_in_ramp", $sformatf("state %s", state.name()));
    sb.check(env.rif.pgood !== 1'b1, "held_pgood_low", "power-good high while tracking holds the ramp");
    target_v = 0.4;
    measure_regulation("held_400mv", 0.0, 50.0, 0.01);

    // Rising at half the ramp rate
    watch_tracking();
    for (int mv = 401; mv <= 700; mv++) begin
      env.wait_cycles(2 * ramp_div());
      env.rif.trk_code = 10'(mv);
    end
    env.wait_cycles(ramp_div() + 4);
    sb.measure_band("followed_reference_mv", real'(ref_mv()), 700.0, 700.0, "mV");
    target_v = 0.7;
    measure_regulation("followed_700mv", 20.0, 50.0, 0.01);

    // Released above the target
    watching_track = 1'b0;
    env.rif.trk_code = 10'd1023;
    wait_pgood(1000.0, took_us);
    sb.measure_max("tracking_reference_above_trk", real'(above_count), 0.0, "cycles");
    sb.measure_max("tracking_reference_lagging", real'(below_count), 0.0, "cycles");
    target_v = 0.8;
    measure_regulation("released", 100.0, 50.0, 0.01);

    // Falling step in REGULATE
    transient_events(events_before);
    clear_fault_status();
    env.wait_cycles(3);
    step_cycle = env.cycle;
    env.rif.trk_code = 10'd700;
    change_cycle = 0;
    reseeded = 1'b0;
    while (env.cycle - step_cycle < 16) begin
      env.wait_cycles(1);
      if (change_cycle == 0 && ref_mv() == 700) change_cycle = env.cycle;
      if (env.oif.seq_ctrl.ref_step === 1'b1 && change_cycle != 0 && env.cycle - change_cycle <= 4)
        reseeded = 1'b1;
    end
    sb.measure_band("falling_step_reference_cycles", real'(change_cycle - step_cycle), 2.0, 2.0,
                    "cycles");
    sb.check(reseeded, "falling_step_reseed", "no ref_step within 4 cycles of the reference falling");
    target_v = 0.7;
    measure_regulation("after_falling_step", 200.0, 50.0, 0.01);
    transient_events(events_after);
    sb.measure_max("falling_step_transient_events", real'(events_after - events_before), 0.0, "count");
    read_faults(faults);
    sb.check((faults & BAD_START_FAULTS & ~(32'(1) << FLT_NEG_CURRENT)) == 0, "falling_step_no_faults",
             $sformatf("FAULT_STATUS 0x%08h", faults));
    sb.info("falling_step_neg_current_logged", real'(faults[FLT_NEG_CURRENT]), "flag");

    // Back to the target
    env.rif.trk_code = 10'd1023;
    wait_pgood(1000.0, took_us);
    target_v = 0.8;
    measure_regulation("after_release", 100.0, 50.0, 0.01);
    check_pins("tracking");
  endtask

endclass

// Soft stop to zero with the negative current limit acting
class tk_test_soft_stop extends tk_test_feature;

  function new(tk_env env);
    super.new(env, "soft_stop");
  endfunction

  virtual task run();
    reg_ocp_t ocp;
    reg_ctrl_t ctrl;
    longint unsigned committed;
    longint unsigned pgood_fall;
    longint unsigned first_step;
    longint unsigned at_zero;
    longint unsigned off_seen;
    int unsigned last;
    int unsigned big_steps;
    real vout_at_zero;
    logic [31:0] faults;
    bit slverr;

    start_and_regulate(0.5);
    measure_regulation("before_stop", 100.0, 50.0, 0.01);
    clear_fault_status();
    env.plant.lowest_phase_a = 0.0;

    // The lower limit goes in with the stop, so it cannot cut pulses at the start
    ocp = env.regs.get(REG_OCP);
    ocp.neg_limit = 10'd100;
    env.apb.write_reg(REG_OCP, ocp);
    ctrl = env.regs.get(REG_CTRL);
    ctrl.sw_en = 1'b0;
    env.apb.write_reg(REG_CTRL, ctrl);
    env.apb.write(ADDR_COMMIT, 32'h1, 4'hf, slverr);
    committed = env.cycle;
    while (env.rif.pgood === 1'b1 && env.cycle - committed < 1000) env.wait_cycles(1);
    pgood_fall = env.cycle;
    sb.measure_max("stop_pgood_fall_cycles", real'(pgood_fall - committed), 20.0, "cycles");

    // Reference down 1 mV every ramp_div cycles
    last = ref_mv();
    first_step = 0;
    big_steps = 0;
    while (ref_mv() != 0 && env.cycle - pgood_fall < longint'(1000 * ramp_div())) begin
      env.wait_cycles(1);
      if (ref_mv() != last) begin
        if (first_step == 0) first_step = env.cycle;
        if (last > ref_mv() + 1) big_steps++;
        last = ref_mv();
      end
    end
    at_zero = env.cycle;
    vout_at_zero = env.plant.vout_v;
    sb.measure_max("stop_reference_steps_over_1mv", real'(big_steps), 0.0, "count");
    sb.measure_band("stop_ramp_cycles", real'(at_zero - pgood_fall), real'(800 * ramp_div() - ramp_div()),
                    real'(800 * ramp_div() + ramp_div()), "cycles");
    sb.info("stop_vout_at_zero_reference_mv", vout_at_zero * 1000.0, "mV");
    wait_state(SEQ_OFF, 20.0, "stop_off", off_seen);
    sb.info("stop_off_after_zero_cycles", real'(off_seen - at_zero), "cycles");

    sb.measure_min("stop_lowest_phase_a", env.plant.lowest_phase_a, negative_bound_a(0.8), "A");
    read_faults(faults);
    sb.check(faults[FLT_NEG_CURRENT], "stop_neg_limit_acted", $sformatf("FAULT_STATUS 0x%08h", faults));
    sb.check((faults & BAD_START_FAULTS & ~(32'(1) << FLT_NEG_CURRENT)) == 0, "stop_no_faults",
             $sformatf("FAULT_STATUS 0x%08h", faults));

    // Nothing biased or driven once OFF
    env.wait_cycles(4);
    watch_drive();
    env.wait_us(50.0);
    watching = 1'b0;
    sb.measure_max("off_drive_cycles", real'(drive_cycles), 0.0, "cycles");
    sb.measure_max("off_bias_cycles", real'(bias_cycles), 0.0, "cycles");
    env.regs.rail_running = 1'b0;
    check_pins("soft_stop");
  endtask

endclass

// Total and per-phase overcurrent, negative current limit, UV on a short, overtemperature of the last phase
class tk_test_protect extends tk_test_feature;

  function new(tk_env env);
    super.new(env, "protect");
  endfunction

  task set_hiccup_delay(int unsigned us);
    reg_hiccup_t hiccup;
    hiccup = env.regs.get(REG_HICCUP);
    hiccup.hiccup_delay_us = 16'(us);
    env.apb.write_reg(REG_HICCUP, hiccup);
  endtask

  // First cycle of a stretch of a whole period with no stage enabled; the dead times alone tri-state
  // every stage of a single phase for a few cycles
  task wait_all_released(longint unsigned limit_cycles, output longint unsigned seen_cycle);
    longint unsigned start;
    reg_dpwm_t dpwm;
    dpwm = env.regs.active[REG_DPWM];
    start = env.cycle;
    seen_cycle = 0;
    while (env.cycle - start < limit_cycles) begin
      env.wait_cycles(1);
      if (any_stage_enabled()) seen_cycle = 0;
      else if (seen_cycle == 0) seen_cycle = env.cycle;
      if (seen_cycle != 0 && env.cycle - seen_cycle > longint'(dpwm.period) + 8) break;
    end
    if (seen_cycle == 0) seen_cycle = env.cycle;
  endtask

  task oc_total();
    reg_oct_t oct;
    logic [31:0] faults;
    logic [31:0] prot;
    longint unsigned over;
    longint unsigned released;
    real low_a;
    real high_a;
    real took_us;
    int unsigned limit;
    longint unsigned first_over;
    logic [12:0] reset_limit;
    limit = active_count >= 6 ? 600 : 300;
    low_a = active_count >= 6 ? 20.0 : 10.0;
    high_a = 2.0 * low_a;
    set_hiccup_delay(200);
    start_and_regulate(low_a);
    measure_regulation("before_oc", 100.0, 20.0, 0.01);

    // The soft-start charge current passes the lower limit, so it is committed in regulation
    oct = env.regs.get(REG_OCT);
    reset_limit = oct.oc_total_limit;
    oct.oc_total_limit = 13'(limit);
    env.apb.write_reg(REG_OCT, oct);
    env.apb.commit();
    measure_regulation("limit_lowered", 20.0, 20.0, 0.01);

    // The count restarts on any sample at or below the limit, so the bound runs from the last one
    env.plant.set_load(high_a, 10.0);
    over = 0;
    first_over = 0;
    fork
      begin
        wait_all_released(200 * CLK_PER_US, released);
      end
      while (env.oif.seq_ctrl.state != SEQ_HICCUP && env.cycle < env.watchdog_cycles) begin
        env.wait_cycles(1);
        if (int'(env.oif.itotal) > int'(limit)) begin
          if (first_over == 0) first_over = env.cycle;
        end else begin
          over = env.cycle;
        end
      end
    join
    sb.info("oc_total_first_over_to_shutdown_cycles", real'(released - first_over), "cycles");
    sb.measure_max("oc_total_shutdown_cycles", real'(released - over), real'(oct.oc_total_count * 16 + 4),
                   "cycles");
    env.plant.set_load(low_a, 100.0);
    read_faults(faults);
    sb.check(faults[FLT_OC_TOTAL] && faults[FLT_HICCUP], "oc_total_logged", $sformatf(
             "FAULT_STATUS 0x%08h", faults));
    env.apb.read(ADDR_PROT_STATUS, prot);
    sb.measure_band("oc_total_retry_count", real'(prot[3:0]), 1.0, 1.0, "count");
    oct.oc_total_limit = reset_limit;
    env.apb.write_reg(REG_OCT, oct);
    env.apb.commit();
    wait_pgood(3000.0, took_us);
    measure_regulation("after_oc", 100.0, 50.0, 0.01);
  endtask

  // A shorted high-side FET: the fast limit cannot hold it, so the persistence count retires it
  task oc_phase();
    reg_ocp_t ocp;
    reg_dpwm_t dpwm;
    logic [31:0] faults;
    longint unsigned below;
    longint unsigned fault_cycle;
    longint unsigned dropped;
    int unsigned channel;
    int unsigned spare;
    real took_us;
    if (!$value$plusargs("fault_ch=%d", channel)) channel = 2;
    spare = active_count;
    start_and_regulate(2.0 * active_count);
    measure_regulation("before_short", 100.0, 20.0, 0.01);
    ocp = env.regs.get(REG_OCP);
    ocp.oc_persist = 8'd1;
    env.apb.write_reg(REG_OCP, ocp);
    env.apb.commit();
    dpwm = env.regs.active[REG_DPWM];

    env.pulses.clear_counts();
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    env.stages.inject(channel, STAGE_FAULT_SHORT);
    fault_cycle = env.cycle;
    below = env.cycle;
    while (env.rif.pad_bias_en[channel] === 1'b1 && env.cycle - fault_cycle < 100 * CLK_PER_US) begin
      env.wait_cycles(1);
      if (env.plant.phase_a[channel] <= 0.05 * real'(ocp.oc_phase_limit)) below = env.cycle;
    end
    dropped = env.cycle;
    env.retired[channel] = 1'b1;
    sb.check(env.rif.pad_bias_en[channel] !== 1'b1, "short_retired", "channel still biased after 100 us");
    sb.measure_max("short_bias_off_cycles", real'(dropped - below), 2.0 * real'(dpwm.period) + 20.0, "cycles");
    read_faults(faults);
    // The short detector decides a shorted high side before the persistence
    // count does, and the phase is retired once, under SHORT
    sb.check(faults[FLT_SHORT], "short_logged", $sformatf("FAULT_STATUS 0x%08h", faults));

    // The output that the short charged up must come back with the spare switching
    wait_pgood(3000.0, took_us);
    env.wait_us(100.0);
    sb.info("short_peak_phase_a", env.plant.peak_phase_a, "A");
    sb.info("short_vout_max_mv", env.vmon.window_max_v * 1000.0, "mV");
    sb.info("short_to_pgood_us", real'(env.cycle - fault_cycle) / real'(CLK_PER_US), "us");
    read_faults(faults);
    sb.info("short_fault_status", real'(faults), "bits");
    sb.check(env.pulses.switching_count(env.cycle, 5 * CLK_PER_US) > 0 && env.rif.pad_bias_en[spare] === 1'b1,
             "short_spare_switching", $sformatf("spare %0d not biased and switching", spare));
    measure_regulation("after_short", 0.0, 50.0, 0.01);
  endtask

  // A low-resistance phase with trims off: the fast limit must hold it near oc_phase_limit
  task oc_fast();
    reg_ocp_t ocp;
    reg_ctrl_t ctrl;
    int unsigned channel;
    real bound_a;
    if (!$value$plusargs("fault_ch=%d", channel)) channel = 2;
    ctrl = env.regs.get(REG_CTRL);
    ctrl.trim_en = 1'b0;
    env.apb.write_reg(REG_CTRL, ctrl);
    env.plant.phase_ohm[channel] = 0.5e-3;
    start_and_regulate(2.0 * active_count);
    measure_regulation("before_overload", 100.0, 20.0, 0.01);
    ocp = env.regs.active[REG_OCP];
    env.plant.peak_phase_a = 0.0;
    env.plant.set_load(8.0 * active_count, 10.0);
    measure_regulation("overload", 100.0, 50.0, 0.01);

    // A sample every 16 cycles, the flag one cycle later and the cut two more, at the high-side slew
    bound_a = 0.05 * real'(ocp.oc_phase_limit) + (env.plant.vin_v - target_v) / env.plant.inductance_h *
        real'(ADC_SAMPLE_CYCLES + 3) * env.plant.step_s;
    sb.measure_max("overload_peak_phase_a", env.plant.peak_phase_a, bound_a, "A");
    for (int k = 0; k < active_count; k++) sb.info($sformatf("overload_ch%0d_a", k), env.plant.phase_a[k], "A");
  endtask

  task neg_limit();
    reg_ocp_t ocp;
    logic [31:0] faults;
    start_and_regulate(1.0 * active_count);
    measure_regulation("before_sink", 100.0, 20.0, 0.01);

    // Committed in regulation, so the lower limit cannot cut pulses at the end of the soft start
    ocp = env.regs.get(REG_OCP);
    ocp.neg_limit = 10'd100;
    env.apb.write_reg(REG_OCP, ocp);
    env.apb.commit();
    measure_regulation("limit_lowered", 20.0, 20.0, 0.01);
    clear_fault_status();
    env.plant.lowest_phase_a = 0.0;
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    env.plant.set_load(-2.5 * active_count, 1000.0);
    env.wait_us(20.0);
    env.plant.set_load(1.0 * active_count, 1000.0);
    env.wait_us(20.0);
    sb.info("sink_vout_max_mv", env.vmon.window_max_v * 1000.0, "mV");
    sb.measure_min("sink_lowest_phase_a", env.plant.lowest_phase_a, negative_bound_a(env.vmon.window_max_v), "A");
    read_faults(faults);
    sb.check(faults[FLT_NEG_CURRENT], "sink_neg_limit_acted", $sformatf("FAULT_STATUS 0x%08h", faults));
    sb.check(!faults[FLT_OV] && !faults[FLT_HICCUP], "sink_no_ov", $sformatf("FAULT_STATUS 0x%08h", faults));
    measure_regulation("after_sink", 80.0, 50.0, 0.01);
  endtask

  task uv_short();
    reg_oct_t oct;
    reg_ocp_t ocp;
    reg_hiccup_t hiccup;
    reg_ot_t ot;
    logic [31:0] faults;
    logic [31:0] prot;
    longint unsigned entered;
    longint unsigned left;
    longint unsigned latched_cycle;
    seq_state_e state;
    real took_us;
    bit err;
    oct = env.regs.get(REG_OCT);
    oct.oc_total_limit = 13'd4095;
    env.apb.write_reg(REG_OCT, oct);
    ocp = env.regs.get(REG_OCP);
    ocp.oc_phase_limit = 10'd511;
    env.apb.write_reg(REG_OCP, ocp);

    // The stage model heats by 2.5 degC per ampere with no current limit, so into the short every
    // stage would overheat and retire before undervoltage acts
    ot = env.regs.get(REG_OT);
    ot.ot_limit = 8'd255;
    env.apb.write_reg(REG_OT, ot);
    set_hiccup_delay(200);
    hiccup = env.regs.get(REG_HICCUP);
    start_and_regulate(2.0 * active_count);
    measure_regulation("before_short", 100.0, 20.0, 0.01);

    env.plant.short_ohm = 50.0e-6;
    for (int r = 1; r <= hiccup.retry_limit; r++) begin
      wait_state(SEQ_HICCUP, 400.0, $sformatf("short_hiccup%0d", r), entered);
      env.apb.read(ADDR_PROT_STATUS, prot);
      sb.measure_band($sformatf("short_hiccup%0d_retry_count", r), real'(prot[3:0]), real'(r), real'(r),
                      "count");
      if (r == 1) begin
        read_faults(faults);
        sb.check(faults[FLT_UV] && faults[FLT_HICCUP], "short_uv_logged", $sformatf(
                 "FAULT_STATUS 0x%08h", faults));
      end
      wait_state(SEQ_PREBIAS, 250.0, $sformatf("short_hiccup%0d_restart", r), left);
      sb.measure_band($sformatf("short_hiccup%0d_delay_us", r), real'(left - entered) / real'(CLK_PER_US),
                      200.0 - 8.0 / real'(CLK_PER_US), 201.0 + 8.0 / real'(CLK_PER_US), "us");
    end
    wait_state(SEQ_LATCHED, 400.0, "short_latched", latched_cycle);
    env.apb.read(ADDR_PROT_STATUS, prot);
    sb.check(prot[4], "short_prot_latched", $sformatf("PROT_STATUS 0x%08h", prot));
    read_faults(faults);
    sb.check(faults[FLT_UV] && faults[FLT_HICCUP] && faults[FLT_LATCHED], "short_latched_logged",
             $sformatf("FAULT_STATUS 0x%08h", faults));
    env.wait_cycles(2);
    sb.check(env.rif.irq === 1'b1, "short_latched_irq", "irq low with LATCHED set");
    watch_drive();
    env.wait_us(400.0);
    watching = 1'b0;
    read_state(state);
    sb.check(state == SEQ_LATCHED, "short_latch_held", $sformatf("state %s", state.name()));
    sb.measure_max("short_latched_drive_cycles", real'(drive_cycles), 0.0, "cycles");

    // Short removed, latch cleared
    env.plant.short_ohm = 0.0;
    env.apb.write(ADDR_CMD, 32'h1, 4'hf, err);
    clear_fault_status();
    wait_pgood(3000.0, took_us);
    measure_regulation("after_clear", 100.0, 50.0, 0.01);
  endtask

  task ot_last_phase();
    logic [31:0] faults;
    logic [31:0] roles;
    reg_ot_t ot;
    longint unsigned fault_cycle;
    longint unsigned released;
    longint unsigned entered;
    real took_us;
    write_field_phase(1, 0);
    set_hiccup_delay(200);
    start_and_regulate(4.0);
    measure_regulation("before_ot", 100.0, 20.0, 0.01);
    ot = env.regs.active[REG_OT];

    env.stages.inject(0, STAGE_FAULT_OVERTEMP);
    fault_cycle = env.cycle;
    wait_all_released(longint'(ot.ot_count + 2) * CLK_PER_US + 200, released);
    sb.measure_max("ot_shutdown_cycles", real'(released - fault_cycle),
                   real'((ot.ot_count == 0 ? 1 : ot.ot_count) + 1) * CLK_PER_US + 84.0, "cycles");
    wait_state(SEQ_HICCUP, 20.0, "ot_hiccup", entered);
    env.stages.fault[0] = STAGE_FAULT_NONE;
    read_faults(faults);
    sb.check(faults[FLT_OT] && faults[FLT_HICCUP], "ot_logged", $sformatf("FAULT_STATUS 0x%08h", faults));
    env.apb.read(ADDR_ROLES, roles);
    sb.check(role_e'(roles[2:0]) != ROLE_RETIRED, "ot_last_phase_kept", $sformatf("ROLES 0x%08h", roles));
    wait_pgood(3000.0, took_us);
    measure_regulation("after_ot", 100.0, 50.0, 0.01);
  endtask

  virtual task run();
    string which;
    if (!$value$plusargs("prot_case=%s", which)) which = "oc_total";
    case (which)
      "oc_total": oc_total();
      "oc_phase": oc_phase();
      "oc_fast": oc_fast();
      "neg_limit": neg_limit();
      "uv_short": uv_short();
      "ot_last_phase": ot_last_phase();
      default: sb.check(1'b0, "prot_case", {"unknown case ", which});
    endcase
    check_pins(which);
  endtask

endclass

// All-on on a load step and blanking on its release, with the handback duty
class tk_test_transient extends tk_test_feature;

  // Most the loop's answer may lift and lower the duty before the event, duty LSB
  localparam int TRANS_ANSWER_RISE = 64;
  localparam int TRANS_ANSWER_FALL = 48;

  // One override and its handback as the transient path's inputs show them
  int unsigned handbacks;
  int unsigned handback_errors;
  int unsigned allon_seen;
  int unsigned blank_seen;
  bit watching_trans;

  function new(tk_env env);
    super.new(env, "transient");
  endfunction

  // D0 is the mean of the last eight duty updates outside an override, I0 the total current in the
  // cycle of the sample that starts the override, I1 the total current in the last cycle of it
  task watch_handback();
    int d0;
    int unsigned duties[$];
    int i0;
    int i1;
    int last_itotal;
    bit in_override;
    bit sample_last;
    bit d0_known;
    bit lost;
    int phases;
    watching_trans = 1'b1;
    lost = 1'b0;
    phases = int'(env.oif.n_active);
    in_override = 1'b0;
    d0 = 0;
    d0_known = 1'b0;
    fork
      while (watching_trans) begin
        logic hold_now;
        env.wait_cycles(1);
        hold_now = env.oif.trans_ctrl.hold === 1'b1;
        if (!in_override && hold_now) begin
          in_override = 1'b1;
          i0 = last_itotal;
          if (env.oif.trans_ctrl.allon === 1'b1) allon_seen++;
          if (env.oif.trans_ctrl.blank === 1'b1) blank_seen++;
          if (!sample_last) handback_errors++;
        end else if (in_override && !hold_now) begin
          int expected;
          int recent;
          int earlier;
          int rise;
          int fall;
          reg_trans_t trans_now;
          in_override = 1'b0;
          trans_now = env.regs.get(REG_TRANS);
          recent = 0;
          earlier = 0;
          foreach (duties[k]) begin
            if (k < 8) earlier += duties[k];
            else recent += duties[k];
          end
          recent = recent >>> 3;
          earlier = earlier >>> 3;

          // The recent mean is kept within the loop's answer bound of the earlier one, and at
          // the earlier one after a lost phase. The model clears the lost phase only when the
          // count rises, not at the rearm, which the transient tests never reach with a phase lost.
          rise = lost ? 0 : TRANS_ANSWER_RISE;
          fall = lost ? 0 : TRANS_ANSWER_FALL;
          if (recent > earlier + rise) d0 = earlier + rise;
          else if (recent < earlier - fall) d0 = earlier - fall;
          else d0 = recent;
          expected = int'(d0) + ((i1 - i0) >>> trans_now.load_shift);
          if (expected < 0) expected = 0;
          if (expected > 4095) expected = 4095;
          if (env.oif.trans_preload.valid === 1'b1 && d0_known) begin
            handbacks++;
            $display("[%0t] handback D0 %0d I0 %0d I1 %0d preload %0d expected %0d", $time, d0, i0, i1,
                     env.oif.trans_preload.duty, expected);
            if (int'(env.oif.trans_preload.duty) != expected) handback_errors++;
          end
        end
        if (in_override) i1 = int'(env.oif.itotal);
        if (!in_override && env.oif.duty_s6.valid === 1'b1) begin
          duties.push_back(env.oif.duty_s6.duty);
          if (duties.size() > 16) void'(duties.pop_front());
          d0_known = duties.size() == 16;
        end
        sample_last = env.oif.err_s2.valid === 1'b1;
        last_itotal = int'(env.oif.itotal);
        if (int'(env.oif.n_active) < phases) lost = 1'b1;
        if (int'(env.oif.n_active) > phases) lost = 1'b0;
        phases = int'(env.oif.n_active);
      end
    join_none
  endtask

  virtual task run();
    reg_trans_t trans;
    real low_a;
    real high_a;
    real before_v;
    real undershoot_mv;
    real settle_us;
    int unsigned events_before;
    int unsigned events_after;
    int unsigned level;
    int unsigned slope;
    logic [31:0] faults;
    trans = env.regs.get(REG_TRANS);
    if (!$value$plusargs("trans_level=%d", level)) level = 4;
    if (!$value$plusargs("trans_slope=%d", slope)) slope = 1;
    trans.level_thr = 9'(level);
    trans.slope_thr = 8'(slope);
    env.apb.write_reg(REG_TRANS, trans);
    low_a = 2.0 * active_count;
    high_a = 6.0 * active_count;
    start_and_regulate(low_a);
    watch_handback();
    measure_regulation("before_step", 150.0, 20.0, 0.01);
    before_v = env.vmon.mean_v();
    transient_events(events_before);

    // Step: all-on
    env.vmon.start(env.cycle, target_v - band_v(0.01), target_v + band_v(0.01), env.plant.vout_v);
    env.plant.set_load(high_a, high_a - low_a);
    env.wait_us(100.0);
    undershoot_mv = (((before_v > target_v) ? before_v : target_v) - env.vmon.window_min_v) * 1000.0;
    settle_us = real'(env.vmon.settle_cycles()) / real'(CLK_PER_US);
    sb.measure_min("step_allon_overrides", real'(allon_seen), 1.0, "count");
    if (active_count == 6) begin
      sb.measure_max("step_undershoot_mv", undershoot_mv, 35.0, "mV");
      sb.measure_max("step_settle_1pct_us", settle_us, 25.0, "us");
    end else begin
      sb.info("step_undershoot_mv", undershoot_mv, "mV");
      sb.info("step_settle_1pct_us", settle_us, "us");
    end
    measure_regulation("after_step", 50.0, 50.0, 0.01);

    // Release: blank
    env.vmon.start(env.cycle, target_v - band_v(0.01), target_v + band_v(0.01), env.plant.vout_v);
    env.plant.set_load(low_a, high_a - low_a);
    env.wait_us(100.0);
    sb.measure_min("release_blank_overrides", real'(blank_seen), 1.0, "count");
    sb.info("release_overshoot_mv", (env.vmon.window_max_v - target_v) * 1000.0, "mV");
    sb.info("release_settle_1pct_us", real'(env.vmon.settle_cycles()) / real'(CLK_PER_US), "us");
    measure_regulation("after_release", 50.0, 50.0, 0.01);
    watching_trans = 1'b0;

    transient_events(events_after);
    sb.measure_min("transient_events", real'(events_after - events_before), 2.0, "count");
    sb.measure_min("handbacks_checked", real'(handbacks), 2.0, "count");
    sb.measure_max("handback_duty_errors", real'(handback_errors), 0.0, "count");
    read_faults(faults);
    sb.check((faults & BAD_START_FAULTS & ~(32'(1) << FLT_NEG_CURRENT)) == 0, "transient_no_faults",
             $sformatf("FAULT_STATUS 0x%08h", faults));
    sb.info("transient_neg_current_logged", real'(faults[FLT_NEG_CURRENT]), "flag");
    check_pins("transient");
  endtask

endclass

// Coefficient bank switch under load
class tk_test_bank_switch extends tk_test_feature;

  function new(tk_env env);
    super.new(env, "bank_switch");
  endfunction

  virtual task run();
    reg_ctrl_t ctrl;
    logic [31:0] status;
    longint unsigned pgood_low;
    start_and_regulate(4.0 * active_count);
    env.wait_us(200.0);
    for (int i = 0; i < 2; i++) begin
      string label;
      bit bank;
      label = $sformatf("switch%0d", i);
      env.vmon.start(env.cycle, target_v - band_v(0.01), target_v + band_v(0.01), env.plant.vout_v);
      env.wait_us(10.0);
      ctrl = env.regs.get(REG_CTRL);
      ctrl.bank_sel = !ctrl.bank_sel;
      bank = ctrl.bank_sel;
      commit_ctrl(ctrl);
      pgood_low = 0;
      repeat (100 * CLK_PER_US) begin
        env.wait_cycles(1);
        if (env.rif.pgood !== 1'b1) pgood_low++;
      end
      env.apb.read(ADDR_STATUS, status);
      sb.check(status[14] == bank, {label, "_active_bank"}, $sformatf("STATUS 0x%08h", status));
      sb.measure_max({label, "_pgood_low_cycles"}, real'(pgood_low), 0.0, "cycles");
      sb.measure_band({label, "_vout_min_mv"}, env.vmon.window_min_v * 1000.0, (target_v - band_v(0.01)) * 1000.0,
                      (target_v + band_v(0.01)) * 1000.0, "mV");
      sb.measure_band({label, "_vout_max_mv"}, env.vmon.window_max_v * 1000.0, (target_v - band_v(0.01)) * 1000.0,
                      (target_v + band_v(0.01)) * 1000.0, "mV");
      env.wait_us(100.0);
    end
    check_no_faults("bank_switch");
    check_pins("bank_switch");
  endtask

endclass

// Slow load ramp up and down with shedding and pulse skipping
class tk_test_load_sweep extends tk_test_feature;

  typedef struct {
    longint unsigned cycle;
    int unsigned n_from;
    int unsigned n_to;
    real load_a;
    bit rising;
  } n_change_t;

  n_change_t changes[$];
  real skip_enter_a[$];
  real skip_leave_a[$];
  bit skip_enter_rising[$];
  bit skip_leave_rising[$];
  bit rising;
  bit watching_sweep;
  real vout_min_v;
  real vout_max_v;
  longint unsigned pgood_low;

  function new(tk_env env);
    super.new(env, "load_sweep");
  endfunction

  task watch_sweep();
    int unsigned last_n;
    bit last_skip;
    watching_sweep = 1'b1;
    last_n = int'(env.oif.n_active);
    last_skip = env.oif.pm_ctrl.skip_mode === 1'b1;
    vout_min_v = env.plant.vout_v;
    vout_max_v = env.plant.vout_v;
    fork
      while (watching_sweep) begin
        int unsigned n;
        bit skip;
        env.wait_cycles(1);
        n = int'(env.oif.n_active);
        skip = env.oif.pm_ctrl.skip_mode === 1'b1;
        if (n != last_n) begin
          n_change_t c;
          c.cycle = env.cycle;
          c.n_from = last_n;
          c.n_to = n;
          c.load_a = env.plant.load_a;
          c.rising = rising;
          changes.push_back(c);
          $display("[%0t] N %0d to %0d at %.2f A (itotal %0d)", $time, last_n, n, env.plant.load_a,
                   env.oif.itotal);
        end
        if (skip && !last_skip) begin
          skip_enter_a.push_back(env.plant.load_a);
          skip_enter_rising.push_back(rising);
          $display("[%0t] pulse skipping entered at %.2f A", $time, env.plant.load_a);
        end
        if (!skip && last_skip) begin
          skip_leave_a.push_back(env.plant.load_a);
          skip_leave_rising.push_back(rising);
          $display("[%0t] pulse skipping left at %.2f A", $time, env.plant.load_a);
        end
        last_n = n;
        last_skip = skip;
        if (env.plant.vout_v < vout_min_v) vout_min_v = env.plant.vout_v;
        if (env.plant.vout_v > vout_max_v) vout_max_v = env.plant.vout_v;
        if (env.rif.pgood !== 1'b1) pgood_low++;
      end
    join_none
  endtask

  virtual task run();
    reg_ctrl_t ctrl;
    reg_phase_t phase;
    reg_phase_thr_t thr;
    reg_dpwm_t dpwm;
    reg_pgood_t pg;
    real top_a;
    real slew;
    real dwell_a;
    int unsigned expect_n;
    int unsigned ups;
    int unsigned downs;
    int unsigned bad_order;
    bit entered_before;
    bit entered_falling;
    bit left_rising;

    ctrl = env.regs.get(REG_CTRL);
    ctrl.shed_en = 1'b1;
    ctrl.skip_en = 1'b1;
    env.apb.write_reg(REG_CTRL, ctrl);
    top_a = active_count >= 6 ? 48.0 : 24.0;
    slew = 0.05;
    start_and_regulate(1.0);
    phase = env.regs.active[REG_PHASE];
    thr = env.regs.active[REG_PHASE_THR];
    dpwm = env.regs.active[REG_DPWM];
    pg = env.regs.active[REG_PGOOD];

    rising = 1'b1;
    watch_sweep();
    env.wait_us(300.0);
    entered_before = skip_enter_a.size() > 0;
    changes.delete();

    env.plant.set_load(top_a, slew);
    env.wait_us((top_a - 1.0) / slew + 100.0);
    rising = 1'b0;
    env.plant.set_load(1.0, slew);
    env.wait_us((top_a - 1.0) / slew + 200.0);
    watching_sweep = 1'b0;

    // Every N once up and once down, in order, at its threshold
    dwell_a = slew * real'(phase.dwell_periods + 2) * real'(dpwm.period) / real'(CLK_PER_US);
    expect_n = 1;
    ups = 0;
    downs = 0;
    bad_order = 0;
    foreach (changes[i]) begin
      n_change_t c = changes[i];
      if (c.rising && c.n_to == c.n_from + 1 && c.n_from == expect_n) begin
        real at_a = real'(c.n_from * thr.i_add) * 0.05;
        ups++;
        expect_n++;
        sb.measure_band($sformatf("add_%0d_to_%0d_load_a", c.n_from, c.n_to), c.load_a, at_a - 2.0,
                        at_a + 2.0, "A");
      end else if (!c.rising && c.n_to + 1 == c.n_from && c.n_from == expect_n) begin
        real at_a = real'((c.n_from - 1) * thr.i_shed) * 0.05;
        downs++;
        expect_n--;
        sb.measure_band($sformatf("shed_%0d_to_%0d_load_a", c.n_from, c.n_to), c.load_a,
                        at_a - 2.0 - dwell_a, at_a + 2.0, "A");
      end else begin
        bad_order++;
      end
    end
    sb.measure_band("sweep_adds", real'(ups), real'(active_count - 1), real'(active_count - 1), "count");
    sb.measure_band("sweep_sheds", real'(downs), real'(active_count - 1), real'(active_count - 1), "count");
    sb.measure_max("sweep_other_n_changes", real'(bad_order), 0.0, "count");

    // Pulse skipping
    entered_falling = 1'b0;
    left_rising = 1'b0;
    sb.check(entered_before, "skip_at_start", "no pulse skipping at 1 A before the ramp");
    foreach (skip_enter_a[i]) begin
      sb.measure_band($sformatf("skip_enter%0d_load_a", i), skip_enter_a[i], 1.0, 5.0, "A");
      if (!skip_enter_rising[i]) entered_falling = 1'b1;
    end
    foreach (skip_leave_a[i]) begin
      sb.measure_band($sformatf("skip_leave%0d_load_a", i), skip_leave_a[i], 1.0, 5.0, "A");
      if (skip_leave_rising[i]) left_rising = 1'b1;
    end
    sb.check(left_rising, "skip_left_rising", "pulse skipping not left on the way up");
    sb.check(entered_falling, "skip_entered_falling", "pulse skipping not entered on the way down");

    sb.measure_band("sweep_vout_min_mv", vout_min_v * 1000.0, 1000.0 * target_v - real'(pg.pg_window_mv),
                    1000.0 * target_v + real'(pg.pg_window_mv), "mV");
    sb.measure_band("sweep_vout_max_mv", vout_max_v * 1000.0, 1000.0 * target_v - real'(pg.pg_window_mv),
                    1000.0 * target_v + real'(pg.pg_window_mv), "mV");
    sb.measure_max("sweep_pgood_low_cycles", real'(pgood_low), 0.0, "cycles");
    check_no_faults("load_sweep");
    check_pins("load_sweep");
  endtask

endclass
