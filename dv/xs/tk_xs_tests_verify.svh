// Two-controller tests of the planned-drop limit and of twins with different retire masks

class tk_xs_test_verify extends tk_xs_test;

  localparam int unsigned DEAD_MAX = 15;
  localparam int unsigned FLT_OWNER_CODE = 17;
  localparam int PIN_WINDOW = 272;

  bit pin_high[PIN_WINDOW];

  function new(tk_xs_env env);
    super.new(env, "verify");
  endfunction

  // On-time in counts of the old owner's pulse that starts at the release instant
  function real release_on_time(int owner, realtime release_at);
    for (int k = 0; k < env.num_ch; k++) begin
      for (int i = 0; i < env.pulses.rise[k].size(); i++) begin
        realtime since;
        since = env.pulses.rise[k][i] - release_at;
        if (env.pulses.driver[k][i] == owner && since >= -2 * 12.5ns && since <= (DEAD_MAX + 6) * 12.5ns)
          return real'(env.pulses.duty[k][i]) / real'(1 << DUTY_FRAC_W);
      end
    end
    return -1.0;
  endfunction

  // OWNER entries in a controller's log, and the value of the last one
  task automatic owner_events(int c, output int unsigned found, output logic [15:0] value);
    logic [31:0] status;
    logic [31:0] word1;
    int unsigned depth;
    int unsigned count;
    int unsigned oldest;
    found = 0;
    value = '0;
    depth = env.side[c].regs.log_depth();
    env.side[c].apb.read(ADDR_LOG_STATUS, status);
    count = status[15:8];
    oldest = (int'(status[7:0]) + depth - count) % depth;
    for (int unsigned age = 0; age < count; age++) begin
      int unsigned slot;
      slot = (oldest + age) % depth;
      env.side[c].apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * slot + 4), word1);
      if (word1[24:20] == 5'(FLT_OWNER_CODE)) begin
        found++;
        value = word1[15:0];
      end
    end
  endtask

  task write_dead_time(int unsigned dead);
    reg_dpwm_t dpwm;
    for (int c = 0; c < 2; c++) begin
      dpwm = env.side[c].regs.get(REG_DPWM);
      dpwm.dead_time = 4'(dead);
      env.side[c].apb.write_reg(REG_DPWM, dpwm);
      env.side[c].apb.commit();
    end
  endtask

  // One handover attempt from controller o, with a load change lead_ns before the release instant
  // when to_a is not negative. Returns whether the owner dropped.
  task automatic attempt(string label, int o, real to_a, int unsigned lead_ns, output bit dropped);
    realtime t_cmd;
    realtime offer_start;
    realtime release_at;
    real on_time;
    real drop_cycles;
    int low_cycles;
    int drop_index;
    int unsigned events_before;
    int unsigned events_after;
    logic [15:0] value;
    owner_events(o, events_before, value);
    t_cmd = $realtime;
    handover_command(o);
    while (env.lnk[o].type_start[XS_OFFER_FRAME] < t_cmd && $realtime - t_cmd < 200us) env.wait_cycles(1);
    offer_start = env.lnk[o].type_start[XS_OFFER_FRAME];
    sb.check(offer_start >= t_cmd, {label, "_offer_sent"}, "no OFFER within 200 us");
    release_at = offer_start + XS_RELEASE_PERIODS * XS_PERIOD;
    if (to_a >= 0.0) begin
      while ($realtime < release_at - lead_ns * 1ns) env.wait_cycles(1);
      env.plant.set_load(to_a, 1000.0);
    end

    // High-side state of the pins in every cycle around the release instant
    while ($realtime < release_at - 4 * 12.5ns) env.wait_cycles(1);
    for (int i = 0; i < PIN_WINDOW; i++) pin_high[i] = 1'b0;
    while ($realtime < release_at + (PIN_WINDOW - 4) * 12.5ns) begin
      int index;
      env.wait_cycles(1);
      index = int'(($realtime - release_at) / 12.5ns);
      if (index >= 0 && index < PIN_WINDOW)
        for (int k = 0; k < env.num_ch; k++)
          if (env.bif.pin_pwm_en[k] === 1'b1 && env.bif.pin_pwm[k] === 1'b1) pin_high[index] = 1'b1;
    end
    while ($realtime < release_at + 20us) env.wait_cycles(1);

    on_time = release_on_time(o, release_at);
    sb.info({label, "_release_on_time_counts"}, on_time, "counts");
    if (on_time >= 0.0) sb.info({label, "_reach_cycles"}, real'(DEAD_MAX) + on_time + 1.0, "cycles");
    low_cycles = 0;
    for (int i = XS_DROP_FIRST + 1; i <= int'(env.model.drop_limit[o]) - 2 && i < PIN_WINDOW; i++)
      if (!pin_high[i]) low_cycles++;
    dropped = env.model.oe_fall[o] > t_cmd;
    sb.info({label, "_dropped"}, real'(dropped), "");
    env.wait_us(200.0);
    owner_events(o, events_after, value);

    // The OFFER start lies within 2 cycles of the owner's count 0, so cycles are judged with that margin
    if (dropped) begin
      drop_cycles = (env.model.oe_fall[o] - release_at) / 12.5ns;
      sb.measure_band({label, "_drop_cycle"}, drop_cycles, real'(XS_DROP_FIRST) - 2.0,
                      real'(env.model.drop_limit[o] + 1) + 2.0, "cycles");
      sb.measure_max({label, "_drop_gap_cycles"}, (env.model.oe_rise[1-o] - env.model.oe_fall[o]) / 12.5ns,
                     real'(XS_DROP_GAP_MAX), "cycles");
      drop_index = int'(drop_cycles);
      sb.check(drop_index < 0 || drop_index >= PIN_WINDOW || !pin_high[drop_index], {label, "_drop_between_pulses"},
               $sformatf("a pin was high in cycle %0d, the cycle of the drop", drop_index));
      check_owner(1 - o, {label, "_after"});
      check_xs(o, {label, "_old_owner"}, 1, 1 << XS_STANDBY);
      check_xs(1 - o, {label, "_new_owner"}, 2, 1 << XS_OWNER);
      sb.check(events_after == events_before + 1 && value == 16'd3, {label, "_released_event"},
               $sformatf("%0d new OWNER entries, last value %0d", events_after - events_before, value));
    end else begin
      sb.measure_max({label, "_cancel_low_pin_cycles"}, real'(low_cycles), 0.0, "cycles");
      check_owner(o, {label, "_after"});
      check_xs(o, {label, "_old_owner"}, 5, 1 << XS_OWNER);
      check_xs(1 - o, {label, "_new_owner"}, -1, 1 << XS_STANDBY);
      sb.check(events_after == events_before + 1 && value == 16'd4, {label, "_cancel_event"},
               $sformatf("%0d new OWNER entries, last value %0d", events_after - events_before, value));
    end
  endtask

  // The largest dead time at full load
  task drop_48a();
    bit dropped;
    standard_start(48.0);
    write_dead_time(DEAD_MAX);
    env.wait_us(150.0);
    measure_regulation("before", 50.0);

    // The drop limit of dead time 15 covers the longest on-time, so the handover completes
    attempt("full_load", 0, -1.0, 0, dropped);
    sb.check(dropped, "full_load_completed", "the handover at 48 A and dead time 15 was cancelled");
    measure_regulation("after", 50.0);
  endtask

  // A load step up or down just before the release instant
  task drop_step(real from_a, real to_a, int unsigned lead_ns);
    bit dropped;
    standard_start(from_a);
    write_dead_time(DEAD_MAX);
    env.wait_us(150.0);
    measure_regulation("before", 50.0);
    attempt("step", 0, to_a, lead_ns, dropped);
    if (to_a < from_a)
      sb.check(dropped, "release_handover", "the handover after a load release did not complete");
    measure_regulation("after", 50.0);
  endtask

  // A handover at full load and the largest dead time, then one back at half load
  task drop_repeat();
    bit dropped;
    standard_start(48.0);
    write_dead_time(DEAD_MAX);
    env.wait_us(150.0);
    attempt("first", 0, -1.0, 0, dropped);
    sb.check(dropped, "first_completed", "the handover at 48 A and dead time 15 was cancelled");
    env.plant.set_load(24.0, 10.0);
    env.wait_us(200.0);
    measure_regulation("between", 50.0);
    attempt("second", 1, -1.0, 0, dropped);
    sb.check(dropped, "second_completed", "the handover back did not complete");
    measure_regulation("after", 50.0);
  endtask

  // The armed standby loses its power just after the release instant, so nobody claims after the
  // drop and the old owner takes the drive back with a reclaim pulse from cycle W = L + 77
  task reclaim_dead_standby();
    realtime t_cmd;
    realtime offer_start;
    realtime release_at;
    real reclaim_cycles;
    bit dropped;
    bit claim_last;
    int claim_fall_cycle;
    int claim_rise_cycle;
    standard_start(12.0);
    env.wait_us(50.0);
    t_cmd = $realtime;
    handover_command(0);
    while (env.lnk[0].type_start[XS_OFFER_FRAME] < t_cmd && $realtime - t_cmd < 200us) env.wait_cycles(1);
    offer_start = env.lnk[0].type_start[XS_OFFER_FRAME];
    sb.check(offer_start >= t_cmd, "offer_sent", "no OFFER within 200 us");
    release_at = offer_start + XS_RELEASE_PERIODS * XS_PERIOD;
    while ($realtime < release_at + 4 * 12.5ns) env.wait_cycles(1);
    env.power_off(1);

    // Claim edges of the old owner at its pad, the drop and the first rise after it
    claim_last = env.bif.pad_claim[0] === 1'b1;
    claim_fall_cycle = -1;
    claim_rise_cycle = -1;
    for (int i = 0; i < 20 * CLK_PER_US; i++) begin
      bit claim_now;
      env.wait_cycles(1);
      claim_now = env.bif.pad_claim[0] === 1'b1;
      if (!claim_now && claim_last && claim_fall_cycle < 0) claim_fall_cycle = i;
      if (claim_now && !claim_last && claim_fall_cycle >= 0 && claim_rise_cycle < 0) claim_rise_cycle = i;
      claim_last = claim_now;
    end
    dropped = env.model.oe_fall[0] > t_cmd;
    sb.info("dropped", real'(dropped), "");
    if (dropped) begin
      sb.info("drop_after_release_cycles", (env.model.oe_fall[0] - release_at) / 12.5ns, "cycles");
      reclaim_cycles = real'(claim_rise_cycle - claim_fall_cycle);
      sb.check(claim_rise_cycle >= 0, "reclaim_seen", "no claim after the drop");
      sb.measure_band("reclaim_pulse_after_drop_cycles", reclaim_cycles, real'(env.model.reclaim_start(0)) - 1.0,
                      real'(env.model.reclaim_start(0)) + 2.0, "cycles");
      sb.info("undriven_us", (env.model.oe_rise[0] - env.model.oe_fall[0]) / 1us, "us");
    end else begin
      sb.info("cancelled_after_standby_loss", 1.0, "");
    end
    check_owner(0, "reclaim");
    band_start(0.03);
    env.wait_us(100.0);
    band_check("reclaim", 0.03);
  endtask

  // The standby masks an ACTIVE channel of the owner, and the owner dies: the new owner never
  // biases the masked channel
  task mask_takeover();
    bit ok;
    int unsigned masked;
    int unsigned biased_after;
    logic [31:0] roles;
    masked = 1;
    standard_start(12.0);
    env.side[1].apb.write_reg(REG_RETIRE, 32'(1) << masked);
    env.side[1].apb.commit();
    env.wait_us(100.0);
    sb.check(env.bif.pin_bias_en[masked] === 1'b1, "owner_still_biases", "the owner dropped the channel");
    env.power_off(0);
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    biased_after = 0;
    repeat (400 * CLK_PER_US) begin
      env.wait_cycles(1);
      if (env.bif.pad_oe[1] === 1'b1 && env.bif.pin_bias_en[masked] === 1'b1) biased_after++;
    end
    sb.measure_max("masked_biased_after_takeover_cycles", real'(biased_after), 0.0, "cycles");
    env.side[1].apb.read(ADDR_ROLES, roles);
    sb.check(roles[4*masked+:3] == 3'd6, "masked_role_new_owner", $sformatf("ROLES 0x%08h", roles));
    measure_regulation("after_takeover", 50.0);
    check_owner(1, "after");
  endtask

  // Twins with different retire masks: the configuration CRCs differ and the handover is refused
  task mask_differs();
    realtime t_cmd;
    xs_status_t s;
    logic [31:0] word;
    int unsigned events_before;
    int unsigned events_after;
    logic [15:0] value;
    standard_start(12.0);
    env.side[1].apb.write_reg(REG_RETIRE, 32'(1) << (env.num_ch - 1));
    env.side[1].apb.commit();
    env.wait_us(150.0);
    env.side[1].read_xs(s, word);
    sb.check(s.cfg_mismatch, "mask_cfg_mismatch_standby", $sformatf("XS_STATUS 0x%08h", word));
    env.side[0].read_xs(s, word);
    sb.check(s.cfg_mismatch, "mask_cfg_mismatch_owner", $sformatf("XS_STATUS 0x%08h", word));
    owner_events(0, events_before, value);
    band_start(0.01);
    t_cmd = $realtime;
    handover_command(0);
    env.wait_us(200.0);
    band_check("mask_refused", 0.01);
    sb.check(env.model.oe_fall[0] < t_cmd, "mask_owner_kept_drive", "controller 0 released the drive");
    sb.check(env.tx[0].last_offer == null || env.tx[0].last_offer.end_time < t_cmd, "mask_no_offer",
             "the owner sent an OFFER");
    check_owner(0, "mask_after");
    check_xs(0, "mask_ctrl0", 3, 1 << XS_OWNER);
    check_xs(1, "mask_ctrl1", -1, 1 << XS_STANDBY);
    owner_events(0, events_after, value);
    sb.check(events_after == events_before + 1 && value == 16'd5, "mask_refused_event",
             $sformatf("%0d new OWNER entries, last value %0d", events_after - events_before, value));
  endtask

  virtual task run();
    string mode;
    if (!$value$plusargs("verify=%s", mode)) mode = "drop_48a";
    case (mode)
      "drop_step_up": drop_step(12.0, 36.0, 500);
      "drop_step_down": drop_step(48.0, 12.0, 1500);
      "drop_repeat": drop_repeat();
      "mask_differs": mask_differs();
      "mask_takeover": mask_takeover();
      "reclaim_dead_standby": reclaim_dead_standby();
      default: drop_48a();
    endcase
  endtask

endclass

function automatic tk_xs_test tk_xs_make_verify_test(string name, tk_xs_env env);
  if (name == "verify") begin
    tk_xs_test_verify t = new(env);
    return t;
  end
  return null;
endfunction
