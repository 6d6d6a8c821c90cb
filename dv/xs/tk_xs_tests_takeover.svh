// Unplanned takeover cases beyond the plain death in regulation

// The owner's rail is off when it dies, so its image has no powered phase,
// while the standby's own rail request is still up
class tk_xs_test_off_image extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "off_image");
  endfunction

  virtual task run();
    bit ok;
    real took_us;
    reg_ctrl_t ctrl;
    logic [31:0] roles;
    int powered;
    standard_start(2.0);

    // Host 0 alone stops its rail, and the mirror carries the OFF roles
    ctrl = env.side[0].regs.get(REG_CTRL);
    ctrl.sw_en = 1'b0;
    env.side[0].apb.write_reg(REG_CTRL, ctrl);
    env.side[0].apb.commit();
    env.side[0].regs.rail_running = 1'b0;
    env.wait_us(600.0);
    env.side[0].apb.read(ADDR_ROLES, roles);
    powered = 0;
    for (int k = 0; k < env.num_ch; k++) if (roles[4*k+:3] inside {3'd2, 3'd3, 3'd4, 3'd5}) powered++;
    sb.measure_max("owner_powered_phases_before_death", real'(powered), 0.0, "channels");

    env.power_off(0);
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    takeover_at = $realtime;
    if (ok) begin
      wait_pgood(1, 1500.0, took_us);
      sb.info("takeover_to_pgood_us", took_us, "us");
      measure_regulation("after_takeover", 50.0);
      check_owner(1, "after");
    end
  endtask

endclass

// Both controllers power up with the same configuration, so neither may see a
// configuration mismatch, not even before its scrub engine has a CRC
class tk_xs_test_cfg_power_up extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "cfg_power_up");
  endfunction

  virtual task run();
    xs_status_t s;
    logic [31:0] word;
    logic [31:0] faults;
    standard_start(1.0);
    env.wait_us(200.0);
    for (int c = 0; c < 2; c++) begin
      env.side[c].read_xs(s, word);
      sb.check(!s.cfg_mismatch, $sformatf("no_cfg_mismatch_ctrl%0d", c), $sformatf("XS_STATUS 0x%08h", word));
      env.side[c].apb.read(ADDR_FAULT_STATUS, faults);
      sb.check(!faults[18], $sformatf("no_cfg_mismatch_event_ctrl%0d", c),
               $sformatf("FAULT_STATUS 0x%08h", faults));
    end
    check_owner(0, "after");
  endtask

endclass

