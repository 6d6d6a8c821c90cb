// Two-controller tests: planned handovers at the timing limits

// Planned handovers at the timing limits: +limit=dead15_48a, period_long, period_short, clamp, step,
// min_off_standby or fault_in_stop
class tk_xs_test_handover_limits extends tk_xs_test_handover;

  localparam int unsigned DEAD_MAX = 15;
  localparam int unsigned PERIOD_LONG = 255;
  localparam int unsigned PERIOD_SHORT = 96;
  localparam real STEP_EXCURSION_MV = 35.0;
  localparam real STEP_SETTLE_US = 25.0;
  localparam real CLAMP_VIN_V = 1.9;

  // Release periods that meet the handover's timing rule at the shortest period with either
  // heartbeat timeout the specification has given (15 or 16 us)
  localparam int unsigned RELEASE_PERIODS_SHORT = 40;

  string limit;
  int unsigned period_counts = 192;
  int unsigned release_periods = XS_RELEASE_PERIODS;
  realtime offer_start;
  realtime release_at;
  realtime t_cmd;

  function new(tk_xs_env env);
    super.new(env);
    name = "handover_limits";
    judge_duty_step = 1'b0;
    if (!$value$plusargs("limit=%s", limit)) limit = "dead15_48a";
  endfunction

  task automatic write_dpwm(int c, int dead, int period_new, int min_off);
    reg_dpwm_t dpwm;
    dpwm = env.side[c].regs.get(REG_DPWM);
    if (dead >= 0) dpwm.dead_time = 4'(dead);
    if (period_new >= 0) dpwm.period = 8'(period_new);
    if (min_off >= 0) dpwm.min_off = 6'(min_off);
    env.side[c].apb.write_reg(REG_DPWM, dpwm);
    env.side[c].apb.commit();
  endtask

  task automatic write_release_periods(int c, int unsigned periods);
    reg_xs_t xs;
    xs = env.side[c].regs.get(REG_XS);
    xs.release_periods = 8'(periods);
    env.side[c].apb.write_reg(REG_XS, xs);
    env.side[c].apb.commit();
  endtask

  task automatic set_period(int unsigned counts);
    for (int c = 0; c < 2; c++) begin
      if (counts < 120) write_release_periods(c, RELEASE_PERIODS_SHORT);
      write_dpwm(c, -1, counts, -1);
    end
    period_counts = counts;
    if (counts < 120) release_periods = RELEASE_PERIODS_SHORT;
    period = counts * 12.5ns;
    env.model.period_counts = counts;
    env.model.release_periods = release_periods;
  endtask

  task automatic command_and_offer();
    t_cmd = $realtime;
    watch_rail(500.0);
    handover_command(0);
    while (env.lnk[0].type_start[XS_OFFER_FRAME] < t_cmd && $realtime - t_cmd < 200us) env.wait_cycles(1);
    offer_start = env.lnk[0].type_start[XS_OFFER_FRAME];
    sb.check(offer_start >= t_cmd, "offer_sent", "no OFFER within 200 us");
    release_at = offer_start + release_periods * period_counts * 12.5ns;
  endtask

  // Pulses missing on every channel that switches, from whole periods between consecutive rises
  function int unsigned missing_pulses(realtime from, realtime to, string label);
    int unsigned total;
    int unsigned switching;
    for (int k = 0; k < env.num_ch; k++) begin
      realtime previous;
      int unsigned seen;
      if (env.retired[k]) continue;
      previous = -1.0;
      seen = 0;
      for (int i = 0; i < env.pulses.rise[k].size(); i++) begin
        realtime t;
        t = env.pulses.rise[k][i];
        if (t < from || t > to) continue;
        if (previous >= 0.0) begin
          int gap;
          gap = $rtoi((t - previous) / period + 0.5) - 1;
          if (gap > 0) begin
            total += gap;
            $display("%s ch%0d %0d pulse(s) missing between %0t and %0t", label, k, gap, previous, t);
          end
        end
        previous = t;
        seen++;
      end
      if (seen > 0) switching++;
    end
    sb.check(switching > 0, {label, "_switching"}, "no channel switched in the window");
    return total;
  endfunction

  // The handover completes with no pulse lost and the rail inside +-1 %
  task automatic expect_complete(string label);
    bit ok;
    wait_drive(1, 300.0, ok);
    sb.check(ok, {label, "_done"}, "controller 1 did not take the drive within 300 us");
    if (ok) sb.info({label, "_drop_after_release_cycles"}, (env.model.oe_fall[0] - release_at) / 12.5ns, "cycles");
    if (ok) sb.info({label, "_drive_gap_cycles"}, (env.model.oe_rise[1] - env.model.oe_fall[0]) / 12.5ns, "cycles");
    env.wait_us(200.0);
    band_check(label, 0.01);
    if (!ok) return;
    lost_pulses(env.model.oe_fall[0], label);
    gap_move(env.model.oe_fall[0], label);
    check_owner(1, {label, "_after"});
    check_xs(0, {label, "_ctrl0"}, 1, 1 << XS_STANDBY);
    check_xs(1, {label, "_ctrl1"}, 2, 1 << XS_OWNER);
    sb.measure_max({label, "_unplanned_claims"}, real'(env.model.unplanned_claims[1]), 0.0, "count");
  endtask

  // The owner keeps the drive through a cancel, with no gap in drive_oe and no pulse lost
  task automatic expect_cancel(string label);
    env.wait_us(250.0);
    sb.check(env.model.oe_fall[0] < t_cmd, {label, "_owner_kept_drive"}, "controller 0 released the drive");
    sb.measure_max({label, "_standby_claims"}, real'(env.model.claims[1]), 0.0, "count");
    sb.measure_max({label, "_lost_pulses"}, real'(missing_pulses(release_at - 20us, release_at + 40us, label)), 0.0,
                   "pulses");
    check_owner(0, {label, "_after"});
    check_xs(0, {label, "_ctrl0"}, 5, 1 << XS_OWNER);
    check_xs(1, {label, "_ctrl1"}, -1, 1 << XS_STANDBY);
  endtask

  task automatic wait_release(real lead_us);
    while ($realtime < release_at - lead_us * 1us) env.wait_cycles(1);
  endtask

  // On-time at the release instant, from the pulse log
  function void report_release_on_time(string label);
    for (int k = 0; k < env.num_ch; k++) begin
      for (int i = 0; i < env.pulses.rise[k].size(); i++) begin
        realtime since;
        since = env.pulses.rise[k][i] - release_at;
        if (env.pulses.driver[k][i] == 0 && since >= -2 * 12.5ns && since <= (DEAD_MAX + 6) * 12.5ns) begin
          sb.info({label, "_release_on_time_counts"}, real'(env.pulses.duty[k][i]) / real'(1 << DUTY_FRAC_W), "counts");
          return;
        end
      end
    end
  endfunction

  task automatic dead15_48a();
    standard_start(48.0);
    for (int c = 0; c < 2; c++) write_dpwm(c, DEAD_MAX, -1, -1);
    env.wait_us(150.0);
    measure_regulation("before", 50.0);
    band_start(0.01);
    command_and_offer();
    expect_complete("dead15_48a");
    report_release_on_time("dead15_48a");
  endtask

  task automatic period_limit(int unsigned counts, string label);
    standard_start(24.0);
    set_period(counts);
    env.wait_us(300.0);
    measure_regulation("before", 50.0);
    band_start(0.01);
    command_and_offer();
    expect_complete(label);
  endtask

  // A low input voltage puts the duty word just under the duty clamp (duty_max, 96 counts at reset)
  task automatic clamp();
    standard_start(12.0);
    while (env.plant.vin_v > CLAMP_VIN_V + 0.05) begin
      env.plant.vin_v -= 0.05;
      env.wait_us(5.0);
    end
    env.plant.vin_v = CLAMP_VIN_V;
    env.wait_us(300.0);
    measure_regulation("before", 50.0);
    band_start(0.01);
    command_and_offer();
    expect_complete("clamp");
    report_release_on_time("clamp");
  endtask

  // 12 A to 36 A 2 us before the release instant: the load-step figures and no pulse lost
  task automatic step();
    bit ok;
    real low_mv;
    realtime step_at;
    realtime settled_at;
    standard_start(12.0);
    measure_regulation("before", 50.0);
    command_and_offer();
    wait_release(2.0);
    step_at = $realtime;
    env.plant.set_load(36.0, 24.0);
    env.vmon.start(env.cycle, target_v - band_mv(0.01) / 1000.0, target_v + band_mv(0.01) / 1000.0, env.plant.vout_v);
    wait_drive(1, 300.0, ok);
    sb.check(ok, "step_done", "controller 1 did not take the drive within 300 us");
    while ($realtime - step_at < 100us) env.wait_cycles(1);
    low_mv = env.vmon.window_min_v * 1000.0;
    sb.measure_min("step_undershoot_low_mv", low_mv, target_v * 1000.0 - STEP_EXCURSION_MV, "mV");
    settled_at = real'(env.vmon.settle_cycles()) / real'(CLK_PER_US);
    sb.measure_max("step_settle_to_1pct_us", settled_at, STEP_SETTLE_US, "us");
    if (ok) begin
      sb.info("step_drop_after_release_cycles", (env.model.oe_fall[0] - release_at) / 12.5ns, "cycles");
      lost_pulses(env.model.oe_fall[0], "step");
    end
    check_owner(1, "step_after");
    check_xs(1, "step_ctrl1", 2, 1 << XS_OWNER);
    measure_regulation("after", 50.0);
  endtask

  // min_off committed on the armed standby alone: the handover is cancelled
  task automatic min_off_standby();
    realtime start;
    standard_start(24.0);
    band_start(0.01);
    command_and_offer();
    start = $realtime;
    while ((env.tx[1].last_accept == null || env.tx[1].last_accept.end_time < t_cmd) && $realtime - start < 60us)
      env.wait_cycles(1);
    sb.check(env.tx[1].last_accept != null && env.tx[1].last_accept.end_time >= t_cmd, "accept_sent",
             "controller 1 sent no ACCEPT");
    sb.info("commit_before_release_us", (release_at - $realtime) / 1us, "us");
    write_dpwm(1, -1, -1, 10);
    expect_cancel("min_off_standby");
    band_check("min_off_standby", 0.01);
  endtask

  // A phase fails in a stop made long by a load step: cancelled, no pulse lost, the phase retired
  task automatic fault_in_stop();
    logic [31:0] roles;
    int channel;
    channel = 2;
    standard_start(12.0);
    for (int c = 0; c < 2; c++) write_dpwm(c, DEAD_MAX, -1, -1);
    env.wait_us(150.0);
    command_and_offer();
    wait_release(1.5);
    env.plant.set_load(48.0, 36.0);
    wait_release(-36.0 * 0.0125);
    sb.check(env.bif.pad_oe[0] === 1'b1, "owner_in_stop", "controller 0 dropped before cycle 36");
    env.stages.inject(channel, STAGE_FAULT_READY_LOST);
    while (env.bif.pin_bias_en[channel] === 1'b1 && $realtime - release_at < 2us) env.wait_cycles(1);
    env.retired[channel] = 1'b1;
    sb.info("fault_retired_after_release_cycles", ($realtime - release_at) / 12.5ns, "cycles");
    expect_cancel("fault_in_stop");
    env.side[0].apb.read(ADDR_ROLES, roles);
    sb.check(roles[4*channel+:3] == 3'(ROLE_RETIRED), "fault_in_stop_retired", $sformatf(
             "channel %0d reads role %0d", channel, roles[4*channel+:3]));
  endtask

  virtual task run();
    case (limit)
      "period_long": period_limit(PERIOD_LONG, "period_long");
      "period_short": period_limit(PERIOD_SHORT, "period_short");
      "clamp": clamp();
      "step": step();
      "min_off_standby": min_off_standby();
      "fault_in_stop": fault_in_stop();
      default: dead15_48a();
    endcase
  endtask

endclass

function automatic tk_xs_test tk_xs_make_twin_test(string name, tk_xs_env env);
  if (name == "retire_twin") begin
    tk_xs_test_retire_twin t = new(env);
    return t;
  end
  if (name == "lone_reset") begin
    tk_xs_test_lone_reset t = new(env);
    return t;
  end
  if (name == "handover_limits") begin
    tk_xs_test_handover_limits t = new(env);
    return t;
  end
  return null;
endfunction
