// Two-controller tests: common steps

class tk_xs_test;

  tk_xs_env env;
  tk_scoreboard sb;
  string name;
  real target_v = 0.8;
  int unsigned active_count;
  int unsigned hiccup_delay_us;
  bit polling = 1'b1;
  realtime takeover_at;

  function new(tk_xs_env env, string name);
    reg_phase_t phase;
    this.env = env;
    this.sb = env.sb;
    this.name = name;
    phase = env.side[0].regs.get(REG_PHASE);
    active_count = phase.active_count;
    if (!$value$plusargs("hiccup_delay_us=%d", hiccup_delay_us)) hiccup_delay_us = 0;
  endfunction

  virtual task run();
  endtask

  function real band_mv(real fraction);
    return target_v * fraction * 1000.0;
  endfunction

  function real now_us();
    return $realtime / 1us;
  endfunction

  // Both hosts write the same configuration, so the configuration CRCs match
  task configure(int c);
    tk_xs_side s;
    reg_ctrl_t ctrl;
    reg_vout_t vout;
    reg_word_t hiccup;
    int unsigned ramp_div;
    s = env.side[c];
    ramp_div = active_count >= 6 ? 10 : (60 + active_count - 1) / active_count;
    s.apb.write_reg(REG_RAMP, 32'(ramp_div));
    if (hiccup_delay_us > 0) begin
      hiccup = s.regs.get(REG_HICCUP);
      hiccup[15:0] = 16'(hiccup_delay_us);
      s.apb.write_reg(REG_HICCUP, hiccup);
    end
    ctrl = s.regs.get(REG_CTRL);
    ctrl.sw_en = 1'b1;
    s.apb.write_reg(REG_CTRL, ctrl);
    vout = s.regs.get(REG_VOUT);
    target_v = real'(vout.target_mv) / 1000.0;
    s.apb.commit();
    s.regs.rail_running = 1'b1;
  endtask

  // ROLES of every running controller, for the checker's retired rule
  int unsigned takeovers_seen[2];

  task automatic role_poller(int c);
    logic [31:0] roles;
    int unsigned takeovers;
    forever begin
      env.wait_us(5.0);
      if (!polling || !env.side[c].powered || env.rif[c].rst_n !== 1'b1) continue;
      takeovers = takeovers_seen[c];
      env.side[c].apb.read(ADDR_ROLES, roles);
      if (!env.side[c].powered || env.rif[c].rst_n !== 1'b1 || takeovers_seen[c] != takeovers) continue;
      for (int k = 0; k < env.num_ch; k++) env.bif.retired_read[c][k] = roles[4*k+:3] == 3'd6;
    end
  endtask

  // A new owner takes its roles from the adopted image and its sticky retired mask, so a ROLES
  // value read before drive_oe rose is stale. Until the next poll after the takeover the checker
  // uses the predicted sticky mask, with the image's RETIRED channels when the image is valid. At a
  // drop the controller keeps its own retired channels as its sticky mask, which the last poll gives.
  task automatic takeover_watch(int c);
    bit oe_before;
    bit image_before;
    logic [7:0] sticky_before;
    forever begin
      env.wait_cycles(1);
      if (env.bif.pad_oe[c] === 1'b1 && !oe_before) begin
        takeovers_seen[c]++;
        for (int k = 0; k < env.num_ch; k++)
          env.bif.retired_read[c][k] = sticky_before[k] ||
              (image_before && env.rx[c].image_role(k) == 3'd6);
      end
      if (env.bif.pad_oe[c] !== 1'b1 && oe_before && env.side[c].powered && env.rif[c].rst_n === 1'b1)
        for (int k = 0; k < env.num_ch; k++) env.rx[c].sticky[k] = env.bif.retired_read[c][k];
      oe_before = env.bif.pad_oe[c] === 1'b1;
      if (!oe_before) begin
        image_before = env.rx[c].set_valid_known && env.rx[c].set_valid;
        sticky_before = env.rx[c].sticky;
      end
    end
  endtask

  task start_pollers();
    fork
      role_poller(0);
      role_poller(1);
      takeover_watch(0);
      takeover_watch(1);
    join_none
  endtask

  // Re-detection bound of a stuck or open phase that a new or restarted owner wakes (redundancy
  // part, Reset)
  function automatic int unsigned redetect_periods(bit open);
    reg_detect_time_t detect_time;
    int unsigned n;
    detect_time = env.side[0].regs.get(REG_DETECT_TIME);
    n = open ? detect_time.open_periods : detect_time.stuck_periods;
    return n == 0 ? 1 : n;
  endfunction

  function automatic int unsigned dpwm_period(int c);
    return xs_period(env.side[c].regs.get(REG_DPWM));
  endfunction

  function automatic int unsigned redetect_bound_cycles(int c, bit open);
    return (redetect_periods(open) + 2) * dpwm_period(c) + xs_on_max(env.side[c].regs.get(REG_DPWM)) + 2;
  endfunction

  // The latest event before which the count cannot start, from the first pulse, the end of
  // diode emulation, the channel becoming ACTIVE and, for an open phase, a period whose other
  // phases were not loaded or in which the channel's duty word fell below open_duty. Events later
  // than n periods and four cycles before the retirement cannot have started the deciding count
  // and are left out.
  function automatic realtime redetect_start(int c, int k, realtime first_pulse, realtime retired_at, bit open,
                                             output int unsigned overridden, output int unsigned cause);
    realtime start;
    realtime latest;
    start = first_pulse;
    cause = 0;
    latest = retired_at - real'(redetect_periods(open) * dpwm_period(c) + 4) * 12.5ns;
    for (int i = 0; i < env.bif.diode_end_at[c].size(); i++) begin
      realtime t = env.bif.diode_end_at[c][i];
      if (t > start && t <= latest) begin
        start = t;
        cause = 1;
      end
    end
    for (int i = 0; i < env.bif.active_from[c][k].size(); i++) begin
      realtime t = env.bif.active_from[c][k][i];
      if (t > start && t <= latest) begin
        start = t;
        cause = 2;
      end
    end
    if (open) begin
      for (int i = 0; i < env.bif.tick_at[c].size(); i++) begin
        realtime t = env.bif.tick_at[c][i];
        if (t > start && t <= latest && (env.bif.tick_unloaded[c][i][k] || env.bif.tick_low_duty[c][i][k])) begin
          start = t;
          cause = env.bif.tick_unloaded[c][i][k] ? 3 : 4;
        end
      end
    end
    overridden = 0;
    for (int i = 0; i < env.bif.tick_at[c].size(); i++)
    if (env.bif.tick_override[c][i] && env.bif.tick_at[c][i] > start && env.bif.tick_at[c][i] <= retired_at)
      overridden++;
    return start;
  endfunction

  // A sensor stuck within open_band is found by the open detector
  function automatic bit found_as_open(stage_fault_e kind, int frozen);
    reg_detect_t detect;
    detect = env.side[0].regs.get(REG_DETECT);
    if (kind == STAGE_FAULT_OPEN) return 1'b1;
    return kind == STAGE_FAULT_STUCK_SENSOR && (frozen < 0 ? -frozen : frozen) <= int'(detect.open_band);
  endfunction

  // Judges the retirement of a woken stuck or open phase against the bound, in cycles from S. The
  // start event is 0 for the first pulse, 1 for the end of diode emulation, 2 for the channel
  // becoming ACTIVE, 3 for a period whose other phases were not loaded and 4 for one with the duty
  // word below open_duty.
  function automatic void check_redetect(string name, int c, int k, realtime first_pulse, realtime retired_at,
                                         bit open);
    realtime start;
    int unsigned overridden;
    int unsigned cause;
    start = redetect_start(c, k, first_pulse, retired_at, open, overridden, cause);
    sb.info({name, "_start_event"}, real'(cause), "");
    sb.info({name, "_from_first_pulse_cycles"}, (retired_at - first_pulse) / 12.5ns, "cycles");
    sb.info({name, "_start_after_first_pulse_cycles"}, (start - first_pulse) / 12.5ns, "cycles");
    sb.info({name, "_overridden_periods"}, real'(overridden), "periods");
    sb.measure_max({name, "_cycles"}, (retired_at - start) / 12.5ns,
                   real'(redetect_bound_cycles(c, open) + overridden * dpwm_period(c)), "cycles");
  endfunction

  task automatic wait_drive(int c, real timeout_us, output bit ok);
    realtime start;
    start = $realtime;
    while (env.bif.pad_oe[c] !== 1'b1 && $realtime - start < timeout_us * 1us) env.wait_cycles(1);
    ok = env.bif.pad_oe[c] === 1'b1;
  endtask

  task automatic wait_pgood(int c, real timeout_us, output real took_us);
    realtime start;
    start = $realtime;
    while (env.rif[c].pgood !== 1'b1 && $realtime - start < timeout_us * 1us) env.wait_cycles(1);
    took_us = ($realtime - start) / 1us;
    sb.check(env.rif[c].pgood === 1'b1, $sformatf("pgood_ctrl%0d", c),
             $sformatf("no power-good within %.0f us", timeout_us));
  endtask

  task automatic wait_set_valid(int c, real timeout_us, output bit ok);
    xs_status_t s;
    logic [31:0] word;
    realtime start;
    start = $realtime;
    do begin
      env.wait_us(2.0);
      env.side[c].read_xs(s, word);
    end while (!s.set_valid && $realtime - start < timeout_us * 1us);
    ok = s.set_valid;
    sb.check(ok, $sformatf("set_valid_ctrl%0d", c), $sformatf("no adopted set within %.0f us", timeout_us));
  endtask

  // Controller 0 powers up alone and takes the drive, controller 1 follows and must stay standby
  task automatic standard_start(real load_a, real second_after_us = 60.0);
    bit ok;
    real took_us;
    start_pollers();
    env.ref_checking = 1'b1;
    env.power_on(0);
    configure(0);
    wait_drive(0, 40.0, ok);
    sb.check(ok, "first_owner", "controller 0 alone did not take the drive within 40 us");
    env.wait_us(second_after_us);
    env.power_on(1);
    configure(1);
    wait_pgood(0, 1500.0, took_us);
    sb.info("startup_to_pgood_us", took_us, "us");
    env.plant.set_load(load_a, 10.0);
    env.wait_us(load_a > 0.0 ? 150.0 : 50.0);
    wait_set_valid(1, 300.0, ok);
  endtask

  // XS_STATUS against the reference model and the frames the controller received
  task automatic check_xs(int c, string label, int expect_result = -1, int unsigned expect_roles = 0);
    xs_status_t s;
    logic [31:0] word;
    int unsigned allowed;
    realtime t;
    bit oe_before;
    tk_xs_decoder rx;
    rx = env.rx[c];
    oe_before = env.bif.pad_oe[c] === 1'b1;
    t = $realtime;
    env.side[c].read_xs(s, word);
    $display("[%0t] XS_STATUS ctrl%0d %s: 0x%08h owner %0d role %0d peer_alive %0d peer_role %0d set_valid %0d result %0d",
             $realtime, c, label, word, s.owner, s.role, s.peer_alive, s.peer_role, s.set_valid,
             s.handover_result);
    if (oe_before == (env.bif.pad_oe[c] === 1'b1))
      sb.check(s.owner == oe_before, {label, "_owner"}, $sformatf("owner %0d, drive_oe %0d", s.owner, oe_before));
    sb.check(s.ctrl_id == c[0], {label, "_ctrl_id"}, $sformatf("ctrl_id %0d", s.ctrl_id));
    allowed = expect_roles != 0 ? expect_roles : env.model.allowed_roles(c, t);
    if (allowed != 0)
      sb.check(allowed[s.role], {label, "_role"}, $sformatf("role %0d, allowed mask 0x%02h", s.role, allowed));
    if (!oe_before && rx.set_valid_known && rx.heard_owner && t - rx.last_adopt_time > 2us &&
        $realtime - rx.last_adopt_time > 2us && !rx.ages_between(t - 2us, $realtime + 2us))
      sb.check(s.set_valid == rx.set_valid, {label, "_set_valid"}, $sformatf(
               "set_valid %0d, the frames received give %0d", s.set_valid, rx.set_valid));
    if (t - rx.last_frame_time < (XS_HB_TIMEOUT_US - 2) * 1us)
      sb.check(s.peer_alive, {label, "_peer_alive"}, "a valid frame arrived within the timeout");
    else if (t - rx.last_frame_time > (XS_HB_TIMEOUT_US + 2) * 1us &&
             t - env.model.release_time[c] > (XS_HB_TIMEOUT_US + 2) * 1us)
      sb.check(!s.peer_alive, {label, "_peer_dead"}, "no valid frame within the timeout");
    if (rx.last_role >= 0 && t - rx.last_frame_time > 1us && $realtime - rx.last_frame_time > 1us)
      sb.check(s.peer_role == rx.last_role, {label, "_peer_role"}, $sformatf(
               "peer_role %0d, last frame %0d", s.peer_role, rx.last_role));
    if (expect_result >= 0)
      sb.check(s.handover_result == expect_result, {label, "_result"}, $sformatf(
               "handover_result %0d, expected %0d", s.handover_result, expect_result));
  endtask

  // Exactly one controller drives, and it is the expected one
  function void check_owner(int c, string label);
    sb.check(env.bif.pad_oe[c] === 1'b1 && env.bif.pad_oe[1-c] !== 1'b1, {label, "_owner_pins"},
             $sformatf("drive_oe %b, expected controller %0d alone", env.bif.pad_oe, c));
  endfunction

  // Vout inside a band over a window that runs while the body waits
  function void band_start(real fraction);
    env.vmon.start(env.cycle, target_v - band_mv(fraction) / 1000.0, target_v + band_mv(fraction) / 1000.0,
                   env.plant.vout_v);
  endfunction

  function void band_check(string label, real fraction, bit as_limit = 1'b1);
    real low;
    real high;
    low = target_v * 1000.0 - band_mv(fraction);
    high = target_v * 1000.0 + band_mv(fraction);
    if (as_limit) begin
      sb.measure_band({label, "_min_mv"}, env.vmon.window_min_v * 1000.0, low, high, "mV");
      sb.measure_band({label, "_max_mv"}, env.vmon.window_max_v * 1000.0, low, high, "mV");
    end else begin
      sb.info({label, "_min_mv"}, env.vmon.window_min_v * 1000.0, "mV");
      sb.info({label, "_max_mv"}, env.vmon.window_max_v * 1000.0, "mV");
    end
  endfunction

  task measure_regulation(string label, real window_us);
    band_start(0.01);
    env.wait_us(window_us);
    band_check(label, 0.01);
  endtask

  task automatic handover_command(int c);
    env.model.host_handover(c, xs_drop_limit(env.side[c].regs.get(REG_DPWM)));
    env.side[c].command(CMD_HANDOVER);
  endtask

  // Raw cross-strap counters, which the register model does not know yet
  task automatic read_counters(int c, output logic [31:0] errors, output logic [31:0] counts);
    bit ok;
    env.side[c].read_raw(ADDR_XS_ERRORS, errors, ok);
    sb.check(ok, $sformatf("xs_errors_read_ctrl%0d", c), "XS_ERRORS read failed or answered PSLVERR");
    env.side[c].read_raw(ADDR_XS_COUNTS, counts, ok);
    sb.check(ok, $sformatf("xs_counts_read_ctrl%0d", c), "XS_COUNTS read failed or answered PSLVERR");
  endtask

  // Counters are cleared and read just after a frame has arrived, so that no frame ends while the
  // receiver model and the controller disagree by the synchronizer's few cycles about its arrival
  task automatic after_frame(int c);
    int unsigned good;
    realtime start;
    good = env.rx[c].good;
    start = $realtime;
    while (env.rx[c].good == good && $realtime - start < 30us) env.wait_cycles(1);
    env.wait_cycles(16);
  endtask

  task clear_counters();
    for (int c = 0; c < 2; c++) begin
      after_frame(c);
      env.side[c].command(CMD_CLEAR_COUNTERS);
      env.rx[c].clear_counts();
    end
  endtask

  // Every frame the receiver model dropped must be counted, and every good frame and adopted set
  task automatic check_counters(int c, string label);
    logic [31:0] errors;
    logic [31:0] counts;
    tk_xs_decoder rx;
    int unsigned low;
    int unsigned high;
    rx = env.rx[c];
    after_frame(c);
    read_counters(c, errors, counts);
    $display("XS_ERRORS ctrl%0d 0x%08h XS_COUNTS 0x%08h; model: good %0d crc %0d framing %0d cut %0d header %0d role %0d stray %0d outside %0d sets %0d",
             c, errors, counts, rx.good, rx.crc_errors, rx.framing_errors, rx.cut_frames,
             rx.header_errors, rx.role_errors, rx.stray_bytes, rx.framing_outside, rx.sets_adopted);
    sb.measure_band($sformatf("%s_good_frames_ctrl%0d", label, c), real'(counts[15:0]), real'(rx.good),
                    real'(rx.good), "frames");
    sb.measure_band($sformatf("%s_sets_adopted_ctrl%0d", label, c), real'(counts[23:16]),
                    real'(rx.sets_adopted), real'(rx.sets_adopted), "sets");
    low = rx.framing_errors + rx.cut_frames;
    high = low + rx.framing_outside;
    sb.measure_band($sformatf("%s_framing_cut_ctrl%0d", label, c), real'(errors[15:8]), real'(low),
                    real'(high), "frames");
    low = rx.crc_errors + rx.header_errors;
    high = low + rx.role_errors;
    sb.measure_band($sformatf("%s_crc_and_header_ctrl%0d", label, c), real'(errors[7:0]) + real'(errors[23:16]),
                    real'(low), real'(high), "frames");
    sb.measure_band($sformatf("%s_stray_ctrl%0d", label, c), real'(errors[31:24]), real'(rx.stray_bytes),
                    real'(rx.stray_bytes + rx.framing_outside), "bytes");
    sb.measure_max($sformatf("%s_takeovers_ctrl%0d", label, c), real'(counts[31:24]), 0.0, "count");
  endtask

  // Checker counts and the per-cycle rules, at the end of every test
  task final_checks();
    sb.measure_max("one_driver_contention", real'(env.bif.contention), 0.0, "count");
    sb.measure_max("pin_driven_by_both", real'(env.bif.double_driven), 0.0, "cycles");
    sb.measure_max("driven_without_bias", real'(env.bif.no_bias), 0.0, "cycles");
    sb.measure_max("driven_without_ready", real'(env.bif.no_ready), 0.0, "count");
    sb.measure_max("driven_while_retired", real'(env.bif.retired_driven), 0.0, "cycles");
    sb.measure_max("driven_while_role_retired", real'(env.bif.role_retired_driven), 0.0, "cycles");
    sb.measure_max("pulse_below_min_on", real'(env.bif.runt_on), 0.0, "count");
    sb.measure_max("gap_below_min_off", real'(env.bif.runt_off), 0.0, "count");
    sb.info("pulses_cut_by_release", real'(env.bif.cut_pulses), "count");
    sb.measure_max("pgood_without_drive_ctrl0", real'(env.pgood_without_drive[0]), 0.0, "count");
    sb.measure_max("pgood_without_drive_ctrl1", real'(env.pgood_without_drive[1]), 0.0, "count");
    sb.measure_max("retired_channel_driven", real'(env.retired_violations), 0.0, "cycles");
    if (env.status_frames_checked[0] + env.status_frames_checked[1] > 0) begin
      sb.measure_max("status_frames_wrong_set", real'(env.status_frame_mismatch[0] + env.status_frame_mismatch[1]),
                     0.0, "frames");
    end
    if (env.ref_checked_cycles[0] + env.ref_checked_cycles[1] > 0) begin
      sb.measure_max("standby_reference_mismatch", real'(env.ref_mismatch_cycles[0] + env.ref_mismatch_cycles[1]),
                     0.0, "cycles");
    end
  endtask

endclass
