// Two-controller tests of the cross-strap review cases

localparam int unsigned CMD_CLEAR_LATCH = 32'h1;

// Cases of the cross-strap review: +xreview=standby_reset, image_upset,
// period_change, fault_at_release, latched, handover_pgood, takeover_light_pgood,
// image_age or during_swap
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

  // The configured power-good delay, which a new owner must not wait out again
  function real pg_delay_us(int c);
    reg_pgood_t pgood;
    pgood = env.side[c].regs.get(REG_PGOOD);
    return real'(pgood.pg_delay_us);
  endfunction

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
    wait_armed(t_cmd, 200.0, ok);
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
    wait_armed(t_cmd, 200.0, ok);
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

    // Every start meets an output above the OV threshold with nothing switching.
    // The owner's ADC reads 950 mV against the 512 mV reference of PREBIAS and
    // HICCUP until it latches, so that every OV discharge runs into its time limit.
    env.plant.vout_v = 0.95;
    env.plant.set_load(0.1, 1000.0);
    env.power_on(0);
    for (int i = 0; i < 30000; i++) env.side[0].adc.forced_codes.push_back(adc_err_t'(-219));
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
    env.side[0].adc.forced_codes.delete();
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
    while (env.lnk[0].type_start[XS_OFFER_FRAME] < t_cmd && $realtime - t_cmd < 200us) env.wait_cycles(1);
    offer_start = env.lnk[0].type_start[XS_OFFER_FRAME];
    sb.check(offer_start >= t_cmd, "offer_sent", "no OFFER within 200 us");
    wait_armed(t_cmd, 200.0, ok);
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

  // X2: one bit of the armed standby's adopted image flips, so its parity clears set_valid
  task automatic image_upset();
    bit ok;
    realtime t_cmd;
    realtime t_upset;
    standard_start(12.0);
    band_start(0.01);
    t_cmd = $realtime;
    handover_command(0);
    wait_armed(t_cmd, 200.0, ok);
    env.wait_us(5.0);
    wait (env.rif[0].upset_done === 1'b0);
    #1ns;

    // The receiver model learns of the lost image here, so its per-cycle rules expect 512 mV and
    // an invalid acknowledgement until the next adoption, after a grace of 2 us for the parity check
    t_upset = $realtime;
    env.rx[1].set_valid = 1'b0;
    env.rx[1].last_adopt_time = t_upset;

    env.rif[0].upset_index = 0;
    env.rif[0].upset_bit = 0;
    env.rif[0].upset_req = 1'b1;
    @(posedge env.rif[0].upset_done);
    env.rif[0].upset_req = 1'b0;

    env.wait_us(250.0);
    band_check("image_upset", 0.01);
    sb.check(env.tx[1].role_time[XS_STANDBY] > t_upset, "standby_disarmed",
             "controller 1 sent no STANDBY frame after the upset");
    check_cancelled(t_cmd, "after");
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
  endtask

  // Longest run of cycles in which a controller drives but holds its pgood low, and of cycles in
  // which neither drives pgood high, from now for the given time
  task automatic watch_pgood(real window_us, output int unsigned driven_low, output int unsigned board_low);
    int unsigned run;
    realtime stop;
    stop = $realtime + window_us * 1us;
    driven_low = 0;
    board_low = 0;
    run = 0;
    while ($realtime < stop) begin
      env.wait_cycles(1);
      for (int c = 0; c < 2; c++)
        if (env.bif.pad_oe[c] === 1'b1 && env.rif[c].pgood !== 1'b1) begin
          driven_low++;
          $display("[%0t] ctrl%0d drives with pgood low", $realtime, c);
        end
      if (env.rif[0].pgood !== 1'b1 && env.rif[1].pgood !== 1'b1) begin
        run++;
        if (run > board_low) board_low = run;
      end else run = 0;
    end
  endtask

  // X10: a planned handover at 12 A keeps power-good
  task automatic handover_pgood();
    bit ok;
    realtime t_cmd;
    int unsigned driven_low;
    int unsigned board_low;
    standard_start(12.0);
    sb.check(env.rif[0].pgood === 1'b1, "pgood_before", "controller 0 has no pgood before the handover");
    t_cmd = $realtime;
    handover_command(0);
    watch_pgood(300.0, driven_low, board_low);
    sb.check(env.model.oe_rise[1] > t_cmd, "handover_done", "controller 1 did not take the drive");
    sb.measure_max("owner_pgood_low_cycles", real'(driven_low), 0.0, "cycles");
    sb.info("pgood_low_run_cycles", real'(board_low), "cycles");
    sb.info("drive_gap_cycles", (env.model.oe_rise[1] - env.model.oe_fall[0]) / 12.5ns, "cycles");
    sb.measure_max("pgood_low_run_us", real'(board_low) / real'(CLK_PER_US), pg_delay_us(1), "us");
    check_owner(1, "after");
    check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
  endtask

  // X10: the owner dies at 1 A, and the standby resumes with pgood inside the window
  task automatic takeover_light_pgood();
    bit ok;
    realtime t_death;
    realtime pgood_at;
    standard_start(1.0);
    sb.check(env.rif[0].pgood === 1'b1, "pgood_before", "controller 0 has no pgood before its death");
    env.wait_us(20.0);
    t_death = $realtime;
    env.power_off(0);
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    pgood_at = $realtime;
    while (env.rif[1].pgood !== 1'b1 && $realtime - pgood_at < 300us) env.wait_cycles(1);
    sb.check(env.rif[1].pgood === 1'b1, "pgood_after", "no pgood from the new owner within 300 us");
    sb.measure_max("drive_to_pgood_us", ($realtime - pgood_at) / 1us, pg_delay_us(1), "us");
    sb.info("death_to_pgood_us", ($realtime - t_death) / 1us, "us");
    env.wait_us(100.0);
    measure_regulation("after_takeover", 50.0);
    check_owner(1, "after");
    check_xs(1, "after_ctrl1", 6, 1 << XS_OWNER);
  endtask

  // X12: one MIRROR frame is lost. The adoptions around it may be at most 223 us minus one set time
  // (71 us) apart, so the image is never older than the stated bound. A second loss follows, and the
  // owner dies just before the next adoption is due, when the image must still be valid.
  task automatic lose_mirror_frame(output realtime before_loss);
    realtime start;
    start = $realtime;
    env.lnk[0].corrupt_type = XS_MIRROR_FRAME;
    env.lnk[0].corrupt_count = 1;
    while (env.lnk[0].corrupt_count > 0 && $realtime - start < 300us) env.wait_cycles(1);
    before_loss = env.rx[1].last_adopt_time;
  endtask

  task automatic image_age();
    bit ok;
    realtime before_loss;
    realtime t_death;
    xs_status_t s;
    logic [31:0] word;
    standard_start(12.0);
    lose_mirror_frame(before_loss);
    while (env.rx[1].last_adopt_time == before_loss && $realtime - before_loss < 300us) env.wait_cycles(4);
    sb.measure_max("adoption_gap_us", (env.rx[1].last_adopt_time - before_loss) / 1us, 223.0 - 71.0, "us");
    sb.measure_band("sets_lost_gap_us", (env.rx[1].last_adopt_time - before_loss) / 1us, 71.0 * 1.5, 223.0 - 71.0,
                    "us");

    lose_mirror_frame(before_loss);
    while ($realtime - before_loss < 125us && env.rx[1].last_adopt_time == before_loss) env.wait_cycles(4);
    sb.check(env.rx[1].last_adopt_time == before_loss, "set_skipped",
             $sformatf("a set was adopted %.1f us after the previous one",
                       (env.rx[1].last_adopt_time - before_loss) / 1us));
    env.side[1].read_xs(s, word);
    sb.check(s.set_valid, "image_valid_at_oldest", $sformatf("XS_STATUS 0x%08h %.1f us after the last adoption",
             word, ($realtime - before_loss) / 1us));
    sb.measure_band("mirror_frames_corrupted", real'(env.lnk[0].corrupted), 2.0, 2.0, "frames");
    t_death = $realtime;
    env.power_off(0);
    sb.info("adopted_age_at_death_us", (t_death - before_loss) / 1us, "us");
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    env.wait_us(1200.0);
    measure_regulation("after_takeover", 50.0);
    check_owner(1, "after");
    check_xs(1, "after_ctrl1", 6, 1 << XS_OWNER);
  endtask

  // X6: the owner dies while a spare is waking for a retired phase and a second phase has just
  // failed, so the new owner must wake the second spare from the mirrored demand
  task automatic during_swap();
    bit ok;
    realtime t_death;
    logic [31:0] roles;
    int unsigned active;
    int unsigned retired;
    longint unsigned bias_wait;
    standard_start(24.0);
    for (int i = 0; i < 2; i++) begin
      env.stages.inject(2 + i, STAGE_FAULT_READY_LOST);
      bias_wait = 0;
      while (env.bif.pin_bias_en[2+i] === 1'b1 && bias_wait < 100) begin
        env.wait_cycles(1);
        bias_wait++;
      end
      env.retired[2+i] = 1'b1;
      if (i == 0) env.wait_us(3.0);
    end

    // The MIRROR set after the second fault must reach the standby before the death
    env.wait_us(140.0);
    t_death = $realtime;
    env.power_off(0);
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    env.wait_us(2000.0);
    env.side[1].apb.read(ADDR_ROLES, roles);
    for (int k = 0; k < env.num_ch; k++) begin
      if (roles[4*k+:3] == 3'd4) active++;
      if (roles[4*k+:3] == 3'd6) retired++;
    end
    $display("ROLES ctrl1 0x%08h", roles);
    sb.measure_band("active_after_takeover", real'(active), real'(active_count), real'(active_count), "channels");
    sb.measure_band("retired_after_takeover", real'(retired), 2.0, 2.0, "channels");
    measure_regulation("after_takeover", 50.0);
    check_owner(1, "after");
    check_xs(1, "after_ctrl1", 6, 1 << XS_OWNER);
  endtask

  virtual task run();
    string kind;
    if (!$value$plusargs("xreview=%s", kind)) kind = "standby_reset";
    case (kind)
      "standby_reset": standby_reset();
      "period_change": period_change();
      "latched": latched();
      "during_swap": during_swap();
      "image_age": image_age();
      "image_upset": image_upset();
      "handover_pgood": handover_pgood();
      "takeover_light_pgood": takeover_light_pgood();
      "fault_at_release": fault_at_release();
      default: sb.check(1'b0, "known_case", {"unknown case ", kind});
    endcase
  endtask

endclass

// X4: a planned handover after a spare has taken the place of a retired phase, so the
// mirrored roles differ from the configured ones and the standby's offsets must follow them
class tk_xs_test_after_swap extends tk_xs_test_handover;

  function new(tk_xs_env env);
    super.new(env);
    name = "after_swap";
  endfunction

  virtual task run();
    bit ok;
    realtime t_cmd;
    logic [31:0] roles;
    int unsigned retired;
    int unsigned powered;
    longint unsigned bias_wait;
    standard_start(24.0);

    env.stages.inject(2, STAGE_FAULT_READY_LOST);
    bias_wait = 0;
    while (env.bif.pin_bias_en[2] === 1'b1 && bias_wait < 100) begin
      env.wait_cycles(1);
      bias_wait++;
    end
    env.retired[2] = 1'b1;
    env.wait_us(600.0);
    env.side[0].apb.read(ADDR_ROLES, roles);
    for (int k = 0; k < env.num_ch; k++) begin
      if (roles[4*k+:3] == 3'd6) retired++;
      if (roles[4*k+:3] == 3'd4) powered++;
    end
    sb.measure_band("retired_phases", real'(retired), 1.0, 1.0, "channels");
    sb.measure_band("active_phases_after_swap", real'(powered), real'(active_count), real'(active_count), "channels");
    check_image("swapped");

    band_start(0.01);
    t_cmd = $realtime;
    fork
      repeat (int'(400.0 * CLK_PER_US)) begin
        env.wait_cycles(1);
        if (env.bif.pin_bias_en[2] === 1'b1 || env.bif.pin_pwm_en[2] === 1'b1)
          $display("[%0t] retired channel 2: bias_en %b pwm_en %b, drive_oe %b", $realtime, env.bif.pin_bias_en[2],
                   env.bif.pin_pwm_en[2], env.bif.pad_oe);
      end
    join_none
    watch_rail(500.0);
    handover_command(0);
    wait_drive(1, 300.0, ok);
    sb.check(ok, "handover_done", "controller 1 did not take the drive within 300 us");
    env.wait_us(200.0);
    band_check("after_swap", 0.01);
    lost_pulses(env.model.oe_fall[0], "after_swap");
    gap_move(env.model.oe_fall[0], "after_swap");
    check_owner(1, "after");
    check_xs(0, "after_ctrl0", 1, 1 << XS_STANDBY);
    check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
    sb.measure_max("unplanned_claims", real'(env.model.unplanned_claims[1]), 0.0, "count");
  endtask

endclass

// X4: a planned handover at eight active phases, with the standby's clock 1,000 ppm off
class tk_xs_test_n8_drift extends tk_xs_test_handover;

  function new(tk_xs_env env);
    super.new(env);
    name = "n8_drift";
  endfunction

  task automatic eight_phases(int c);
    reg_phase_t phase;
    phase = env.side[c].regs.get(REG_PHASE);
    phase.active_count = 4'(env.num_ch);
    phase.spare_count = 2'd0;
    env.side[c].apb.write_reg(REG_PHASE, phase);
    active_count = env.num_ch;
  endtask

  virtual task run();
    bit ok;
    real took_us;
    realtime t_cmd;
    logic [31:0] roles;
    int unsigned active;
    start_pollers();
    env.ref_checking = 1'b1;
    env.power_on(0);
    eight_phases(0);
    configure(0);
    wait_drive(0, 40.0, ok);
    sb.check(ok, "first_owner", "controller 0 alone did not take the drive within 40 us");
    env.wait_us(60.0);
    env.power_on(1);
    eight_phases(1);
    configure(1);
    wait_pgood(0, 1500.0, took_us);
    env.plant.set_load(48.0, 10.0);
    env.wait_us(150.0);
    wait_set_valid(1, 300.0, ok);
    env.side[0].apb.read(ADDR_ROLES, roles);
    for (int k = 0; k < env.num_ch; k++) if (roles[4*k+:3] == 3'd4) active++;
    sb.measure_band("active_phases", real'(active), real'(env.num_ch), real'(env.num_ch), "channels");
    check_image("before");

    band_start(0.01);
    t_cmd = $realtime;
    watch_rail(500.0);
    handover_command(0);
    wait_drive(1, 300.0, ok);
    sb.check(ok, "handover_done", "controller 1 did not take the drive within 300 us");
    env.wait_us(200.0);
    band_check("n8_drift", 0.01);
    lost_pulses(env.model.oe_fall[0], "n8_drift");
    gap_move(env.model.oe_fall[0], "n8_drift");
    check_owner(1, "after");
    check_xs(0, "after_ctrl0", 1, 1 << XS_STANDBY);
    check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
    sb.measure_max("unplanned_claims", real'(env.model.unplanned_claims[1]), 0.0, "count");
  endtask

endclass

// X6: a planned handover at 1 A in pulse skipping, with shedding on as in the light-load test.
// The image must carry the loop mode.
class tk_xs_test_handover_skip extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "handover_skip");
  endfunction

  task automatic skip_on(int c);
    reg_ctrl_t ctrl;
    ctrl = env.side[c].regs.get(REG_CTRL);
    ctrl.skip_en = 1'b1;
    ctrl.shed_en = 1'b1;
    env.side[c].apb.write_reg(REG_CTRL, ctrl);
  endtask

  task automatic read_loop_mode(int c, output int unsigned mode);
    logic [31:0] status;
    env.side[c].apb.read(ADDR_STATUS, status);
    mode = status[13:12];
  endtask

  virtual task run();
    bit ok;
    real took_us;
    realtime t_cmd;
    int unsigned mode;
    start_pollers();
    env.ref_checking = 1'b1;
    env.power_on(0);
    skip_on(0);
    configure(0);
    wait_drive(0, 40.0, ok);
    sb.check(ok, "first_owner", "controller 0 alone did not take the drive within 40 us");
    env.wait_us(60.0);
    env.power_on(1);
    skip_on(1);
    configure(1);
    wait_pgood(0, 1500.0, took_us);
    env.plant.set_load(1.0, 10.0);
    env.wait_us(600.0);
    wait_set_valid(1, 300.0, ok);
    for (int i = 0; i < 100 && mode != 2; i++) begin
      read_loop_mode(0, mode);
      if (mode != 2) env.wait_us(10.0);
    end
    sb.measure_band("owner_loop_mode", real'(mode), 2.0, 2.0, "mode");
    env.wait_us(140.0);
    sb.check(env.rx[1].set_valid && env.rx[1].image[9][7], "image_skip_flag",
             $sformatf("image byte 9 is 0x%02h", env.rx[1].image[9]));

    band_start(0.03);
    t_cmd = $realtime;
    handover_command(0);
    wait_drive(1, 300.0, ok);
    sb.check(ok, "handover_done", "controller 1 did not take the drive within 300 us");
    env.wait_us(300.0);
    band_check("handover_skip", 0.03);
    read_loop_mode(1, mode);
    sb.info("new_owner_loop_mode", real'(mode), "mode");
    check_owner(1, "after");
    check_xs(0, "after_ctrl0", 1, 1 << XS_STANDBY);
    check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
    sb.measure_max("unplanned_claims", real'(env.model.unplanned_claims[1]), 0.0, "count");
  endtask

endclass

function automatic tk_xs_test tk_xs_make_review_test(string name, tk_xs_env env);
  if (name == "xreview") begin
    tk_xs_test_xreview t = new(env);
    return t;
  end
  if (name == "handover_skip") begin
    tk_xs_test_handover_skip t = new(env);
    return t;
  end
  if (name == "n8_drift") begin
    tk_xs_test_n8_drift t = new(env);
    return t;
  end
  if (name == "after_swap") begin
    tk_xs_test_after_swap t = new(env);
    return t;
  end
  return null;
endfunction
