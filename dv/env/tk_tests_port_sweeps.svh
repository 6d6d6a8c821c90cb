// Sweeps at the top's ports: pre-biased starts, tracking after falls, phase faults and the load step

// Pre-biased start near the target with the reset configuration and RAMP.ramp_div 10.
// The peak is taken on the plant's output from the commit of sw_en until power-good. With the
// output at the commit below the margined target the limit is that target plus 1 %, and at or
// above it the limit is the output at the commit plus 2 mV.
class tk_sweep_prebias extends tk_start_case;

  function new(tk_env env);
    super.new(env, "sweep_prebias");
  endfunction

  virtual task run();
    real took_us;
    real enabled_at_v;
    int unsigned prebias_mv;
    reg_ramp_t ramp;
    reg_ctrl_t ctrl;
    if (!$value$plusargs("prebias_mv=%d", prebias_mv)) prebias_mv = 790;
    env.plant.vout_v = real'(prebias_mv) / 1000.0;
    env.plant.set_load(0.1 * real'(env.num_ch), 1000.0);
    env.wait_us(2.0);

    // Shadow writes first, so the commit is the enable
    ramp = env.regs.get(REG_RAMP);
    ramp.ramp_div = 16'd10;
    env.apb.write_reg(REG_RAMP, ramp);
    ctrl = env.regs.get(REG_CTRL);
    ctrl.sw_en = 1'b1;
    write_ctrl(ctrl);
    target_v = margined_target_v();
    enabled_at_v = env.plant.vout_v;
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    env.apb.commit();
    env.regs.rail_running = 1'b1;

    wait_pgood(2000.0, took_us);
    sb.info("enabled_at_mv", enabled_at_v * 1000.0, "mV");
    sb.info("start_to_pgood_us", took_us, "us");
    sb.info("start_lowest_vout_mv", env.vmon.window_min_v * 1000.0, "mV");
    check_start_peak("start", enabled_at_v);
    check_no_faults("start");
    check_pins("sweep_prebias");
  endtask

endclass

// Tracking input held at 400 mV through the start, six falls in RAMP and a rise to 700 mV.
// Vout is judged over 20 to 70 us after trk_code last moved, mean, minimum and maximum within
// 1 % of 700 mV.
class tk_sweep_track_falls extends tk_test_tracking_rise;

  function new(tk_env env);
    super.new(env);
    name = "sweep_track_falls";
  endfunction

  virtual task run();
    bit held;
    int unsigned code;
    int unsigned drop;
    int unsigned delay;
    real load_a;
    seq_state_e state;
    reg_ctrl_t ctrl;
    if (!$value$plusargs("track_load_a=%f", load_a)) load_a = 3.0;
    env.rif.trk_code = 10'd400;
    env.rif.trk_valid = 1'b1;
    ctrl = env.regs.get(REG_CTRL);
    ctrl.track_en = 1'b1;
    write_ctrl(ctrl);
    env.plant.set_load(load_a, 1000.0);
    env.wait_us(2.0);
    enable_rail(10);
    wait_output_holds(0.4, 70.0, 2000.0, held);
    sb.check(held, "held_400mv", $sformatf("Vout %.1f mV, never 70 us within 1 %% of 400 mV",
             env.plant.vout_v * 1000.0));

    // Falls of 2 to 21 mV, 5 us apart
    code = 400;
    for (int i = 0; i < 6; i++) begin
      if (i > 0) env.wait_us(5.0);
      read_state(state);
      sb.check(state == SEQ_RAMP, "fall_in_ramp", $sformatf("fall %0d in state %s", i, state.name()));
      drop = $urandom_range(21, 2);
      code -= drop;
      $display("DRAW fall %0d by %0d mV to %0d mV", i, drop, code);
      env.rif.trk_code = 10'(code);
      delay = 0;
      while (ref_mv() != code && delay < 8) begin
        env.wait_cycles(1);
        delay++;
      end
      sb.measure_band($sformatf("fall%0d_to_reference_cycles", i), real'(delay), 2.0, 2.0, "cycles");
    end

    // Rise at half the ramp rate
    env.wait_us(5.0);
    sb.info("falls_lowest_phase_a", env.plant.lowest_phase_a, "A");
    check_no_faults("falls");
    clear_fault_status();
    while (code < 700) begin
      env.wait_cycles(20);
      code++;
      env.rif.trk_code = 10'(code);
    end
    target_v = 0.7;
    sb.info("vout_at_rise_end_mv", env.plant.vout_v * 1000.0, "mV");
    env.vmon.start(env.cycle, 0.0, 10.0, env.plant.vout_v);
    env.wait_us(20.0);
    sb.info("first_20us_max_mv", env.vmon.window_max_v * 1000.0, "mV");
    sb.info("first_20us_min_mv", env.vmon.window_min_v * 1000.0, "mV");
    measure_regulation("tracked_700mv", 0.0, 50.0, 0.01);
    sb.measure_band("tracked_reference_mv", real'(ref_mv()), 700.0, 700.0, "mV");
    check_no_faults("tracking");
    check_pins("sweep_track_falls");
  endtask

endclass

// One fault on an ACTIVE channel drawn from +seed, after 350 us of regulation, with the phase
// resistances drawn by +phase_mohm_seed. Vout is held to 3 % from the fault (from the start of
// the load change in the step cases) until 500 us after the fault, the spare must read ACTIVE
// within 500 us, and the shares are taken over the 20 whole periods that end 500 us after it.
class tk_sweep_fault extends tk_test_fault_case;

  longint unsigned released;

  function new(tk_env env);
    super.new(env);
    name = "sweep_fault";
    extra_us = 80.0;
  endfunction

  task watch_release(int unsigned channel, longint unsigned fault_cycle);
    while (env.cycle - fault_cycle < 500 * CLK_PER_US) begin
      env.wait_cycles(1);
      if (env.rif.pad_bias_en[channel] !== 1'b1 && env.rif.pad_pwm_en[channel] !== 1'b1) begin
        env.retired[channel] = 1'b1;
        released = env.cycle;
        break;
      end
    end
  endtask

  virtual task run();
    string form;
    string load;
    int unsigned channel;
    int unsigned spare;
    real load_a;
    longint unsigned fault_cycle;
    longint unsigned spare_active;
    longint unsigned window;
    bit use_ch[MAX_CH];
    role_e role;
    logic [31:0] faults;
    reg_dpwm_t dpwm;
    dpwm = env.regs.active[REG_DPWM];
    period = dpwm.period;
    if (!$value$plusargs("sweep_fault=%s", form)) form = "open";
    if (!$value$plusargs("sweep_load=%s", load)) load = "full";
    channel = $urandom_range(active_count - 1, 0);
    spare = active_count;
    if (form == "short_lead") begin
      short_lead = $urandom_range(27, 12);
      place = "period_start";
    end
    if (load == "allon") place = "allon";
    $display("DRAW fault %s on channel %0d, load %s", form, channel, load);
    load_a = load == "full" ? 8.0 * active_count : 2.0 * active_count;
    regulate_at(load_a);

    // Load change and the fault instant
    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    if (load == "step" || load == "allon") begin
      env.plant.set_load(6.0 * active_count, 4.0 * active_count);
      wait_fault_instant(channel, 0.5);
    end else begin
      wait_fault_instant(channel, 0.0);
    end
    case (form)
      "open": env.stages.inject(channel, STAGE_FAULT_OPEN);
      "short", "short_lead": env.stages.inject(channel, STAGE_FAULT_SHORT);
      "short_low": env.plant.shorted_low_side[channel] = 1'b1;
      "frozen": env.stages.inject(channel, STAGE_FAULT_STUCK_SENSOR);
      default: sb.check(1'b0, "sweep_form", $sformatf("unknown fault form %s", form));
    endcase
    fault_cycle = env.cycle;

    // Release of the faulted channel, and the spare's role every microsecond
    released = 0;
    fork
      watch_release(channel, fault_cycle);
    join_none
    spare_active = 0;
    while (spare_active == 0 && env.cycle - fault_cycle < 500 * CLK_PER_US) begin
      env.wait_us(1.0);
      probe.read_role(spare, role);
      if (role == ROLE_ACTIVE) spare_active = env.cycle;
    end
    sb.check(spare_active != 0, "spare_active", $sformatf("spare %0d not ACTIVE 500 us after the fault", spare));
    if (spare_active != 0) begin
      sb.measure_max("fault_to_spare_active_us", real'(spare_active - fault_cycle) / real'(CLK_PER_US),
                     500.0, "us");
    end

    window = SHARE_PERIODS * period;
    while (env.cycle - fault_cycle < 500 * CLK_PER_US - window) env.wait_cycles(1);
    env.share.start();
    env.pulses.clear_counts();
    env.wait_cycles(window);
    sb.check(released != 0, "channel_released", $sformatf("channel %0d still biased or driven", channel));
    if (released != 0) sb.info("fault_to_release_cycles", real'(released - fault_cycle), "cycles");
    sb.measure_band("fault_vout_min_mv", env.vmon.window_min_v * 1000.0,
                    (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_band("fault_vout_max_mv", env.vmon.window_max_v * 1000.0,
                    (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    for (int k = 0; k < MAX_CH; k++) begin
      use_ch[k] = (k < env.num_ch) && !env.retired[k] && (env.pulses.pulses[k] > 0);
      if (use_ch[k]) sb.info($sformatf("share_ch%0d_a", k), env.share.mean_a(k), "A");
    end
    sb.measure_max("share_spread_pct", env.share.spread(use_ch) * 100.0, 10.0, "%");
    probe.read_role(channel, role);
    sb.check(role == ROLE_RETIRED, "channel_retired", $sformatf("channel %0d reads %s", channel, role.name()));
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(!faults[FLT_SPARE_EXHAUSTED], "no_spare_exhausted", $sformatf("FAULT_STATUS 0x%08h", faults));
    check_pins("sweep_fault");
  endtask

endclass

// The requirement's 12 A to 36 A step in 1 us after 210 us at 12 A, placed +step_delay cycles
// after a turn-on of channel 0. Undershoot is taken from the higher of the target and the mean
// of the 20 us before the step, and the output must stay within 1 % from 25 us after the start
// of the load change, judged over 100 us.
class tk_sweep_step extends tk_start_case;

  function new(tk_env env);
    super.new(env, "sweep_step");
  endfunction

  virtual task run();
    real took_us;
    real before_v;
    real undershoot_mv;
    int unsigned delay;
    int unsigned rises;
    if (!$value$plusargs("step_delay=%d", delay)) delay = 0;
    env.wait_us(2.0);
    enable_rail(10);
    wait_pgood(2000.0, took_us);
    env.plant.set_load(12.0, 10.0);
    measure_regulation("before_step", 190.0, 20.0, 0.01);
    before_v = env.vmon.mean_v();

    rises = env.pulses.pulses[0];
    while (env.pulses.pulses[0] == rises) env.wait_cycles(1);
    env.wait_cycles(delay);
    env.vmon.start(env.cycle, target_v - band_v(0.01), target_v + band_v(0.01), env.plant.vout_v);
    env.plant.set_load(36.0, 24.0);
    env.wait_us(100.0);
    undershoot_mv = ((before_v > target_v) ? before_v : target_v) - env.vmon.window_min_v;
    sb.measure_max("step_undershoot_mv", undershoot_mv * 1000.0, 35.0, "mV");
    sb.measure_max("step_settle_1pct_us", real'(env.vmon.settle_cycles()) / real'(CLK_PER_US), 25.0, "us");
    sb.info("step_min_vout_mv", env.vmon.window_min_v * 1000.0, "mV");
    sb.info("step_max_vout_mv", env.vmon.window_max_v * 1000.0, "mV");
    check_no_faults("step");
    check_pins("sweep_step");
  endtask

endclass

function automatic tk_test tk_port_sweep_make(tk_env env);
  string which;
  tk_sweep_prebias prebias;
  tk_sweep_track_falls track;
  tk_sweep_fault fault;
  tk_sweep_step step;
  if (!$value$plusargs("sweep=%s", which)) which = "";
  case (which)
    "prebias": begin
      prebias = new(env);
      return prebias;
    end
    "track_falls": begin
      track = new(env);
      return track;
    end
    "fault": begin
      fault = new(env);
      return fault;
    end
    "step": begin
      step = new(env);
      return step;
    end
    default: begin
      $display("TEST FAILED");
      $fatal(1, "unknown sweep '%s'", which);
    end
  endcase
  return null;
endfunction
