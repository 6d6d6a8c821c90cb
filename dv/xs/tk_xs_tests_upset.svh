// Two-controller tests: upsets in the cross-strap unit and resets during a claim

// Upsets of the paths TK_UPSET_PATH<n> at one moment of the ownership protocol:
// +moment=steady, mirror, armed, handover, claim or race
class tk_xs_test_upset_moment extends tk_xs_test;

  int unsigned paths;
  int unsigned upsets_of[2];
  int unsigned claims_beside_owner;
  bit watching;

  function new(tk_xs_env env);
    super.new(env, "upset_moment");
  endfunction

  // A claim may never rise while the twin drives
  task automatic watch_claims();
    bit claim_before[2];
    watching = 1'b1;
    fork
      while (watching) begin
        env.wait_cycles(1);
        for (int c = 0; c < 2; c++) begin
          if (env.bif.pad_claim[c] === 1'b1 && !claim_before[c] && env.bif.pad_oe[1-c] === 1'b1) begin
            claims_beside_owner++;
            $display("[%0t] ctrl%0d claimed while ctrl%0d drives", $realtime, c, 1 - c);
          end
          claim_before[c] = env.bif.pad_claim[c] === 1'b1;
        end
      end
    join_none
  endtask

  function int unsigned path_ctrl(int i);
    int unsigned ctrl;
    if (!$value$plusargs($sformatf("upset_ctrl%0d=%%d", i), ctrl)) ctrl = 0;
    return ctrl;
  endfunction

  task automatic inject(int i);
    int unsigned bit_index;
    int unsigned repair_max;
    int unsigned ctrl;
    ctrl = path_ctrl(i);
    if (!$value$plusargs($sformatf("upset_bit%0d=%%d", i), bit_index)) bit_index = 0;
    if (!$value$plusargs($sformatf("upset_repair_max%0d=%%d", i), repair_max)) repair_max = ctrl == 0 ? 1 : 2;
    $display("[%0t] upset %0d in ctrl%0d, bit %0d", $realtime, i, ctrl, bit_index);

    // The helper takes a request only once it has cleared the previous done
    wait (env.rif[0].upset_done === 1'b0);
    #1ns;
    env.rif[0].upset_index = i;
    env.rif[0].upset_bit = bit_index;
    env.rif[0].upset_req = 1'b1;
    @(posedge env.rif[0].upset_done);
    env.rif[0].upset_req = 1'b0;
    sb.check(env.rif[0].upset_ok, $sformatf("upset_%0d_repaired", i), "path not repaired");
    sb.measure_max($sformatf("upset_%0d_bit%0d_repair_cycles", i, env.rif[0].upset_bit_used),
                   env.rif[0].upset_ok ? real'(env.rif[0].upset_repair_cycles) : 1.0e9, real'(repair_max),
                   "cycles");
    upsets_of[ctrl]++;
  endtask

  task automatic read_tmr(int c, output int unsigned count);
    xs_status_t s;
    logic [31:0] word;
    env.side[c].read_xs(s, word);
    count = s.tmr_count;
  endtask

  // Each controller's tmr_count must have risen by one per upset of its own
  task automatic check_tmr(int unsigned tmr_start[2], bit alive[2]);
    int unsigned after;
    for (int c = 0; c < 2; c++) begin
      if (!alive[c]) continue;
      read_tmr(c, after);
      sb.measure_band($sformatf("tmr_count_ctrl%0d", c), real'(after), real'(tmr_start[c] + upsets_of[c]),
                      real'(tmr_start[c] + upsets_of[c]), "count");
    end
  endtask

  // Part 2 of a set has just been sent, so the set is half-way through
  task automatic wait_mid_set();
    realtime start;
    start = $realtime;
    forever begin
      tk_xs_frame f;
      int unsigned n;
      n = env.tx[0].frames.size();
      env.wait_cycles(1);
      if (env.tx[0].frames.size() != n) begin
        f = env.tx[0].frames[$];
        if (f.frame_type == XS_MIRROR_FRAME && f.payload[0][3:0] == 2) return;
      end
      if ($realtime - start > 200us) begin
        sb.check(1'b0, "mid_set_seen", "no MIRROR part 2 within 200 us");
        return;
      end
    end
  endtask

  // Both controllers power up at once, and the upsets fall into their claims
  task automatic race_run();
    bit alive[2];
    int unsigned tmr_before[2];
    int unsigned winners;
    int winner;
    realtime start;
    real took_us;
    start_pollers();
    watch_claims();
    fork
      env.power_on(0);
      env.power_on(1);
    join
    start = $realtime;
    for (int c = 0; c < 2; c++) read_tmr(c, tmr_before[c]);
    fork
      configure(0);
      configure(1);
    join
    while (env.bif.pad_claim[0] !== 1'b1 && env.bif.pad_claim[1] !== 1'b1 && $realtime - start < 40us)
      env.wait_cycles(1);
    sb.check(env.bif.pad_claim != 2'b00, "claim_seen", "no claim within 40 us of the power-up");
    for (int i = 0; i < paths; i++) inject(i);
    env.wait_us(100.0);
    for (int c = 0; c < 2; c++) winners += env.model.oe_rise[c] > 0 ? 1 : 0;
    sb.measure_band("race_winners", real'(winners), 1.0, 1.0, "controllers");
    winner = env.bif.pad_oe[0] === 1'b1 ? 0 : 1;
    sb.info("race_winner", real'(winner), "id");
    check_owner(winner, "race");
    wait_pgood(winner, 1500.0, took_us);
    env.wait_us(150.0);
    check_xs(winner, "winner", -1, 1 << XS_OWNER);
    check_xs(1 - winner, "loser", -1, 1 << XS_STANDBY);
    measure_regulation("after_race", 50.0);
    alive = '{1'b1, 1'b1};
    check_tmr(tmr_before, alive);
    watching = 1'b0;
    sb.measure_max("claims_beside_owner", real'(claims_beside_owner), 0.0, "count");
  endtask

  virtual task run();
    string moment;
    bit ok;
    bit alive[2];
    int unsigned tmr_before[2];
    realtime t_cmd;
    realtime offer_start;
    realtime release_at;
    realtime t_death;
    if (!$value$plusargs("moment=%s", moment)) moment = "steady";
    if (!$value$plusargs("upset_paths=%d", paths)) paths = 1;
    $display("UPSET moment %s, %0d paths", moment, paths);
    if (moment == "race") begin
      race_run();
      return;
    end
    standard_start(12.0);
    watch_claims();
    alive = '{1'b1, 1'b1};
    if (moment == "steady" || moment == "mirror") clear_counters();
    for (int c = 0; c < 2; c++) read_tmr(c, tmr_before[c]);
    band_start(0.01);
    t_cmd = $realtime;

    case (moment)
      "steady", "mirror": begin
        for (int i = 0; i < paths; i++) begin
          if (moment == "mirror") wait_mid_set();
          else env.wait_us(5.0);
          inject(i);
        end
        env.wait_us(150.0);
        band_check(moment, 0.01);
        sb.check(env.model.oe_fall[0] < t_cmd, "owner_kept_drive", "controller 0 lost the drive");
        sb.measure_max("standby_claims", real'(env.model.claims[1]), 0.0, "count");
        check_counters(0, moment);
        check_counters(1, moment);
        check_owner(0, "after");
        check_xs(0, "after_ctrl0", -1, 1 << XS_OWNER);
        check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
      end

      "armed", "handover": begin
        handover_command(0);
        if (moment == "armed") begin
          while (env.tx[1].role_time[XS_ARMED] < t_cmd && $realtime - t_cmd < 300us) env.wait_cycles(4);
          sb.check(env.tx[1].role_time[XS_ARMED] >= t_cmd, "standby_armed", "controller 1 never sent ARMED");
          for (int i = 0; i < paths; i++) begin
            env.wait_us(2.0);
            inject(i);
          end
        end else begin
          // The last upset falls into the owner's wait in STOP after the release instant
          while (env.lnk[0].type_start[XS_OFFER_FRAME] < t_cmd && $realtime - t_cmd < 300us) env.wait_cycles(1);
          offer_start = env.lnk[0].type_start[XS_OFFER_FRAME];
          sb.check(offer_start >= t_cmd, "offer_sent", "no OFFER within 300 us");
          if (offer_start < t_cmd) check_xs(0, "no_offer_ctrl0");
          release_at = offer_start + XS_RELEASE_PERIODS * XS_PERIOD;
          for (int i = 0; i < paths; i++) begin
            realtime at;
            at = release_at + 100ns - real'(paths - 1 - i) * 2us;
            while ($realtime < at) env.wait_cycles(1);
            inject(i);
          end
        end
        wait_drive(1, 300.0, ok);
        sb.check(ok, "handover_done", "controller 1 did not take the drive after the upsets");
        sb.check(env.model.claim_rise[1] >= env.model.oe_fall[0], "claim_after_release",
                 "controller 1 claimed before controller 0 released");
        env.wait_us(200.0);
        band_check(moment, 0.01);
        sb.measure_max("unplanned_claims", real'(env.model.unplanned_claims[1]), 0.0, "count");
        check_owner(1, "after");
        check_xs(0, "after_ctrl0", 1, 1 << XS_STANDBY);
        check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
      end

      default: begin
        // The standby's arbitration after the owner died
        env.power_off(0);
        alive[0] = 1'b0;
        t_death = $realtime;
        while (env.bif.pad_claim[1] !== 1'b1 && $realtime - t_death < 40us) env.wait_cycles(1);
        sb.check(env.bif.pad_claim[1] === 1'b1, "claim_seen", "controller 1 did not claim within 40 us");
        for (int i = 0; i < paths; i++) inject(i);
        wait_drive(1, 50.0, ok);
        sb.check(ok, "takeover", "controller 1 did not take the drive after the upsets");
        if (ok) sb.measure_band("death_to_claim_us", (env.model.claim_rise[1] - t_death) / 1us, 6.0, 19.2, "us");
        sb.measure_band("claims_ctrl1", real'(env.model.claims[1]), 1.0, 1.0, "count");
        env.wait_us(1200.0);
        measure_regulation("after_takeover", 50.0);
        check_owner(1, "after");
        check_xs(1, "after_ctrl1", 6, 1 << XS_OWNER);
      end
    endcase

    check_tmr(tmr_before, alive);
    watching = 1'b0;
    sb.measure_max("claims_beside_owner", real'(claims_beside_owner), 0.0, "count");
  endtask

endclass

// Reset of a claiming controller, with an APB read set up in the cycle in which rst_n rises:
// +claim=death (the standby's arbitration after the owner died) or planned (the armed standby's claim)
class tk_xs_test_reset_claim extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "reset_claim");
  endfunction

  // The read's setup phase is driven at the falling edge at which rst_n rises
  task automatic reset_with_read(int c, int unsigned cycles);
    tk_apb_transfer tr;
    int unsigned completed;
    tr = new();
    tr.write = 1'b0;
    tr.addr = ADDR_CFG_BASE + apb_addr_t'(4 * REG_VOUT);
    tr.strb = 4'h0;
    completed = env.side[c].apb.driver.completed_count;
    fork
      env.reset(c, cycles);
      begin
        repeat (cycles) @(negedge env.rif[c].clk);
        env.side[c].apb.driver.run(tr, 0);
      end
    join
    sb.check(tr.completed, "first_access", "the read in the first cycle after reset did not complete");
    sb.measure_band("first_access_vout", real'(tr.rdata), real'(env.side[c].regs.shadow[REG_VOUT]),
                    real'(env.side[c].regs.shadow[REG_VOUT]), "");
    sb.info("first_access_wait_states", real'(tr.wait_states), "cycles");
  endtask

  virtual task run();
    string kind;
    bit ok;
    realtime t_cmd;
    realtime t_reset;
    if (!$value$plusargs("claim=%s", kind)) kind = "death";
    standard_start(12.0);
    polling = 1'b0;

    if (kind == "death") begin
      env.power_off(0);
      t_reset = $realtime;
      while (env.bif.pad_claim[1] !== 1'b1 && $realtime - t_reset < 40us) env.wait_cycles(1);
      sb.check(env.bif.pad_claim[1] === 1'b1, "claim_seen", "controller 1 is not claiming");

      // Reset in the drain after the arbitration pulse, so the pulse itself is whole
      while (env.bif.pad_claim[1] === 1'b1 && $realtime - t_reset < 40us) env.wait_cycles(1);
      t_reset = $realtime;
      reset_with_read(1, 6);
      polling = 1'b1;

      // The reset cleared the configuration, so the host starts the rail again
      configure(1);
      sb.check(env.bif.pad_oe[1] !== 1'b1, "no_drive_after_reset", "drive_oe high right after the reset");
      env.wait_us(3.0);
      check_xs(1, "listening", -1, 1 << XS_LISTEN);

      // Nobody drives, so the controller claims again once it has listened
      wait_drive(1, 60.0, ok);
      sb.check(ok, "claim_after_reset", "controller 1 did not take the drive after its reset");
      if (ok) sb.measure_band("reset_to_claim_us", (env.model.claim_rise[1] - t_reset) / 1us,
                              real'(XS_HB_TIMEOUT_US + XS_HOLDOFF_US - 1), real'(XS_HB_TIMEOUT_US + XS_HOLDOFF_US + 2),
                              "us");
      env.wait_us(1200.0);
      measure_regulation("after_takeover", 50.0);
      check_owner(1, "after");
      check_xs(1, "after_ctrl1", 6, 1 << XS_OWNER);
      return;
    end

    // The armed standby is reset as it claims, so the old owner must claim again
    band_start(0.03);
    t_cmd = $realtime;
    handover_command(0);
    while (env.model.claim_rise[1] < t_cmd && $realtime - t_cmd < 300us) env.wait_cycles(1);
    sb.check(env.model.claim_rise[1] >= t_cmd, "armed_claim_seen", "controller 1 did not claim");
    reset_with_read(1, 6);
    sb.info("drop_to_armed_claim_ns", (env.model.claim_rise[1] - env.model.oe_fall[0]) / 1ns, "ns");
    sb.info("armed_claim_held_ns", (env.model.claim_fall[1] - env.model.claim_rise[1]) / 1ns, "ns");
    polling = 1'b1;
    wait_drive(0, real'(XS_HB_TIMEOUT_US + XS_HOLDOFF_US + 2), ok);
    sb.check(ok, "old_owner_reclaims", "controller 0 did not claim again after the drop");
    if (ok) begin
      sb.info("drop_to_reclaim_claim_ns", (env.model.claim_rise[0] - env.model.oe_fall[0]) / 1ns, "ns");
      sb.info("drop_to_reclaim_oe_us", (env.model.oe_rise[0] - env.model.oe_fall[0]) / 1us, "us");
    end
    env.wait_us(200.0);
    band_check("reclaim", 0.03, 1'b0);
    measure_regulation("after_reclaim", 50.0);
    check_owner(0, "after");
    check_xs(0, "after_ctrl0", -1, 1 << XS_OWNER);
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
  endtask

endclass

// Planned handover at the largest dead time, +drop=steady (12 A) or step (a load step to 48 A just
// before the release instant). The old owner must drop in cycles 20 to L + 1 after the release
// instant, as the redundancy part's drop limit gives for the owner's fields.
class tk_xs_test_drop_limit extends tk_xs_test;

  localparam int unsigned DEAD_MAX = 15;

  function new(tk_xs_env env);
    super.new(env, "drop_limit");
  endfunction

  // On-time in counts of the old owner's pulse that starts in the release instant
  function real release_on_time(realtime release_at);
    for (int k = 0; k < env.num_ch; k++) begin
      for (int i = 0; i < env.pulses.rise[k].size(); i++) begin
        realtime since;
        since = env.pulses.rise[k][i] - release_at;
        if (env.pulses.driver[k][i] == 0 && since >= -2 * 12.5ns && since <= (DEAD_MAX + 6) * 12.5ns)
          return real'(env.pulses.duty[k][i]) / real'(1 << DUTY_FRAC_W);
      end
    end
    return -1.0;
  endfunction

  virtual task run();
    string kind;
    bit ok;
    int unsigned step_lead_ns;
    realtime t_cmd;
    realtime offer_start;
    realtime release_at;
    reg_dpwm_t dpwm;
    real on_time;
    real drop_cycles;
    bit dropped;
    if (!$value$plusargs("drop=%s", kind)) kind = "steady";
    if (!$value$plusargs("step_lead_ns=%d", step_lead_ns)) step_lead_ns = 1500;
    standard_start(12.0);

    // Both hosts write the same dead time, so the configuration CRCs stay equal
    for (int c = 0; c < 2; c++) begin
      dpwm = env.side[c].regs.get(REG_DPWM);
      dpwm.dead_time = 4'(DEAD_MAX);
      env.side[c].apb.write_reg(REG_DPWM, dpwm);
      env.side[c].apb.commit();
    end
    env.wait_us(150.0);
    measure_regulation("before", 50.0);

    t_cmd = $realtime;
    handover_command(0);
    while (env.lnk[0].type_start[XS_OFFER_FRAME] < t_cmd && $realtime - t_cmd < 200us) env.wait_cycles(1);
    offer_start = env.lnk[0].type_start[XS_OFFER_FRAME];
    sb.check(offer_start >= t_cmd, "offer_sent", "no OFFER within 200 us");
    release_at = offer_start + XS_RELEASE_PERIODS * XS_PERIOD;
    if (kind == "step") begin
      while ($realtime < release_at - step_lead_ns * 1ns) env.wait_cycles(1);
      env.plant.set_load(48.0, 1000.0);
    end
    while ($realtime < release_at + 20us) env.wait_cycles(1);

    on_time = release_on_time(release_at);
    sb.check(on_time >= 0.0, "release_pulse_found", "no pulse of controller 0 starts at the release instant");
    sb.info("release_on_time_counts", on_time, "counts");
    dropped = env.model.oe_fall[0] > t_cmd;
    sb.info("dropped", real'(dropped), "");

    // The link start of the OFFER lies within 2 cycles of the owner's count 0, so the drop
    // window and the on-time rule are judged with that margin
    if (dropped) begin
      drop_cycles = (env.model.oe_fall[0] - release_at) / 12.5ns;
      sb.info("drop_after_release_cycles", drop_cycles, "cycles");
      sb.measure_band("drop_cycle", drop_cycles, real'(XS_DROP_FIRST) - 2.0,
                      real'(env.model.drop_limit[0] + 1) + 2.0, "cycles");
      sb.measure_max("drop_gap_cycles", (env.model.oe_rise[1] - env.model.oe_fall[0]) / 12.5ns,
                     real'(XS_DROP_GAP_MAX) + 1.0, "cycles");
      sb.check(DEAD_MAX + on_time + 1.0 <= real'(env.model.drop_limit[0] + 1) + 2.0, "drop_allowed",
               $sformatf("dropped with an on-time of %.1f counts at the release instant", on_time));
      env.wait_us(200.0);
      check_owner(1, "after");
      check_xs(0, "after_ctrl0", 1, 1 << XS_STANDBY);
      check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
    end else begin
      sb.check(DEAD_MAX + on_time + 1.0 >= real'(env.model.drop_limit[0] + 1) - 2.0, "cancel_allowed",
               $sformatf("cancelled with an on-time of %.1f counts at the release instant", on_time));
      sb.measure_max("standby_claims", real'(env.model.claims[1]), 0.0, "count");
      env.wait_us(200.0);
      check_owner(0, "after");
      check_xs(0, "after_ctrl0", 5, 1 << XS_OWNER);
      check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
    end
    if (kind == "steady") sb.check(dropped, "steady_handover", "the handover in steady state did not complete");
    if (kind == "step") sb.check(dropped, "step_handover", "the handover after the load step did not complete");
    measure_regulation("after", 50.0);
  endtask

endclass

// Upsets of one copy of the claimer's voted ownership state in the cycle before its takeover
// strobe and in the strobe's cycle, in an unplanned takeover of an image with a retired phase:
// +strobe_copy=0, 1 or 2 and +strobe_state_bit=0 to 3
class tk_xs_test_strobe_upset extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "strobe_upset");
  endfunction

  task automatic read_tmr(int c, output int unsigned count);
    xs_status_t s;
    logic [31:0] word;
    env.side[c].read_xs(s, word);
    count = s.tmr_count;
  endtask

  virtual task run();
    bit ok;
    int unsigned copy;
    int unsigned state_bit;
    int unsigned tmr_before;
    int unsigned tmr_after;
    int unsigned retired;
    longint unsigned bias_wait;
    logic [31:0] roles;
    realtime t_death;
    if (!$value$plusargs("strobe_copy=%d", copy)) copy = 0;
    if (!$value$plusargs("strobe_state_bit=%d", state_bit)) state_bit = 0;
    standard_start(24.0);

    // Phase 2 retires on the owner, and the next set carries it to the standby
    env.stages.inject(2, STAGE_FAULT_READY_LOST);
    bias_wait = 0;
    while (env.bif.pin_bias_en[2] === 1'b1 && bias_wait < 100) begin
      env.wait_cycles(1);
      bias_wait++;
    end
    env.retired[2] = 1'b1;
    env.wait_us(140.0);
    read_tmr(1, tmr_before);

    env.bif.strobe_upset_copy = copy;
    env.bif.strobe_upset_bit = state_bit;
    env.bif.strobe_upset_req = 1'b1;
    t_death = $realtime;
    env.power_off(0);
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    while (!env.bif.strobe_upset_done && $realtime - t_death < 300us) env.wait_cycles(1);
    sb.check(env.bif.strobe_upset_done, "strobe_seen", "no takeover strobe within 300 us of the death");
    sb.measure_band("strobe_upset_cycles", real'(env.bif.strobe_upsets), 2.0, 2.0, "cycles");
    sb.measure_max("strobe_upset_repair_cycles",
                   env.bif.strobe_repair_cycles == 0 ? 1.0e9 : real'(env.bif.strobe_repair_cycles), 1.0,
                   "cycles");
    sb.measure_band("claims_ctrl1", real'(env.model.claims[1]), 1.0, 1.0, "count");

    env.wait_us(1200.0);
    env.side[1].apb.read(ADDR_ROLES, roles);
    for (int k = 0; k < env.num_ch; k++) if (roles[4*k+:3] == 3'd6) retired++;
    sb.measure_band("retired_after_takeover", real'(retired), 1.0, 1.0, "channels");
    sb.check(roles[4*2+:3] == 3'd6, "channel2_retired", $sformatf("ROLES 0x%08h", roles));
    measure_regulation("after_takeover", 50.0);
    check_owner(1, "after");
    check_xs(1, "after_ctrl1", 6, 1 << XS_OWNER);
    read_tmr(1, tmr_after);
    sb.measure_band("tmr_count_ctrl1", real'(tmr_after), real'(tmr_before + 1), real'(tmr_before + 1), "count");
  endtask

endclass

// Upsets on the armed standby's planned-claim path at the claim, in a planned handover at 12 A:
// +claim_upset=strobe (one copy of the ownership state around the takeover strobe), takeover (one
// copy of the registered strobe), hold (one copy of the first-drive hold), due (one copy of a channel's due
// start while the claim is pending), align (one copy of the alignment and master counts) or
// takeover_late (one copy of the registered strobe set once in the new owner's drive), and
// +upset_copy=0 to 2. One controller drives throughout and every pulse keeps the on and off bounds.
class tk_xs_test_planned_claim_upset extends tk_xs_test;

  int unsigned both_drive_cycles;
  bit watching;

  function new(tk_xs_env env);
    super.new(env, "planned_claim_upset");
  endfunction

  task automatic read_tmr(int c, output int unsigned count);
    xs_status_t s;
    logic [31:0] word;
    env.side[c].read_xs(s, word);
    count = s.tmr_count;
  endtask

  task automatic watch_owners();
    watching = 1'b1;
    fork
      while (watching) begin
        env.wait_cycles(1);
        if (env.bif.pad_oe[0] === 1'b1 && env.bif.pad_oe[1] === 1'b1) both_drive_cycles++;
      end
    join_none
  endtask

  // High-side widths within the minimum on-time and on_max, off-times at least min_off and
  // below one and a half periods, over the pulses that start in the window. A lost pulse leaves
  // an off-time of about two periods, a pulse that comes late within the drive gap much less.
  function void check_pulses(realtime from, realtime till, reg_dpwm_t dpwm);
    int unsigned period;
    int unsigned min_off;
    int on_max;
    real width_min;
    real width_max;
    real off_min;
    real off_max;
    int unsigned counted;
    period = dpwm.period < 96 ? 96 : dpwm.period;
    min_off = dpwm.min_off < dpwm.dead_time ? dpwm.dead_time : dpwm.min_off;
    on_max = int'(period) - 2 * int'(dpwm.dead_time) - int'(min_off) - 2;
    width_min = 1.0e9;
    width_max = 0.0;
    off_min = 1.0e9;
    off_max = 0.0;
    for (int k = 0; k < env.num_ch; k++) begin
      for (int i = 0; i < env.pulses.rise[k].size(); i++) begin
        real w;
        if (env.pulses.rise[k][i] < from || env.pulses.rise[k][i] > till) continue;
        if (env.pulses.width[k][i] < 0.0) continue;
        w = env.pulses.width[k][i] / 12.5ns;
        counted++;
        if (w < width_min) width_min = w;
        if (w > width_max) width_max = w;
        if (i + 1 < env.pulses.rise[k].size()) begin
          real off;
          off = (env.pulses.rise[k][i+1] - env.pulses.rise[k][i] - env.pulses.width[k][i]) / 12.5ns;
          if (off < off_min) off_min = off;
          if (off > off_max) off_max = off;
        end
      end
    end
    sb.check(counted > 0, "pulses_seen", "no pulse in the window around the claim");
    sb.measure_band("pulse_width_counts", width_min, real'(dpwm.min_on) - 1.0, real'(on_max) + 1.0, "counts");
    sb.measure_band("pulse_width_max_counts", width_max, real'(dpwm.min_on) - 1.0, real'(on_max) + 1.0, "counts");
    sb.measure_band("pulse_off_min_counts", off_min, real'(min_off) - 1.0, 1.5 * real'(period), "counts");
    sb.measure_band("pulse_off_max_counts", off_max, real'(min_off) - 1.0, 1.5 * real'(period), "counts");
  endfunction

  virtual task run();
    string kind;
    int unsigned copy;
    bit ok;
    int unsigned tmr_before;
    int unsigned tmr_after;
    realtime t_cmd;
    realtime release_at;
    reg_dpwm_t dpwm;
    if (!$value$plusargs("claim_upset=%s", kind)) kind = "strobe";
    if (!$value$plusargs("upset_copy=%d", copy)) copy = 0;
    standard_start(12.0);
    watch_owners();
    dpwm = env.side[1].regs.get(REG_DPWM);
    read_tmr(1, tmr_before);

    case (kind)
      "strobe": begin
        env.bif.strobe_upset_copy = copy;
        env.bif.strobe_upset_bit = 0;
        env.bif.strobe_upset_req = 1'b1;
      end
      "takeover": env.bif.claim_upset_kind = 1;
      "hold": env.bif.claim_upset_kind = 2;
      "due": env.bif.claim_upset_kind = 3;
      "align": env.bif.claim_upset_kind = 4;
      "takeover_late": env.bif.claim_upset_kind = 5;
      default: sb.check(1'b0, "claim_upset_kind", {"unknown kind ", kind});
    endcase
    if (kind != "strobe") begin
      env.bif.claim_upset_copy = copy;
      env.bif.claim_upset_req = 1'b1;
    end

    t_cmd = $realtime;
    handover_command(0);
    wait_drive(1, 400.0, ok);
    sb.check(ok, "handover_done", "controller 1 did not take the drive");
    release_at = env.model.oe_fall[0];
    env.wait_us(30.0);
    if (kind == "strobe") begin
      sb.check(env.bif.strobe_upset_done, "upset_done", "no takeover strobe seen");
      sb.measure_band("claim_upsets", real'(env.bif.strobe_upsets), 2.0, 2.0, "upsets");
    end else begin
      sb.check(env.bif.claim_upset_done, "upset_done", "the claim passed without the upsets");
      sb.measure_min("claim_upsets", real'(env.bif.claim_upsets), 1.0, "upsets");
    end
    sb.check(env.model.claim_rise[1] >= env.model.oe_fall[0], "claim_after_release",
             "controller 1 claimed before controller 0 released");
    sb.measure_max("both_drive_cycles", real'(both_drive_cycles), 0.0, "cycles");
    sb.measure_max("unplanned_claims", real'(env.model.unplanned_claims[1]), 0.0, "count");
    sb.measure_max("reclaims_ctrl0", real'(env.model.reclaims[0]), 0.0, "count");
    check_pulses(release_at - 10us, release_at + 20us, dpwm);
    if (kind == "takeover_late") begin
      logic [31:0] errors;
      logic [31:0] counts;
      read_counters(1, errors, counts);
      sb.measure_band("takeovers_ctrl1", real'(counts[31:24]), 1.0, 1.0, "count");
    end

    env.wait_us(150.0);
    watching = 1'b0;
    check_owner(1, "after");
    check_xs(0, "after_ctrl0", 1, 1 << XS_STANDBY);
    check_xs(1, "after_ctrl1", 2, 1 << XS_OWNER);
    measure_regulation("after_claim", 50.0);
    read_tmr(1, tmr_after);
    if (kind == "strobe")
      sb.measure_band("tmr_count_ctrl1", real'(tmr_after), real'(tmr_before + 1), real'(tmr_before + 1), "count");
    else
      sb.measure_band("tmr_count_ctrl1", real'(tmr_after), real'(tmr_before + env.bif.claim_upsets_voted),
                      real'(tmr_before + env.bif.claim_upsets_voted), "count");
  endtask

endclass

function automatic tk_xs_test tk_xs_make_upset_test(string name, tk_xs_env env);
  case (name)
    "upset_moment": begin
      tk_xs_test_upset_moment t = new(env);
      return t;
    end
    "reset_claim": begin
      tk_xs_test_reset_claim t = new(env);
      return t;
    end
    "drop_limit": begin
      tk_xs_test_drop_limit t = new(env);
      return t;
    end
    "strobe_upset": begin
      tk_xs_test_strobe_upset t = new(env);
      return t;
    end
    "planned_claim_upset": begin
      tk_xs_test_planned_claim_upset t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
