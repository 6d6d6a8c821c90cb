// Two-controller tests

localparam realtime XS_PERIOD = 192 * 12.5ns;

// Planned handover in regulation
class tk_xs_test_handover extends tk_xs_test;

  // Vout around the drive gap
  realtime rail_time[$];
  real rail_mv[$];

  // Switching period of the run, and whether the duty step is judged or only reported
  realtime period = XS_PERIOD;
  bit judge_duty_step = 1'b1;

  function new(tk_xs_env env);
    super.new(env, "handover");
  endfunction

  // Records Vout every four cycles while the handover runs
  task automatic watch_rail(real span_us);
    rail_time.delete();
    rail_mv.delete();
    fork
      repeat (int'(span_us * real'(CLK_PER_US) / 4.0)) begin
        rail_time.push_back($realtime);
        rail_mv.push_back(env.plant.vout_v * 1000.0);
        env.wait_cycles(4);
      end
    join_none
  endtask

  // Largest move of Vout within one period after the old owner's drop. The
  // loop answers a move across an ADC code with about 20 duty LSB.
  function void gap_move(realtime released, string label);
    real start_mv;
    real worst;
    bit found;
    foreach (rail_time[i]) begin
      if (rail_time[i] <= released) begin
        start_mv = rail_mv[i];
        found = 1'b1;
      end else if (found && rail_time[i] <= released + period) begin
        real move;
        move = rail_mv[i] - start_mv;
        if (move < 0.0) move = -move;
        if (move > worst) worst = move;
      end
    end
    sb.check(found, {label, "_gap_rail_recorded"}, "Vout was not recorded across the old owner's drop");
    sb.info({label, "_gap_vout_move_mv"}, worst, "mV");
  endfunction

  // Whole periods between the old owner's last turn-on and the new owner's first, less one
  task automatic lost_pulses(realtime released, string label);
    int unsigned total;
    int unsigned channels;
    int unsigned compared;
    int unsigned extra;
    real worst_duty;
    real worst_old_step;
    for (int k = 0; k < env.num_ch; k++) begin
      realtime last_old;
      realtime first_new;
      duty_t old_word;
      duty_t new_word;
      int gap;
      real diff;
      last_old = -1.0;
      first_new = -1.0;
      for (int i = 0; i < env.pulses.rise[k].size(); i++) begin
        if (env.pulses.driver[k][i] == 0 && env.pulses.rise[k][i] <= released &&
            env.pulses.rise[k][i] > released - 20us) begin
          // The old owner's own step between two turn-ons, for comparison
          if (last_old >= 0.0) begin
            real step;
            step = real'(int'(env.pulses.duty[k][i]) - int'(old_word));
            if (step < 0.0) step = -step;
            if (step > worst_old_step) worst_old_step = step;
          end
          last_old = env.pulses.rise[k][i];
          old_word = env.pulses.duty[k][i];
        end
        if (env.pulses.driver[k][i] == 1 && env.pulses.rise[k][i] > released && first_new < 0.0) begin
          first_new = env.pulses.rise[k][i];
          new_word = env.pulses.duty[k][i];
        end
      end
      if (last_old < 0.0) continue;
      compared++;
      if (first_new < 0.0) begin
        sb.check(1'b0, {label, "_new_owner_pulses"}, $sformatf("channel %0d has no pulse from the new owner", k));
        total += 100;
        continue;
      end
      gap = $rtoi((first_new - last_old) / period + 0.5) - 1;
      if (gap > 0) begin
        total += gap;
        channels++;
      end

      // A first pulse of the new owner within half a period of the old owner's last one is a
      // second pulse in that period
      if (gap < 0) extra++;
      diff = real'(int'(new_word) - int'(old_word));
      if (diff < 0.0) diff = -diff;
      if (diff > worst_duty) worst_duty = diff;
      $display("HANDOVER ch%0d last old turn-on %0t duty 0x%03h, first new %0t duty 0x%03h, %0d lost", k,
               last_old, old_word, first_new, new_word, gap);
    end
    sb.check(released > 0 && compared > 0, {label, "_channels_compared"},
             "no channel switched under the old owner in the 20 us before the release");
    sb.measure_max({label, "_lost_pulses"}, real'(total), 1.0, "pulses");
    sb.measure_max({label, "_extra_pulses"}, real'(extra), 0.0, "pulses");
    sb.measure_max({label, "_channels_with_lost_pulse"}, real'(channels), 1.0, "channels");
    if (judge_duty_step) sb.measure_max({label, "_duty_step"}, worst_duty, 24.0, "duty LSB");
    else sb.info({label, "_duty_step"}, worst_duty, "duty LSB");
    sb.info({label, "_old_owner_duty_step"}, worst_old_step, "duty LSB");
  endtask

  // The standby's adopted image against the owner's state in steady regulation
  task automatic check_image(string label);
    logic [31:0] roles;
    int unsigned wrong;
    env.side[0].apb.read(ADDR_ROLES, roles);
    for (int k = 0; k < env.num_ch; k++) if (env.rx[1].image_role(k) != roles[4*k+:3]) wrong++;
    sb.check(env.rx[1].set_valid, {label, "_image_received"}, "no set adopted from the frames");
    sb.measure_max({label, "_image_roles_wrong"}, real'(wrong), 0.0, "channels");
    sb.measure_band({label, "_image_ref_mv"}, real'(env.rx[1].image_ref_mv()), target_v * 1000.0,
                    target_v * 1000.0, "mV");
    sb.measure_band({label, "_image_seq_state"}, real'(env.rx[1].image_seq_state()), real'(SEQ_REGULATE),
                    real'(SEQ_REGULATE), "state");
  endtask

  // OFFER and ACCEPT contents, and the release at the instant the OFFER gave
  task automatic check_token(realtime t_cmd);
    tk_xs_frame offer;
    tk_xs_frame accept;
    int acknowledged;
    realtime offer_start;
    realtime release_at;
    int unsigned span;
    offer = env.tx[0].last_offer;
    accept = env.tx[1].last_accept;
    sb.check(offer != null && offer.end_time > t_cmd, "offer_sent", "the owner sent no OFFER");
    sb.check(accept != null && accept.end_time > t_cmd, "accept_sent", "the standby sent no ACCEPT");
    if (offer == null || accept == null) return;
    acknowledged = -1;
    foreach (env.rx[0].frames[i]) begin
      if (env.rx[0].frames[i].frame_type == XS_STATUS_FRAME && env.rx[0].frames[i].end_time < offer.end_time)
        acknowledged = env.rx[0].frames[i].payload[0][3:0];
    end
    sb.measure_band("offer_set", real'(offer.payload[0]), real'(acknowledged), real'(acknowledged), "set");
    sb.measure_band("offer_period", real'(offer.payload[1]), 192.0, 192.0, "counts");
    sb.measure_band("offer_release_periods", real'(offer.payload[2]), real'(XS_RELEASE_PERIODS),
                    real'(XS_RELEASE_PERIODS), "periods");
    span = xs_stop_span(env.side[0].regs.get(REG_DPWM));
    sb.measure_band("offer_stop_span", real'(offer.payload[3]), real'(span), real'(span), "counts");
    sb.measure_band("accept_set", real'(accept.payload[0]), real'(offer.payload[0]), real'(offer.payload[0]), "set");
    offer_start = env.lnk[0].type_start[XS_OFFER_FRAME];
    release_at = offer_start + XS_RELEASE_PERIODS * XS_PERIOD;
    sb.measure_band("release_after_instant_us", (env.model.oe_fall[0] - release_at) / 1us, 0.0,
                    XS_PERIOD / 1us, "us");
  endtask

  virtual task run();
    real load_a;
    bit ok;
    realtime t_cmd;
    if (!$value$plusargs("load_a=%f", load_a)) load_a = 12.0;
    standard_start(load_a);
    check_xs(0, "before_ctrl0");
    check_xs(1, "before_ctrl1", -1, 1 << XS_STANDBY);
    check_image("before");

    band_start(0.01);
    t_cmd = $realtime;
    watch_rail(500.0);
    handover_command(0);
    wait_drive(1, 300.0, ok);
    sb.check(ok, "handover_done", "controller 1 did not take the drive within 300 us");
    takeover_at = $realtime;
    if (ok) begin
      sb.info("command_to_takeover_us", (takeover_at - t_cmd) / 1us, "us");
      sb.info("release_to_claim_ns", (env.model.oe_rise[1] - env.model.oe_fall[0]) / 1ns, "ns");
    end
    env.wait_us(200.0);
    band_check("handover", 0.01);
    lost_pulses(env.model.oe_fall[0], "handover");
    gap_move(env.model.oe_fall[0], "handover");
    check_token(t_cmd);
    check_owner(1, "after");
    check_xs(0, "after_ctrl0", 1, 1 << XS_STANDBY);
    check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
    sb.measure_max("unplanned_claims", real'(env.model.unplanned_claims[1]), 0.0, "count");
  endtask

endclass

// The owner loses power in regulation
class tk_xs_test_death extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "death");
  endfunction

  virtual task run();
    real load_a;
    bit ok;
    realtime t_death;
    realtime first_pulse;
    realtime pgood_rise;
    int ch;
    logic [31:0] roles;
    logic [31:0] mirrored;
    bit waking_seen[MAX_CH];
    bit was_active[MAX_CH];
    int unsigned ready_low;
    real vmin;
    real in_band_from;
    if (!$value$plusargs("load_a=%f", load_a)) load_a = 12.0;
    standard_start(load_a);
    env.side[0].apb.read(ADDR_ROLES, mirrored);
    for (int k = 0; k < env.num_ch; k++) was_active[k] = mirrored[4*k+:3] == 3'd4;
    check_xs(1, "before_ctrl1", -1, 1 << XS_STANDBY);

    env.vmon.start(env.cycle, target_v - band_mv(0.01) / 1000.0, target_v + band_mv(0.01) / 1000.0,
                   env.plant.vout_v);
    t_death = $realtime;
    env.power_off(0);
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    takeover_at = $realtime;
    if (ok) begin
      sb.measure_band("death_to_claim_us", (env.model.claim_rise[1] - t_death) / 1us, 6.0, 19.2, "us");
      sb.info("death_to_drive_us", (takeover_at - t_death) / 1us, "us");
      for (int k = 0; k < env.num_ch; k++) if (was_active[k] && env.bif.stage_ready[k] !== 1'b1) ready_low++;
      sb.info("mirrored_channels_without_ready_at_claim", real'(ready_low), "channels");

      // Mirrored switching channels pass through WAKING before anything switches
      first_pulse = env.pulses.first_rise_after(takeover_at, ch);
      while (first_pulse > 1.0e14 && $realtime - takeover_at < 100us) begin
        env.side[1].apb.read(ADDR_ROLES, roles, 0);
        for (int k = 0; k < env.num_ch; k++) if (roles[4*k+:3] == 3'd2) waking_seen[k] = 1'b1;
        first_pulse = env.pulses.first_rise_after(takeover_at, ch);
      end
      for (int k = 0; k < env.num_ch; k++) begin
        if (was_active[k] && ready_low > 0)
          sb.check(waking_seen[k], "mirrored_channel_waking", $sformatf("channel %0d never read WAKING", k));
      end
    end
    env.wait_us(100.0);
    first_pulse = env.pulses.first_rise_after(t_death, ch);
    sb.check(first_pulse < 1.0e14, "new_owner_switches", "no pulse after the death");
    if (first_pulse < 1.0e14) sb.info("death_to_first_pulse_us", (first_pulse - t_death) / 1us, "us");

    // Recovery: power-good needs pg_delay_us inside the window after the new owner regulates
    pgood_rise = -1.0;
    while ($realtime - t_death < 1500us) begin
      if (env.rif[1].pgood === 1'b1 && pgood_rise < 0.0) pgood_rise = $realtime;
      env.wait_cycles(8);
    end
    vmin = env.vmon.window_min_v;
    sb.info("death_dip_min_mv", vmin * 1000.0, "mV");
    sb.info("death_dip_mv", (target_v - vmin) * 1000.0, "mV");
    in_band_from = real'(env.vmon.settle_cycles()) / real'(CLK_PER_US);
    sb.info("death_recovery_to_1pct_us", in_band_from, "us");
    sb.check(pgood_rise > 0.0, "pgood_after_takeover", "no power-good within 1.5 ms");
    if (pgood_rise > 0.0 && first_pulse < 1.0e14) begin
      sb.info("first_pulse_to_pgood_us", (pgood_rise - first_pulse) / 1us, "us");
      sb.measure_min("first_pulse_to_pgood_min_us", (pgood_rise - first_pulse) / 1us, 96.0, "us");
    end
    measure_regulation("after_takeover", 50.0);
    check_owner(1, "after");
    check_xs(1, "after_ctrl1", 6, 1 << XS_OWNER);
  endtask

endclass

// A cold twin powers up while the owner sits in a hiccup
class tk_xs_test_cold_twin extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "cold_twin");
    hiccup_delay_us = 200;
  endfunction

  virtual task run();
    bit ok;
    real took_us;
    logic [31:0] status;
    realtime start;
    int unsigned oe_low_cycles;
    start_pollers();
    env.power_on(0);
    configure(0);
    wait_drive(0, 40.0, ok);
    wait_pgood(0, 1500.0, took_us);
    env.plant.set_load(12.0, 10.0);
    env.wait_us(50.0);

    // Ten samples at 690 mV, under the UV threshold, give a hiccup
    for (int i = 0; i < 10; i++) env.side[0].adc.forced_codes.push_back(adc_err_t'(55));
    start = $realtime;
    do env.side[0].apb.read(ADDR_STATUS, status);
    while (status[7:5] != 3'(SEQ_HICCUP) && $realtime - start < 200us);
    sb.check(status[7:5] == 3'(SEQ_HICCUP), "hiccup_entered", $sformatf("STATUS 0x%08h", status));
    env.wait_us(20.0);

    fork
      begin
        env.power_on(1);
        configure(1);
      end
      begin
        start = $realtime;
        while ($realtime - start < 600us) begin
          env.wait_cycles(1);
          if (env.bif.pad_oe[0] !== 1'b1) oe_low_cycles++;
        end
      end
      begin
        env.wait_us(60.0);
        check_xs(1, "in_hiccup_ctrl1", -1, 1 << XS_STANDBY);
        check_xs(0, "in_hiccup_ctrl0", -1, 1 << XS_OWNER);
      end
    join
    sb.measure_max("owner_drive_lost_cycles", real'(oe_low_cycles), 0.0, "cycles");
    sb.measure_max("twin_claims", real'(env.model.claims[1]), 0.0, "count");
    wait_pgood(0, 1000.0, took_us);
    env.side[0].apb.read(ADDR_STATUS, status);
    sb.measure_band("owner_retry_count", real'(status[19:16]), 1.0, 1.0, "retries");
    measure_regulation("after_retry", 50.0);
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
  endtask

endclass

// Claim races: +race=same_edge, id1_late or power_up
class tk_xs_test_race extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "race");
  endfunction

  virtual task run();
    string kind;
    int unsigned late;
    int unsigned winners;
    int winner;
    logic [31:0] xs_word;
    bit ok;
    real took_us;
    if (!$value$plusargs("race=%s", kind)) kind = "power_up";
    late = kind == "id1_late" ? 3 : 0;

    // ID 1 four cycles behind, with a late sample of ID 0's claim at ID 1, is the latest start the
    // claim rule allows, and ID 1's first window sample must still see ID 0's pulse
    if (kind == "id1_late_sample") begin
      late = 4;
      env.bif.late_sample_req = 1'b1;
    end
    start_pollers();
    fork
      env.power_on(0);
      env.power_on(1, 10 + late);
    join
    fork
      configure(0);
      configure(1);
    join
    env.wait_us(100.0);
    for (int c = 0; c < 2; c++) winners += env.model.oe_rise[c] > 0 ? 1 : 0;
    sb.measure_band("race_winners", real'(winners), 1.0, 1.0, "controllers");
    winner = env.bif.pad_oe[0] === 1'b1 ? 0 : 1;
    if (kind == "id1_late_sample") begin
      sb.measure_band("late_samples", real'(env.bif.late_samples), 1.0, 1.0, "count");
      sb.measure_band("id1_claim_after_id0_cycles",
                      (env.model.first_claim_rise[1] - env.model.first_claim_rise[0]) / 12.5ns, 3.5, 4.5, "cycles");
      sb.measure_band("late_sample_winner", real'(winner), 0.0, 0.0, "id");
    end
    sb.info("race_winner", real'(winner), "id");
    check_owner(winner, "race");
    for (int c = 0; c < 2; c++) sb.info($sformatf("claims_ctrl%0d", c), real'(env.model.claims[c]), "count");
    wait_pgood(winner, 1500.0, took_us);
    env.wait_us(150.0);
    check_xs(winner, "winner", -1, 1 << XS_OWNER);
    check_xs(1 - winner, "loser", -1, 1 << XS_STANDBY);

    // The timing fields of XS as the redundancy part gives them
    env.side[0].read_raw(ADDR_ACTIVE_BASE + apb_addr_t'(4 * REG_XS), xs_word, ok);
    sb.check(ok && xs_word == XS_RESET_VALUE, "xs_reset_value", $sformatf("XS reads 0x%08h", xs_word));
  endtask

endclass

// Token faults: +token=lost_offer, lost_accept, late_accept or death_armed
class tk_xs_test_token extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "token");
  endfunction

  task automatic wait_armed(real timeout_us, output bit ok);
    realtime start;
    start = $realtime;
    while (env.tx[1].role_time[XS_ARMED] < start && $realtime - start < timeout_us * 1us) env.wait_cycles(4);
    ok = env.tx[1].role_time[XS_ARMED] >= start;
  endtask

  virtual task run();
    string kind;
    bit ok;
    realtime t_cmd;
    realtime t_death;
    int ch;
    realtime first_pulse;
    if (!$value$plusargs("token=%s", kind)) kind = "lost_accept";
    standard_start(12.0);
    case (kind)
      "lost_offer": begin
        env.lnk[0].corrupt_type = XS_OFFER_FRAME;
        env.lnk[0].corrupt_count = 1;
      end
      "lost_accept": begin
        env.lnk[1].corrupt_type = XS_ACCEPT_FRAME;
        env.lnk[1].corrupt_count = 1;
      end
      "late_accept": begin
        env.lnk[1].late_type = XS_ACCEPT_FRAME;
        env.lnk[1].late_us = 40.0;
        env.lnk[1].late_count = 1;
      end
      default: ;
    endcase
    band_start(0.01);
    t_cmd = $realtime;
    handover_command(0);

    if (kind == "death_armed") begin
      wait_armed(200.0, ok);
      sb.check(ok, "standby_armed", "controller 1 never sent ARMED");
      env.wait_us(5.0);
      t_death = $realtime;
      env.power_off(0);
      wait_drive(1, 50.0, ok);
      sb.check(ok, "armed_takeover", "the armed standby did not take the drive");
      sb.measure_max("death_to_armed_claim_us", (env.model.claim_rise[1] - t_death) / 1us, 1.0, "us");
      sb.measure_band("armed_claims", real'(env.model.armed_claims[1]), 1.0, 1.0, "count");
      sb.measure_max("arbitration_pulses", real'(env.model.unplanned_claims[1]), 0.0, "count");
      sb.check(env.model.claim_fall[1] < env.model.claim_rise[1], "claim_held",
               "the armed claim dropped before drive_oe");
      env.wait_us(300.0);
      first_pulse = env.pulses.first_rise_after(t_death, ch);
      if (first_pulse < 1.0e14) sb.info("death_to_first_pulse_us", (first_pulse - t_death) / 1us, "us");
      band_check("death_armed", 0.01, 1'b0);
      measure_regulation("after", 50.0);
      check_owner(1, "after");
      check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
      return;
    end

    env.wait_us(250.0);
    band_check(kind, 0.01);
    case (kind)
      "lost_offer": sb.measure_band("offers_corrupted", real'(env.lnk[0].corrupted), 1.0, 1.0, "frames");
      "lost_accept": sb.measure_band("accepts_corrupted", real'(env.lnk[1].corrupted), 1.0, 1.0, "frames");
      default: sb.measure_band("accepts_delayed", real'(env.lnk[1].delayed), 1.0, 1.0, "frames");
    endcase
    if (kind != "lost_offer") begin
      sb.check(env.tx[1].role_time[XS_ARMED] > t_cmd, "standby_armed", "controller 1 never sent ARMED");
      sb.check(env.tx[1].role_time[XS_STANDBY] > env.tx[1].role_time[XS_ARMED], "standby_disarmed",
               "controller 1 sent no STANDBY frame after ARMED");
    end
    sb.check(env.model.oe_fall[0] < t_cmd, "owner_kept_drive", "controller 0 released the drive");
    sb.measure_max("standby_claims", real'(env.model.claims[1]), 0.0, "count");
    check_owner(0, "after");
    check_xs(0, "after_ctrl0", 4, 1 << XS_OWNER);
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
  endtask

endclass

// Design-review cases: +review=armed_sync_upset or retire_before_release
class tk_xs_test_review extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "review");
  endfunction

  virtual task run();
    string kind;
    bit ok;
    realtime t_cmd;
    realtime offer_start;
    realtime release_at;
    int unsigned paths;
    longint unsigned bias_wait;
    if (!$value$plusargs("review=%s", kind)) kind = "retire_before_release";
    standard_start(kind == "retire_before_release" ? 24.0 : 12.0);
    t_cmd = $realtime;
    handover_command(0);

    if (kind == "armed_sync_upset") begin
      // One flop of one copy of the armed standby's drive-line synchronizer reads released
      while (env.tx[1].role_time[XS_ARMED] < t_cmd && $realtime - t_cmd < 200us) env.wait_cycles(4);
      sb.check(env.tx[1].role_time[XS_ARMED] >= t_cmd, "standby_armed", "controller 1 never sent ARMED");
      if (!$value$plusargs("upset_paths=%d", paths)) paths = 2;
      for (int i = 0; i < paths; i++) begin
        env.wait_us(3.0);
        env.rif[0].upset_index = i;
        env.rif[0].upset_bit = 0;
        env.rif[0].upset_req = 1'b1;
        @(posedge env.rif[0].upset_done);
        env.rif[0].upset_req = 1'b0;
        sb.check(env.rif[0].upset_ok && env.rif[0].upset_repair_cycles <= 2, $sformatf("sync_repaired_%0d", i),
                 $sformatf("repaired %0d, from cycle %0d", env.rif[0].upset_ok, env.rif[0].upset_repair_cycles));
        sb.check(env.bif.pad_claim[1] !== 1'b1 || env.bif.pad_oe[0] !== 1'b1, "no_claim_beside_owner",
                 "the armed standby claimed while the owner drives");
      end
      wait_drive(1, 200.0, ok);
      sb.check(ok, "handover_done", "the handover did not complete after the upsets");
      sb.check(env.model.claim_rise[1] >= env.model.oe_fall[0], "claim_after_release",
               "controller 1 claimed before controller 0 released");
      env.wait_us(100.0);
      check_xs(0, "after_ctrl0", 1, 1 << XS_STANDBY);
      check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
      return;
    end

    // A phase retires 5 us before the release instant, which must cancel the handover
    while (env.lnk[0].type_start[XS_OFFER_FRAME] < t_cmd && $realtime - t_cmd < 200us) env.wait_cycles(4);
    offer_start = env.lnk[0].type_start[XS_OFFER_FRAME];
    sb.check(offer_start >= t_cmd, "offer_sent", "no OFFER within 200 us");
    release_at = offer_start + XS_RELEASE_PERIODS * XS_PERIOD;
    if (offer_start >= t_cmd) begin
      while ($realtime < release_at - 5us) env.wait_cycles(1);
    end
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
    band_check("retire_before_release", 0.03, 1'b0);
    sb.check(env.model.oe_fall[0] < t_cmd, "handover_cancelled", "controller 0 released the drive");
    sb.measure_max("standby_claims", real'(env.model.claims[1]), 0.0, "count");
    check_owner(0, "after");
    check_xs(0, "after_ctrl0", 5, 1 << XS_OWNER);
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
    measure_regulation("after", 50.0);
  endtask

endclass

// Link errors: +link=ber, cut or stuck
class tk_xs_test_link extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "link");
  endfunction

  virtual task run();
    string kind;
    int unsigned ber_ppm;
    logic [31:0] faults;
    realtime start;
    if (!$value$plusargs("link=%s", kind)) kind = "ber";
    if (!$value$plusargs("ber_ppm=%d", ber_ppm)) ber_ppm = 1000;
    standard_start(12.0);
    clear_counters();
    env.wait_us(2.0);
    band_start(0.01);
    start = $realtime;
    case (kind)
      "ber": begin
        env.lnk[0].ber_ppm = ber_ppm;
        env.lnk[1].ber_ppm = ber_ppm;
        repeat (10) begin
          env.wait_us(100.0);
          check_xs(1, "ber_ctrl1");
        end
        env.lnk[0].ber_ppm = 0;
        env.lnk[1].ber_ppm = 0;
        sb.info("flips_owner_to_standby", real'(env.lnk[0].flips), "bits");
        sb.info("flips_standby_to_owner", real'(env.lnk[1].flips), "bits");
        sb.check(env.lnk[0].flips_in_frame > 0 && env.lnk[1].flips_in_frame > 0, "flips_in_frames",
                 "no flip fell into a frame");
      end
      "cut": begin
        for (int i = 0; i < 30; i++) begin
          env.lnk[0].cut_next = 1;
          if (i % 3 == 0) env.lnk[1].cut_next = 1;
          env.wait_us(20.0);
        end
        sb.measure_band("frames_cut_owner_to_standby", real'(env.lnk[0].cut), 30.0, 30.0, "frames");
        sb.measure_band("frames_cut_standby_to_owner", real'(env.lnk[1].cut), 10.0, 10.0, "frames");
      end
      default: begin
        env.lnk[0].stuck_level = 1'b0;
        env.lnk[0].stuck_en = 1'b1;
        env.wait_us(40.0);
        check_xs(1, "stuck0_ctrl1");
        env.wait_us(20.0);
        env.lnk[0].stuck_en = 1'b0;
        env.wait_us(100.0);
        check_xs(1, "between_ctrl1", -1, 1 << XS_STANDBY);
        env.lnk[0].stuck_level = 1'b1;
        env.lnk[0].stuck_en = 1'b1;
        env.wait_us(40.0);
        check_xs(1, "stuck1_ctrl1");
        env.wait_us(20.0);
        env.lnk[0].stuck_en = 1'b0;
        env.side[1].apb.read(ADDR_FAULT_STATUS, faults);
        sb.check(faults[16], "xs_link_event", $sformatf("FAULT_STATUS 0x%08h without XS_LINK", faults));
      end
    endcase
    env.wait_us(150.0);
    band_check({"link_", kind}, 0.01);
    check_counters(0, kind);
    check_counters(1, kind);
    sb.measure_max("standby_claims", real'(env.model.claims[1]), 0.0, "count");
    sb.check(env.model.oe_fall[0] < start, "owner_kept_drive", "controller 0 lost the drive");
    check_owner(0, "after");
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
  endtask

endclass

// Reset of one controller alone, and an APB read in the first cycle after it: +reset_ctrl=0 or 1
class tk_xs_test_reset extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "reset");
  endfunction

  virtual task run();
    int c;
    logic [31:0] data;
    int unsigned completed;
    realtime t_reset;
    bit ok;
    if (!$value$plusargs("reset_ctrl=%d", c)) c = 0;
    standard_start(24.0);
    if (c == 1) band_start(0.01);
    polling = 1'b0;
    env.wait_us(6.0);
    completed = env.side[c].apb.driver.completed_count;
    t_reset = $realtime;
    fork
      env.reset(c, 6);
      begin
        repeat (7) @(negedge env.rif[c].clk);
        env.side[c].apb.read(ADDR_CFG_BASE + apb_addr_t'(4 * REG_VOUT), data, 0);
      end
    join
    polling = 1'b1;
    sb.check(env.side[c].apb.driver.completed_count == completed + 1, "first_access", "not completed");
    env.wait_us(3.0);
    check_xs(c, "listening");

    if (c == 0) begin
      wait_drive(1, 100.0, ok);
      sb.check(ok, "takeover", "controller 1 did not take the drive after the owner's reset");
      if (ok) sb.measure_band("reset_to_claim_us", (env.model.claim_rise[1] - t_reset) / 1us, 6.0, 19.2, "us");
      env.wait_us(1200.0);
      measure_regulation("after_takeover", 50.0);
      check_owner(1, "after");
      check_xs(0, "after_ctrl0", -1, 1 << XS_STANDBY);
      check_xs(1, "after_ctrl1", 6, 1 << XS_OWNER);
    end else begin
      env.wait_us(150.0);
      band_check("standby_reset", 0.01);
      sb.check(env.model.oe_fall[0] < t_reset, "owner_kept_drive", "controller 0 lost the drive");
      sb.measure_max("standby_claims", real'(env.model.claims[1]), 0.0, "count");
      wait_set_valid(1, 300.0, ok);
      check_owner(0, "after");
      check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
    end
  endtask

endclass

// Upsets on the paths of TK_UPSET_PATH<n> during regulation with a standby. The controller a path
// belongs to is +upset_ctrl<n>; +upset_tmr<n> asks for XS_STATUS.tmr_count to rise by one.
class tk_xs_test_upset extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "upset");
  endfunction

  virtual task run();
    int unsigned paths;
    int unsigned bit_index;
    int unsigned ctrl;
    int unsigned repair_max;
    bit tmr;
    xs_status_t status_before;
    xs_status_t status_after;
    logic [31:0] word;
    realtime start;
    if (!$value$plusargs("upset_paths=%d", paths)) paths = 1;
    if (!$value$plusargs("upset_repair_max=%d", repair_max)) repair_max = 2;
    standard_start(12.0);
    clear_counters();
    env.wait_us(2.0);
    band_start(0.01);
    start = $realtime;
    for (int i = 0; i < paths; i++) begin
      if (!$value$plusargs($sformatf("upset_bit%0d=%%d", i), bit_index)) bit_index = 0;
      if (!$value$plusargs($sformatf("upset_ctrl%0d=%%d", i), ctrl)) ctrl = 0;
      tmr = $test$plusargs($sformatf("upset_tmr%0d", i));
      env.side[ctrl].read_xs(status_before, word);
      env.wait_us(2.0);
      env.rif[0].upset_index = i;
      env.rif[0].upset_bit = bit_index;
      env.rif[0].upset_req = 1'b1;
      @(posedge env.rif[0].upset_done);
      env.rif[0].upset_req = 1'b0;
      sb.check(env.rif[0].upset_ok, $sformatf("upset_%0d_repaired", i), "path not repaired");
      sb.measure_max($sformatf("upset_%0d_repair_cycles", i), real'(env.rif[0].upset_repair_cycles),
                     real'(repair_max), "cycles");
      env.side[ctrl].read_xs(status_after, word);
      if (tmr) sb.measure_band($sformatf("upset_%0d_tmr_count", i), real'(status_after.tmr_count),
                               real'(status_before.tmr_count + 1), real'(status_before.tmr_count + 1), "count");
      env.wait_us(5.0);
    end
    env.wait_us(50.0);
    band_check("upsets", 0.01);
    sb.check(env.model.oe_fall[0] < start, "owner_kept_drive", "controller 0 lost the drive");
    sb.measure_max("standby_claims", real'(env.model.claims[1]), 0.0, "count");
    check_owner(0, "after");
    check_xs(0, "after_ctrl0", -1, 1 << XS_OWNER);
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
  endtask

endclass

// A handover the owner must refuse: +refuse=absent (no standby) or cfg (different configuration)
class tk_xs_test_refuse extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "refuse");
  endfunction

  virtual task run();
    string kind;
    bit ok;
    real took_us;
    realtime t_cmd;
    xs_status_t s;
    logic [31:0] word;
    logic [31:0] faults;
    if (!$value$plusargs("refuse=%s", kind)) kind = "absent";
    if (kind == "absent") begin
      start_pollers();
      env.power_on(0);
      configure(0);
      wait_drive(0, 40.0, ok);
      wait_pgood(0, 1500.0, took_us);
      env.plant.set_load(12.0, 10.0);
      env.wait_us(100.0);
    end else begin
      standard_start(12.0);

      // Another interrupt mask on the standby alone changes its configuration CRC
      env.side[1].apb.write_reg(REG_IRQ_MASK, 32'h0000_7e7c);
      env.side[1].apb.commit();
      env.wait_us(150.0);
      env.side[1].read_xs(s, word);
      sb.check(s.cfg_mismatch, "cfg_mismatch_standby", $sformatf("XS_STATUS 0x%08h", word));
      env.side[1].apb.read(ADDR_FAULT_STATUS, faults);
      sb.check(faults[18], "cfg_mismatch_event", $sformatf("FAULT_STATUS 0x%08h", faults));
    end
    band_start(0.01);
    t_cmd = $realtime;
    handover_command(0);
    env.wait_us(200.0);
    band_check({"refused_", kind}, 0.01);
    sb.check(env.model.oe_fall[0] < t_cmd, "owner_kept_drive", "controller 0 released the drive");
    sb.check(env.tx[0].last_offer == null || env.tx[0].last_offer.end_time < t_cmd, "no_offer",
             "the owner sent an OFFER");
    check_owner(0, "after");
    check_xs(0, "after_ctrl0", 3, 1 << XS_OWNER);
    if (kind != "absent") check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
  endtask

endclass

// A load step between the snapshot of the last adopted set and the release
class tk_xs_test_handover_load_step extends tk_xs_test_handover;

  localparam int READS = 10;

  function new(tk_xs_env env);
    super.new(env);
    name = "handover_load_step";
  endfunction

  // Both loop words read at the same moment
  task automatic read_words(output int difference);
    logic [31:0] owner_word;
    logic [31:0] standby_word;
    fork
      env.side[0].apb.read(ADDR_LOOP_STATUS, owner_word);
      env.side[1].apb.read(ADDR_LOOP_STATUS, standby_word);
    join
    difference = int'(owner_word[11:0]) - int'(standby_word[11:0]);
    if (difference < 0) difference = -difference;
  endtask

  virtual task run();
    bit ok;
    realtime t_cmd;
    realtime release_at;
    int differences[$];
    real after_offer_us;
    bit step_after_offer;
    step_after_offer = $value$plusargs("step_after_offer_us=%f", after_offer_us);
    standard_start(12.0);
    check_xs(1, "before_ctrl1", -1, 1 << XS_STANDBY);
    check_image("before");

    // The step comes 140 us after the command, or with +step_after_offer_us
    // that long after the OFFER started
    t_cmd = $realtime;
    handover_command(0);
    fork
      begin
        if (step_after_offer) begin
          while (env.lnk[0].type_start[XS_OFFER_FRAME] <= t_cmd && $realtime - t_cmd < 300us) begin
            env.wait_cycles(1);
          end
          env.wait_us(after_offer_us);
        end else begin
          env.wait_us(140.0);
        end
        env.plant.set_load(36.0, 10.0);
      end
    join_none

    while (env.lnk[0].type_start[XS_OFFER_FRAME] <= t_cmd && $realtime - t_cmd < 300us) env.wait_us(1.0);
    sb.check(env.lnk[0].type_start[XS_OFFER_FRAME] > t_cmd, "offer_sent", "the owner sent no OFFER");
    release_at = env.lnk[0].type_start[XS_OFFER_FRAME] + XS_RELEASE_PERIODS * XS_PERIOD;
    while ($realtime < release_at - 11us) env.wait_cycles(1);
    for (int i = 0; i < READS; i++) begin
      realtime next;
      int difference;
      next = $realtime + 1us;
      read_words(difference);
      differences.push_back(difference);
      while ($realtime < next) env.wait_cycles(1);
    end
    sb.check(env.bif.pad_oe[0] === 1'b1, "reads_before_release", "the owner released before the last read");
    differences.sort();
    sb.measure_max("loop_word_difference", real'(differences[READS/2]), 24.0, "duty LSB");
    sb.info("loop_word_difference_largest", real'(differences[READS-1]), "duty LSB");

    wait_drive(1, 300.0, ok);
    sb.check(ok, "handover_done", "controller 1 did not take the drive within 300 us");
    env.wait_us(50.0);
    check_owner(1, "after");
    check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
  endtask

endclass

function automatic tk_xs_test tk_xs_make_test(string name, tk_xs_env env);
  case (name)
    "handover": begin
      tk_xs_test_handover t = new(env);
      return t;
    end
    "handover_load_step": begin
      tk_xs_test_handover_load_step t = new(env);
      return t;
    end
    "death": begin
      tk_xs_test_death t = new(env);
      return t;
    end
    "cold_twin": begin
      tk_xs_test_cold_twin t = new(env);
      return t;
    end
    "race": begin
      tk_xs_test_race t = new(env);
      return t;
    end
    "token": begin
      tk_xs_test_token t = new(env);
      return t;
    end
    "review": begin
      tk_xs_test_review t = new(env);
      return t;
    end
    "link": begin
      tk_xs_test_link t = new(env);
      return t;
    end
    "reset": begin
      tk_xs_test_reset t = new(env);
      return t;
    end
    "upset": begin
      tk_xs_test_upset t = new(env);
      return t;
    end
    "refuse": begin
      tk_xs_test_refuse t = new(env);
      return t;
    end
    "loopback": begin
      tk_xs_test_loopback t = new(env);
      return t;
    end
    "off_image": begin
      tk_xs_test_off_image t = new(env);
      return t;
    end
    "cfg_power_up": begin
      tk_xs_test_cfg_power_up t = new(env);
      return t;
    end
    "trim_mirror": begin
      tk_xs_test_trim_mirror t = new(env);
      return t;
    end
    "armed_silent": begin
      tk_xs_test_armed_silent t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
