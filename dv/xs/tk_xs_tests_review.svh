// Two-controller tests of the cross-strap review cases

localparam int unsigned CMD_CLEAR_LATCH = 32'h1;

// Cases of the cross-strap review: +xreview=standby_reset, period_change,
// fault_at_release or latched
class tk_xs_test_xreview extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "xreview");
  endfunction

  task automatic wait_armed(realtime since, real timeout_us, output bit ok);
    while (env.tx[1].role_time[XS_ARMED] < since && $realtime - since < timeout_us * 1us) env.wait_cycles(4);
    ok = env.tx[1].role_time[XS_ARMED] >= since;
    sb.check(ok, "standby_armed", $sformatf("controller 1 sent no ARMED frame within %.0f us", timeout_us));
  endtask

  task automatic read_seq_state(int c, output int unsigned state);
    logic [31:0] status;
    env.side[c].apb.read(ADDR_STATUS, status);
    state = status[7:5];
  endtask

  // The owner keeps the drive and cancels, and the standby stays standby
  task automatic check_cancelled(realtime t_cmd, string label);
    sb.check(env.model.oe_fall[0] < t_cmd, {label, "_owner_kept_drive"}, "controller 0 released the drive");
    sb.measure_max({label, "_standby_claims"}, real'(env.model.claims[1]), 0.0, "count");
    check_owner(0, label);
    check_xs(0, {label, "_ctrl0"}, 5, 1 << XS_OWNER);
  endtask

  // X2: the armed standby is reset after its ACCEPT, so no STATUS frame with role ARMED comes
  task automatic standby_reset();
    bit ok;
    realtime t_cmd;
    standard_start(12.0);
    band_start(0.01);
    t_cmd = $realtime;
    handover_command(0);
    wait_armed(t_cmd, 150.0, ok);
    sb.check(env.tx[1].last_accept != null && env.tx[1].last_accept.end_time > t_cmd, "accept_sent",
             "the standby sent no ACCEPT");
    env.wait_us(5.0);
    env.reset(1, 6);
    env.wait_us(250.0);
    band_check("standby_reset", 0.01);
    check_cancelled(t_cmd, "after");
  endtask

  // X3: both hosts raise the period from 192 to 255 counts while the standby is armed
  task automatic period_change();
    bit ok;
    realtime t_cmd;
    reg_dpwm_t dpwm;
    int last;
    standard_start(12.0);
    band_start(0.03);
    t_cmd = $realtime;
    handover_command(0);
    wait_armed(t_cmd, 150.0, ok);
    env.wait_us(3.0);
    for (int c = 0; c < 2; c++) begin
      dpwm = env.side[c].regs.get(REG_DPWM);
      dpwm.period = count_t'(255);
      env.side[c].apb.write_reg(REG_DPWM, dpwm);
      env.side[c].apb.commit();
    end
    env.wait_us(250.0);
    band_check("period_change", 0.03, 1'b0);
    last = env.pulses.rise[0].size() - 1;
    sb.check(last > 0 && env.pulses.driver[0][last] == 0 && env.pulses.driver[0][last-1] == 0, "owner_switching",
             "channel 0 has no two recent turn-ons by controller 0");
    if (last > 0)
      sb.measure_band("new_period_counts", (env.pulses.rise[0][last] - env.pulses.rise[0][last-1]) / 12.5ns, 254.0,
                      256.0, "cycles");
    sb.check(env.tx[1].role_time[XS_STANDBY] > env.tx[1].role_time[XS_ARMED], "standby_disarmed",
             "controller 1 sent no STANDBY frame after ARMED");
    check_cancelled(t_cmd, "after");
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
  endtask

  // X13: the owner latches off after its retries and dies, and the new owner stays latched
  task automatic latched();
    bit ok;
    real took_us;
    int unsigned state;
    int ch;
    realtime t_death;
    realtime first_pulse;
    realtime deadline;
    start_pollers();

    // Every start meets an output above the OV threshold with nothing switching
    env.plant.vout_v = 0.95;
    env.plant.set_load(0.1, 1000.0);
    env.power_on(0);
    configure(0);
    wait_drive(0, 40.0, ok);
    sb.check(ok, "first_owner", "controller 0 alone did not take the drive within 40 us");
    env.wait_us(60.0);
    env.power_on(1);
    configure(1);

    deadline = $realtime + 4000us;
    do begin
      env.wait_us(5.0);
      read_seq_state(0, state);
    end while (state != SEQ_LATCHED && $realtime < deadline);
    sb.check(state == SEQ_LATCHED, "owner_latched", $sformatf("controller 0 in state %0d", state));
    deadline = $realtime + 300us;
    while (!(env.rx[1].set_valid && env.rx[1].image_seq_state() == SEQ_LATCHED) && $realtime < deadline)
      env.wait_us(2.0);
    sb.check(env.rx[1].set_valid && env.rx[1].image_seq_state() == SEQ_LATCHED, "image_latched",
             $sformatf("image state %0d", env.rx[1].image_seq_state()));

    env.wait_us(20.0);
    t_death = $realtime;
    env.power_off(0);
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    env.plant.set_load(20.0, 100.0);
    env.wait_us(400.0);
    read_seq_state(1, state);
    sb.measure_band("new_owner_state", real'(state), real'(SEQ_LATCHED), real'(SEQ_LATCHED), "state");
    first_pulse = env.pulses.first_rise_after(t_death, ch);
    sb.check(first_pulse > 1.0e14, "no_pulse_while_latched",
             $sformatf("channel %0d switched %.1f us after the death", ch, (first_pulse - t_death) / 1us));

    // The host clear starts the rail again through PREBIAS
    env.plant.set_load(0.0, 100.0);
    env.side[1].command(CMD_CLEAR_LATCH);
    wait_pgood(1, 2500.0, took_us);
    sb.info("clear_to_pgood_us", took_us, "us");
    env.plant.set_load(12.0, 10.0);
    env.wait_us(150.0);
    measure_regulation("after_clear", 50.0);
    check_owner(1, "after");
  endtask

  // X7: a phase loses its ready at the release instant, before the owner drops the line
  task automatic fault_at_release();
    bit ok;
    realtime t_cmd;
    realtime offer_start;
    realtime release_at;
    longint unsigned bias_wait;
    standard_start(48.0);
    t_cmd = $realtime;
    handover_command(0);
    while (env.lnk[0].type_start[XS_OFFER_FRAME] < t_cmd && $realtime - t_cmd < 150us) env.wait_cycles(1);
    offer_start = env.lnk[0].type_start[XS_OFFER_FRAME];
    sb.check(offer_start >= t_cmd, "offer_sent", "no OFFER within 150 us");
    wait_armed(t_cmd, 150.0, ok);
    release_at = offer_start + XS_RELEASE_PERIODS * XS_PERIOD;
    while ($realtime < release_at) env.wait_cycles(1);
    band_start(0.03);
    env.stages.inject(2, STAGE_FAULT_READY_LOST);
    bias_wait = 0;
    while (env.bif.pin_bias_en[2] === 1'b1 && bias_wait < 100) begin
      env.wait_cycles(1);
      bias_wait++;
    end
    sb.measure_max("retired_bias_off_cycles", real'(bias_wait), 8.0, "cycles");
    env.retired[2] = 1'b1;
    env.wait_us(250.0);
    band_check("fault_at_release", 0.03, 1'b0);
    check_cancelled(t_cmd, "after");
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
    measure_regulation("after", 50.0);
  endtask

  virtual task run();
    string kind;
    if (!$value$plusargs("xreview=%s", kind)) kind = "standby_reset";
    case (kind)
      "standby_reset": standby_reset();
      "period_change": period_change();
      "latched": latched();
      "fault_at_release": fault_at_release();
      default: sb.check(1'b0, "known_case", {"unknown case ", kind});
    endcase
  endtask

endclass

function automatic tk_xs_test tk_xs_make_review_test(string name, tk_xs_env env);
  if (name == "xreview") begin
    tk_xs_test_xreview t = new(env);
    return t;
  end
  return null;
endfunction
