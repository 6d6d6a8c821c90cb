// Top-level cases of loaded and light starts, pulse skipping, tracking, sample capture and the enable pin

// Timing draws from +seed: the phases of the ADC samples and the stage current samples against
// the switching period, and where the enable falls in that period
function automatic void tk_draw_sample_phases(tk_env env);
  env.adc.phase = $urandom_range(ADC_SAMPLE_CYCLES - 1, 0);
  env.stages.isense_offset = $urandom_range(ADC_SAMPLE_CYCLES - 1, 0);
endfunction

task automatic tk_draw_start_delay(tk_env env);
  reg_dpwm_t dpwm;
  int unsigned delay;
  dpwm = env.regs.active[REG_DPWM];
  delay = $urandom_range(int'(dpwm.period) - 1, 0);
  $display("DRAW adc phase %0d, isense offset %0d, enable delayed by %0d cycles", env.adc.phase,
           env.stages.isense_offset, delay);
  env.wait_cycles(delay);
endtask

class tk_start_case extends tk_test_feature;

  function new(tk_env env, string name);
    super.new(env, name);
    tk_draw_sample_phases(env);
  endfunction

  // Margined target of the shadow configuration, in volts
  function real margined_target_v();
    reg_vout_t vout;
    reg_ctrl_t ctrl;
    int unsigned target;
    int unsigned step;
    vout = env.regs.get(REG_VOUT);
    ctrl = env.regs.get(REG_CTRL);
    target = vout.target_mv;
    step = (target + 10) / 20;
    if (ctrl.margin == MARGIN_UP) target = target + step > 1023 ? 1023 : target + step;
    else if (ctrl.margin == MARGIN_DOWN) target -= step;
    return real'(target) / 1000.0;
  endfunction

  // Unlike start_rail, this keeps RAMP.prebias_max_us, and a ramp_div of 0 keeps the whole register
  task enable_rail(int unsigned ramp_div, bit by_pin = 1'b0);
    reg_ramp_t ramp;
    reg_ctrl_t ctrl;
    if (ramp_div != 0) begin
      ramp = env.regs.get(REG_RAMP);
      ramp.ramp_div = 16'(ramp_div);
      env.apb.write_reg(REG_RAMP, ramp);
    end
    ctrl = env.regs.get(REG_CTRL);
    ctrl.sw_en = !by_pin;
    ctrl.en_pin_sel = by_pin;
    write_ctrl(ctrl);
    target_v = margined_target_v();
    env.apb.commit();
    env.regs.rail_running = 1'b1;
    if (by_pin) env.rif.rail_en = 1'b1;
  endtask

  task check_start_peak(string label, real enabled_at_v);
    if (enabled_at_v >= target_v) begin
      sb.measure_max({label, "_peak_vout_mv"}, env.vmon.window_max_v * 1000.0,
                     enabled_at_v * 1000.0 + 2.0, "mV");
    end else begin
      sb.measure_max({label, "_peak_vout_mv"}, env.vmon.window_max_v * 1000.0,
                     (target_v + band_v(0.01)) * 1000.0, "mV");
    end
  endtask

  task wait_loop_mode(loop_mode_e mode, real timeout_us, output bit seen);
    logic [31:0] status;
    longint unsigned start;
    start = env.cycle;
    do begin
      env.apb.read(ADDR_STATUS, status);
      seen = status[13:12] == mode;
      if (!seen) env.wait_us(1.0);
    end while (!seen && env.cycle - start < longint'(timeout_us * CLK_PER_US));
  endtask

endclass

// Start from 0 V into 48 A that is drawn in full from 50 mV up
class tk_test_start_load_knee extends tk_start_case;

  function new(tk_env env);
    super.new(env, "start_load_knee");
  endfunction

  virtual task run();
    real took_us;
    real load_a;
    if (!$value$plusargs("start_load_a=%f", load_a)) load_a = 48.0;
    env.plant.load_knee_v = 0.05;
    env.plant.set_load(load_a, 1000.0);
    env.wait_us(2.0);
    tk_draw_start_delay(env);
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    enable_rail(10);
    wait_pgood(1500.0, took_us);
    sb.info("start_to_pgood_us", took_us, "us");
    check_start_peak("start", 0.0);
    check_no_faults("start");
    check_pins("start_load_knee");
  endtask

endclass

// Light start of the small build at the testbench's soft-start rate, with the period, target,
// margin, ramp rate, load and UV threshold given by plusargs
class tk_test_start_light extends tk_start_case;

  function new(tk_env env);
    super.new(env, "start_light");
  endfunction

  virtual task run();
    real took_us;
    real load_a;
    int unsigned period;
    int unsigned target_mv;
    int unsigned ramp_div;
    int unsigned uv_mv;
    string margin;
    reg_dpwm_t dpwm;
    reg_vin_t vin;
    reg_vout_t vout;
    reg_ctrl_t ctrl;
    reg_ovuv_t ovuv;
    if (!$value$plusargs("start_load_a=%f", load_a)) load_a = 2.0;
    if (!$value$plusargs("start_ramp_div=%d", ramp_div)) ramp_div = 10;

    // The duty per volt scales with the period
    if ($value$plusargs("start_period=%d", period)) begin
      dpwm = env.regs.get(REG_DPWM);
      vin = env.regs.get(REG_VIN);
      vin.vin_recip = 16'((int'(vin.vin_recip) * period + int'(dpwm.period) / 2) / int'(dpwm.period));
      dpwm.period = count_t'(period);
      env.apb.write_reg(REG_DPWM, dpwm);
      env.apb.write_reg(REG_VIN, vin);
    end
    if ($value$plusargs("start_target_mv=%d", target_mv)) begin
      vout = env.regs.get(REG_VOUT);
      vout.target_mv = ref_mv_t'(target_mv);
      env.apb.write_reg(REG_VOUT, vout);
    end
    if ($value$plusargs("start_margin=%s", margin)) begin
      ctrl = env.regs.get(REG_CTRL);
      ctrl.margin = margin == "down" ? MARGIN_DOWN : margin == "up" ? MARGIN_UP : MARGIN_NONE;
      write_ctrl(ctrl);
    end
    if ($value$plusargs("start_uv_mv=%d", uv_mv)) begin
      ovuv = env.regs.get(REG_OVUV);
      ovuv.uv_mv = ref_mv_t'(uv_mv);
      env.apb.write_reg(REG_OVUV, ovuv);
    end
    $display("CASE period %0d vin_recip %0d target %0d mV margined %.0f mV ramp_div %0d load %.1f A",
             env.regs.get(REG_DPWM) & 32'hff, env.regs.get(REG_VIN) & 32'hffff,
             env.regs.get(REG_VOUT) & 32'h3ff, margined_target_v() * 1000.0, ramp_div, load_a);

    env.plant.set_load(load_a, 1000.0);
    env.wait_us(2.0);
    tk_draw_start_delay(env);
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    enable_rail(ramp_div);
    wait_pgood(2000.0, took_us);
    sb.info("start_to_pgood_us", took_us, "us");
    check_start_peak("start", 0.0);
    check_no_faults("start");
    measure_regulation("after_start", 50.0, 50.0, 0.01);
    check_pins("start_light");
  endtask

endclass

// Load step out of pulse skipping
class tk_test_skip_step extends tk_start_case;

  function new(tk_env env);
    super.new(env, "skip_step");
  endfunction

  virtual task run();
    real took_us;
    real low_a;
    real high_a;
    real slew_a_per_us;
    bit skipping;
    reg_ctrl_t ctrl;
    if (!$value$plusargs("skip_low_a=%f", low_a)) low_a = 1.0;
    if (!$value$plusargs("skip_high_a=%f", high_a)) high_a = 20.0;
    if (!$value$plusargs("skip_slew=%f", slew_a_per_us)) slew_a_per_us = 4.0;
    ctrl = env.regs.get(REG_CTRL);
    ctrl.shed_en = 1'b1;
    ctrl.skip_en = 1'b1;
    write_ctrl(ctrl);
    env.plant.set_load(low_a, 1000.0);
    env.wait_us(2.0);
    tk_draw_start_delay(env);
    enable_rail(10);
    wait_pgood(2000.0, took_us);
    wait_loop_mode(LOOP_SKIP, 2000.0, skipping);
    sb.check(skipping, "skip_entered", "STATUS.loop_mode never read pulse skipping");
    env.wait_us(100.0);
    check_no_faults("before_step");

    // The step, and the rail back in its band
    $display("CASE load %.1f A to %.1f A at %.1f A/us", low_a, high_a, slew_a_per_us);
    env.vmon.start(env.cycle, target_v - band_v(0.01), target_v + band_v(0.01), env.plant.vout_v);
    env.plant.set_load(high_a, slew_a_per_us);
    env.wait_us(100.0);
    sb.info("step_min_vout_mv", env.vmon.window_min_v * 1000.0, "mV");
    sb.info("step_max_vout_mv", env.vmon.window_max_v * 1000.0, "mV");
    sb.info("step_settle_1pct_us", real'(env.vmon.settle_cycles()) / real'(CLK_PER_US), "us");
    check_no_faults("step");
    measure_regulation("after_step", 0.0, 50.0, 0.01);
    sb.check(env.rif.pgood === 1'b1, "pgood_after_step", "power-good low after the step");
    check_pins("skip_step");
  endtask

endclass

// One-cycle low glitch on rail_en of a pin-enabled rail in regulation
class tk_test_pin_glitch extends tk_start_case;

  function new(tk_env env);
    super.new(env, "pin_glitch");
  endfunction

  virtual task run();
    real took_us;
    seq_state_e state;
    longint unsigned pgood_low;
    longint unsigned ref_moved;
    int unsigned target_mv;
    env.wait_us(2.0);
    enable_rail(10, 1'b1);
    wait_pgood(2000.0, took_us);
    env.plant.set_load(2.0 * active_count, 10.0);
    measure_regulation("before_glitch", 100.0, 50.0, 0.01);
    target_mv = int'(target_v * 1000.0);

    // Low for exactly one rising edge
    env.wait_cycles($urandom_range(ADC_SAMPLE_CYCLES - 1, 0));
    env.rif.rail_en = 1'b0;
    env.wait_cycles(1);
    env.rif.rail_en = 1'b1;

    pgood_low = 0;
    ref_moved = 0;
    repeat (100 * CLK_PER_US) begin
      env.wait_cycles(1);
      if (env.rif.pgood !== 1'b1) pgood_low++;
      if (ref_mv() != target_mv) ref_moved++;
    end
    sb.measure_max("glitch_pgood_low_cycles", real'(pgood_low), 0.0, "cycles");
    sb.measure_max("glitch_reference_moved_cycles", real'(ref_moved), 0.0, "cycles");
    read_state(state);
    sb.check(state == SEQ_REGULATE, "glitch_still_regulating", $sformatf("state %s", state.name()));
    check_no_faults("glitch");
    measure_regulation("after_glitch", 0.0, 50.0, 0.01);
    check_pins("pin_glitch");
  endtask

endclass

// Pre-biased start near the target, with the load (0.1 A when absent), LOOP.settle_samples and the
// ramp divider given by plusargs (the reset values when absent), and +active=N phases without spares
class tk_test_settle_zero extends tk_start_case;

  function new(tk_env env);
    super.new(env, "settle_zero");
  endfunction

  virtual task run();
    real took_us;
    int unsigned prebias_mv;
    int unsigned settle_samples;
    int unsigned ramp_div;
    real load_a;
    real enabled_at_v;
    reg_loop_t loop;
    int unsigned active;
    if ($value$plusargs("active=%d", active)) write_field_phase(active, 0);
    if (!$value$plusargs("prebias_mv=%d", prebias_mv)) prebias_mv = 790;
    if (!$value$plusargs("start_load_a=%f", load_a)) load_a = 0.1;
    if (!$value$plusargs("settle_samples=%d", settle_samples)) settle_samples = 3;
    if (!$value$plusargs("start_ramp_div=%d", ramp_div)) ramp_div = 0;
    loop = env.regs.get(REG_LOOP);
    loop.settle_samples = 4'(settle_samples);
    env.apb.write_reg(REG_LOOP, loop);
    $display("CASE pre-bias %0d mV, load %.1f A, settle_samples %0d, ramp_div %0d (0 keeps the register)",
             prebias_mv, load_a, settle_samples, ramp_div);
    env.plant.vout_v = real'(prebias_mv) / 1000.0;
    env.plant.set_load(load_a, 1000.0);
    env.wait_us(2.0);
    tk_draw_start_delay(env);
    enabled_at_v = env.plant.vout_v;
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    enable_rail(ramp_div);
    wait_pgood(2000.0, took_us);
    sb.info("start_to_pgood_us", took_us, "us");
    sb.info("enabled_at_mv", enabled_at_v * 1000.0, "mV");
    check_start_peak("start", enabled_at_v);
    check_no_faults("start");
    check_pins("settle_zero");
  endtask

endclass

// Tracking rise to 700 mV at half the ramp rate, started once the output holds 400 mV. With
// +track_falls=N the input first falls N times in RAMP, 5 us apart, by 2 to 21 mV drawn from +seed
// or by +track_fall_mv each.
class tk_test_tracking_rise extends tk_start_case;

  function new(tk_env env);
    super.new(env, "tracking_rise");
  endfunction

  // Vout within 1 % of level_v for hold_us in a row
  task wait_output_holds(real level_v, real hold_us, real timeout_us, output bit held);
    longint unsigned start;
    longint unsigned inside_cycles;
    start = env.cycle;
    inside_cycles = 0;
    held = 1'b0;
    while (!held && env.cycle - start < longint'(timeout_us * CLK_PER_US)) begin
      env.wait_cycles(1);
      if (env.plant.vout_v >= 0.99 * level_v && env.plant.vout_v <= 1.01 * level_v) inside_cycles++;
      else inside_cycles = 0;
      held = inside_cycles >= longint'(hold_us * CLK_PER_US);
    end
  endtask

  virtual task run();
    int unsigned ramp_div;
    int unsigned falls;
    int unsigned fall_mv;
    int unsigned fixed_fall_mv;
    int unsigned code_mv;
    real load_a;
    real hold_us;
    bit held;
    seq_state_e state;
    reg_ctrl_t ctrl;
    if (!$value$plusargs("ramp_div=%d", ramp_div)) ramp_div = 10;
    if (!$value$plusargs("track_load_a=%f", load_a)) load_a = 1.0 * active_count;
    if (!$value$plusargs("track_hold_us=%f", hold_us)) hold_us = 20.0;
    if (!$value$plusargs("track_falls=%d", falls)) falls = 0;
    if (!$value$plusargs("track_fall_mv=%d", fixed_fall_mv)) fixed_fall_mv = 0;
    ctrl = env.regs.get(REG_CTRL);
    ctrl.track_en = 1'b1;
    write_ctrl(ctrl);
    env.rif.trk_code = 10'd400;
    env.rif.trk_valid = 1'b1;
    env.plant.set_load(load_a, 1000.0);
    env.wait_us(2.0);
    tk_draw_start_delay(env);
    enable_rail(ramp_div);
    wait_output_holds(0.4, hold_us, 1000.0, held);
    sb.check(held, "held_400mv", $sformatf("Vout %.1f mV, never %.0f us within 1 %% of 400 mV",
             env.plant.vout_v * 1000.0, hold_us));

    // Falls while the tracked start is still in RAMP
    code_mv = 400;
    for (int k = 0; k < int'(falls); k++) begin
      fall_mv = $urandom_range(21, 2);
      if (fixed_fall_mv != 0) fall_mv = fixed_fall_mv;
      code_mv -= fall_mv;
      $display("CASE fall %0d by %0d mV to %0d mV", k + 1, fall_mv, code_mv);
      env.rif.trk_code = 10'(code_mv);
      env.wait_us(5.0);
    end
    if (falls != 0) begin
      read_state(state);
      sb.check(state == SEQ_RAMP, "falls_in_ramp", $sformatf("state %s after the falls", state.name()));
    end

    for (int mv = int'(code_mv) + 1; mv <= 700; mv++) begin
      env.wait_cycles(2 * ramp_div);
      env.rif.trk_code = 10'(mv);
    end
    target_v = 0.7;
    measure_regulation("tracked_700mv", 20.0, 50.0, 0.01);
    sb.measure_band("tracked_reference_mv", real'(ref_mv()), 700.0, 700.0, "mV");
    check_no_faults("tracking");
    check_pins("tracking_rise");
  endtask

endclass

// DPWM timing fields below their reset values, with a normal start and three loads
class tk_test_dpwm_bounds extends tk_start_case;

  function new(tk_env env);
    super.new(env, "dpwm_bounds");
  endfunction

  virtual task run();
    real took_us;
    int unsigned value;
    real loads[3];
    reg_dpwm_t dpwm;
    dpwm = env.regs.get(REG_DPWM);
    if ($value$plusargs("bounds_dead=%d", value)) dpwm.dead_time = 4'(value);
    if ($value$plusargs("bounds_min_on=%d", value)) dpwm.min_on = 6'(value);
    if ($value$plusargs("bounds_min_off=%d", value)) dpwm.min_off = 6'(value);
    env.apb.write_reg(REG_DPWM, dpwm);
    $display("CASE dead %0d min_on %0d min_off %0d", dpwm.dead_time, dpwm.min_on, dpwm.min_off);
    loads[0] = 1.0;
    loads[1] = 4.0 * active_count;
    loads[2] = 8.0 * active_count;
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    check_no_faults("start");
    foreach (loads[i]) begin
      env.plant.set_load(loads[i], 10.0);
      env.pulses.clear_counts();
      measure_regulation($sformatf("load_%0dA", int'(loads[i])), 100.0, 50.0, 0.01);
      sb.info($sformatf("load_%0dA_ch0_shortest_pulse", int'(loads[i])), real'(env.pulses.min_high[0]),
              "counts");
    end
    check_no_faults("regulation");
    check_pins("dpwm_bounds");
  endtask

endclass

// Low-side cycles of every channel ahead of its first pulse in each start, and the lowest phase
// current, watched in the background of a start case
class tk_first_pulse_wait;

  tk_env env;
  bit watching;
  int unsigned starts;
  int unsigned worst_low_cycles;
  real min_phase_a;

  function new(tk_env env);
    this.env = env;
  endfunction

  task watch();
    bit run_prev;
    bit waiting[MAX_CH];
    int unsigned low_cycles[MAX_CH];
    longint unsigned rise;
    watching = 1'b1;
    run_prev = 1'b0;
    starts = 0;
    worst_low_cycles = 0;
    min_phase_a = 0.0;
    rise = 0;
    for (int k = 0; k < MAX_CH; k++) waiting[k] = 1'b0;
    while (watching) begin
      bit run;
      env.wait_cycles(1);
      run = env.oif.seq_ctrl.run === 1'b1;
      if (run && !run_prev) begin
        starts++;
        rise = env.cycle;
        for (int k = 0; k < env.num_ch; k++) begin
          waiting[k] = 1'b1;
          low_cycles[k] = 0;
        end
      end
      if (!run) for (int k = 0; k < env.num_ch; k++) waiting[k] = 1'b0;
      run_prev = run;
      for (int k = 0; k < env.num_ch; k++) begin
        if (env.plant.phase_a[k] < min_phase_a) min_phase_a = env.plant.phase_a[k];
        if (!waiting[k] || env.rif.pad_pwm_en[k] !== 1'b1) continue;
        if (env.rif.pad_pwm[k] === 1'b1) begin
          waiting[k] = 1'b0;
          $display("FIRST start %0d channel %0d: first pulse %0d cycles after run, %0d low-side cycles before it",
                   starts, k, env.cycle - rise, low_cycles[k]);
          if (low_cycles[k] > worst_low_cycles) worst_low_cycles = low_cycles[k];
        end else begin
          low_cycles[k]++;
        end
      end
    end
  endtask

  function void report(tk_scoreboard sb, string label, int unsigned min_starts, real neg_limit_a);
    sb.info({label, "_starts"}, real'(starts), "count");
    sb.check(starts >= min_starts, {label, "_starts_seen"}, $sformatf(
             "%0d starts, expected at least %0d", starts, min_starts));
    sb.measure_max({label, "_low_before_first_pulse"}, real'(worst_low_cycles), 0.0, "cycles");
    sb.measure_min({label, "_min_phase_a"}, min_phase_a, -neg_limit_a, "A");
  endfunction

endclass

// Hiccup restarts in CCM on one phase. In regulation the stage reports 140 C, and once HICCUP is
// entered it is back at 40 C with its bias kept. The hiccup delay is +ot_delay_us for every restart,
// or drawn from 20 to 79 us per restart when absent. With +ot_prebias_mv the output is lifted to
// that level in HICCUP, so the restart starts above the target.
class tk_test_ot_restart extends tk_start_case;

  tk_first_pulse_wait wait_watch;

  function new(tk_env env);
    super.new(env, "ot_restart");
    wait_watch = new(env);
  endfunction

  task set_hiccup(int unsigned delay_us);
    reg_hiccup_t hiccup;
    hiccup = env.regs.get(REG_HICCUP);
    hiccup.retry_limit = 4'd15;
    hiccup.hiccup_delay_us = 16'(delay_us);
    env.apb.write_reg(REG_HICCUP, hiccup);
  endtask

  virtual task run();
    int unsigned restarts;
    int unsigned fixed_delay_us;
    int unsigned delay_us;
    int unsigned ramp_div;
    real load_a;
    real ot_at_us;
    real took_us;
    real restart_v;
    int unsigned prebias_mv;
    logic [31:0] faults;
    reg_ocp_t ocp;
    if (!$value$plusargs("ot_restarts=%d", restarts)) restarts = 1;
    if (!$value$plusargs("ot_delay_us=%d", fixed_delay_us)) fixed_delay_us = 0;
    if (!$value$plusargs("ot_at_us=%f", ot_at_us)) ot_at_us = 581.0;
    if (!$value$plusargs("start_ramp_div=%d", ramp_div)) ramp_div = 40;
    if (!$value$plusargs("start_load_a=%f", load_a)) load_a = 1.0;
    if (!$value$plusargs("ot_prebias_mv=%d", prebias_mv)) prebias_mv = 0;
    ocp = env.regs.get(REG_OCP);
    write_field_phase(1, 0);
    set_hiccup(fixed_delay_us != 0 ? fixed_delay_us : 50);
    env.plant.set_load(load_a, 1000.0);
    fork
      wait_watch.watch();
    join_none
    env.wait_us(2.0);
    enable_rail(ramp_div);
    wait_pgood(2000.0, took_us);
    check_no_faults("start");

    for (int r = 0; r < int'(restarts); r++) begin
      delay_us = fixed_delay_us != 0 ? fixed_delay_us : $urandom_range(79, 20);
      if (r == 0) begin
        if (real'(env.cycle) / real'(CLK_PER_US) < ot_at_us) begin
          env.wait_cycles(longint'(ot_at_us * CLK_PER_US) - env.cycle);
        end
      end else begin
        set_hiccup(delay_us);
        env.apb.commit();
        env.wait_us(100.0);
      end
      $display("CASE restart %0d: OT at %.1f us, hiccup_delay_us %0d", r + 1,
               real'(env.cycle) / real'(CLK_PER_US), delay_us);

      // Overtemperature until HICCUP, then the stage cools with its bias kept
      env.stages.overtemp_value = 8'd140;
      env.stages.inject(0, STAGE_FAULT_OVERTEMP);
      while (env.oif.seq_ctrl.state != SEQ_HICCUP && env.cycle < env.watchdog_cycles) env.wait_cycles(1);
      env.stages.fault[0] = STAGE_FAULT_NONE;
      env.stages.ambient_c = 40.0;
      env.stages.temp_c[0] = 40.0;
      if (prebias_mv != 0) env.plant.vout_v = real'(prebias_mv) / 1000.0;
      while (env.oif.seq_ctrl.state == SEQ_HICCUP && env.cycle < env.watchdog_cycles) env.wait_cycles(1);
      restart_v = env.plant.vout_v;
      env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
      wait_pgood(2000.0, took_us);
      sb.info($sformatf("restart%0d_from_mv", r + 1), restart_v * 1000.0, "mV");
      check_start_peak($sformatf("restart%0d", r + 1), restart_v);
    end

    wait_watch.watching = 1'b0;
    env.wait_cycles(2);
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_OT] && faults[FLT_HICCUP], "ot_logged", $sformatf("FAULT_STATUS 0x%08h", faults));
    sb.check(!faults[FLT_NEG_CURRENT], "restart_no_neg_current", $sformatf("FAULT_STATUS 0x%08h", faults));
    wait_watch.report(sb, "restart", restarts + 1, real'(ocp.neg_limit) * 0.05);
    check_pins("ot_restart");
  endtask

endclass

function automatic tk_test tk_start_case_make(tk_env env);
  string which;
  tk_test_start_load_knee load_knee;
  tk_test_start_light light;
  tk_test_skip_step skip_step;
  tk_test_pin_glitch pin_glitch;
  tk_test_settle_zero settle_zero;
  tk_test_tracking_rise tracking;
  tk_test_dpwm_bounds bounds;
  tk_test_ot_restart ot_restart;
  if (!$value$plusargs("start_case=%s", which)) which = "";
  case (which)
    "load_knee": begin
      load_knee = new(env);
      return load_knee;
    end
    "light": begin
      light = new(env);
      return light;
    end
    "skip_step": begin
      skip_step = new(env);
      return skip_step;
    end
    "pin_glitch": begin
      pin_glitch = new(env);
      return pin_glitch;
    end
    "settle_zero": begin
      settle_zero = new(env);
      return settle_zero;
    end
    "tracking": begin
      tracking = new(env);
      return tracking;
    end
    "dpwm_bounds": begin
      bounds = new(env);
      return bounds;
    end
    "ot_restart": begin
      ot_restart = new(env);
      return ot_restart;
    end
    default: begin
      $display("TEST FAILED");
      $fatal(1, "unknown start case '%s'", which);
    end
  endcase
  return null;
endfunction