// Every phase switches and the last one has a third of the others' resistance,
// so its trim stands well off zero. Each image that the standby adopts must
// carry the owner's trims, and after the owner dies the new owner starts from
// the trims of that image.
class tk_xs_test_trim_mirror extends tk_xs_test;

  typedef int trims_t[MAX_CH];

  // Owner trims of the last 400 us, one entry a microsecond. A set leaves the
  // snapshot well inside that span before its last part arrives.
  localparam int unsigned HISTORY_US = 400;
  trims_t history[$];
  bit watching;
  int unsigned sets_checked;
  int unsigned trim_mismatches;

  function new(tk_xs_env env);
    super.new(env, "trim_mirror");
  endfunction

  task automatic all_phases(int c);
    reg_phase_t phase;
    phase = env.side[c].regs.get(REG_PHASE);
    phase.active_count = 4'(env.num_ch);
    phase.spare_count = 2'd0;
    env.side[c].apb.write_reg(REG_PHASE, phase);
    active_count = env.num_ch;
  endtask

  task automatic record_owner();
    trims_t now;
    forever begin
      env.wait_us(1.0);
      for (int k = 0; k < MAX_CH; k++) now[k] = int'(env.rif[0].chan_trim[k]);
      history.push_back(now);
      if (history.size() > HISTORY_US) void'(history.pop_front());
    end
  endtask

  // An adopted trim must be one the owner showed in the recorded span, give
  // or take the one LSB it can move between two samples of the history
  task automatic check_sets();
    int unsigned adopted;
    adopted = env.rx[1].sets_adopted;
    forever begin
      env.wait_cycles(1);
      if (!watching || env.rx[1].sets_adopted == adopted) continue;
      adopted = env.rx[1].sets_adopted;
      sets_checked++;
      for (int k = 0; k < env.num_ch; k++) begin
        int low;
        int high;
        int mirrored;
        low = history[0][k];
        high = history[0][k];
        foreach (history[i]) begin
          if (history[i][k] < low) low = history[i][k];
          if (history[i][k] > high) high = history[i][k];
        end
        mirrored = env.rx[1].image_trim(k);
        if (mirrored < low - 1 || mirrored > high + 1) begin
          trim_mismatches++;
          if (trim_mismatches <= 8) begin
            $display("[%0t] set %0d: channel %0d trim %0d, owner showed %0d to %0d", $time,
                     env.rx[1].adopted_set, k, mirrored, low, high);
          end
        end
      end
    end
  endtask

  virtual task run();
    bit ok;
    real took_us;
    int last;
    int image_trims[MAX_CH];
    int first_shown[MAX_CH];
    int unsigned loaded_checked;
    int unsigned load_mismatches;
    realtime start;

    last = env.num_ch - 1;
    env.plant.phase_ohm[last] = 1.0e-3;
    start_pollers();
    env.ref_checking = 1'b1;
    env.power_on(0);
    all_phases(0);
    configure(0);
    wait_drive(0, 40.0, ok);
    sb.check(ok, "first_owner", "controller 0 alone did not take the drive within 40 us");
    env.wait_us(60.0);
    env.power_on(1);
    all_phases(1);
    configure(1);
    wait_pgood(0, 1500.0, took_us);
    env.plant.set_load(6.0 * env.num_ch, 10.0);
    fork
      record_owner();
      check_sets();
    join_none
    env.wait_us(HISTORY_US);
    watching = 1'b1;
    env.wait_us(1200.0);
    watching = 1'b0;
    sb.measure_min("sets_checked", real'(sets_checked), 10.0, "sets");
    sb.measure_max("mirrored_trim_mismatches", real'(trim_mismatches), 0.0, "channel sets");
    sb.measure_min("last_channel_trim_magnitude", real'(history[$][last] < 0 ? -history[$][last] :
                   history[$][last]), 4.0, "duty LSB");
    for (int k = 0; k < env.num_ch; k++) sb.info($sformatf("owner_trim_ch%0d", k), real'(history[$][k]), "duty LSB");

    // The reset trim_max of 64 LSB clamps nothing here
    sb.check(env.rx[1].set_valid_known && env.rx[1].set_valid, "image_before_death", "standby holds no image");
    for (int k = 0; k < env.num_ch; k++) image_trims[k] = env.rx[1].image_trim(k);
    env.power_off(0);
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    if (ok) begin
      // Every phase comes back through WAKING, which shows 0 and keeps the
      // loaded trim, so the first trim other than 0 that the new owner shows is
      // the loaded one. An update moves it by a fraction of an LSB a period.
      for (int k = 0; k < env.num_ch; k++) first_shown[k] = 0;
      start = $realtime;
      while ($realtime - start < 500us) begin
        env.wait_cycles(1);
        for (int k = 0; k < env.num_ch; k++) begin
          if (first_shown[k] == 0) first_shown[k] = int'(env.rif[1].chan_trim[k]);
        end
      end
      for (int k = 0; k < env.num_ch; k++) begin
        if (image_trims[k] >= -1 && image_trims[k] <= 1) continue;
        loaded_checked++;
        if (first_shown[k] < image_trims[k] - 1 || first_shown[k] > image_trims[k] + 1) begin
          load_mismatches++;
          $display("channel %0d: new owner's first trim %0d, image %0d", k, first_shown[k], image_trims[k]);
        end
      end
      sb.measure_min("loaded_trims_checked", real'(loaded_checked), 1.0, "channels");
      sb.measure_max("loaded_trim_mismatches", real'(load_mismatches), 0.0, "channels");
      check_owner(1, "after");
    end
  endtask

endclass

// The standby's frames stop reaching the owner right after its ACCEPT, so no
// STATUS frame with role ARMED arrives within 10 us of the release instant.
// The owner must cancel and keep the drive, and its next heartbeat disarms
// the standby.
class tk_xs_test_armed_silent extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "armed_silent");
  endfunction

  virtual task run();
    realtime t_cmd;
    int unsigned accepts;
    standard_start(12.0);
    band_start(0.01);
    accepts = env.lnk[1].type_count[XS_ACCEPT_FRAME];
    t_cmd = $realtime;
    handover_command(0);
    while (env.lnk[1].type_count[XS_ACCEPT_FRAME] == accepts && $realtime - t_cmd < 200us) begin
      env.wait_cycles(1);
    end
    sb.check(env.lnk[1].type_count[XS_ACCEPT_FRAME] != accepts, "accept_sent",
             "controller 1 sent no ACCEPT within 200 us");
    env.lnk[1].drop_next = 1000;
    env.wait_us(200.0);
    env.lnk[1].drop_next = 0;
    band_check("armed_silent", 0.01);
    sb.check(env.model.oe_fall[0] < t_cmd, "owner_kept_drive", "controller 0 released the drive");
    check_xs(0, "after_ctrl0", 5, 1 << XS_OWNER);
    env.wait_us(100.0);
    check_owner(0, "after");
    check_xs(1, "after_ctrl1", -1, 1 << XS_STANDBY);
  endtask

endclass
