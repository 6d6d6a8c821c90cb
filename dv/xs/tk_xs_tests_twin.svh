// Two-controller tests: retirements carried to the twin and lone restarts

// A phase fails on the owner, and the owner loses its power a little later. The spare must cover
// on the new owner and the failed phase must stay unbiased once the standby can know of it.
class tk_xs_test_retire_twin extends tk_xs_test;

  localparam real COVER_US = 500.0;
  localparam int unsigned SHARE_PERIODS = 20;
  localparam int unsigned JOIN_PULSES = 16;

  // Short count of the balance part, from the channel's first pulse. A stuck or open phase is
  // judged against the re-detection bound of the redundancy part (check_redetect).
  localparam int unsigned SHORT_DETECT_CYCLES = 43;

  // Bias of a shorted phase that the new owner wakes, found before its first pulse (balance part,
  // Shorted phase)
  localparam int unsigned WAKING_SHORT_BIAS_CYCLES = 58;

  // RETIRE frame type and the bounds from a retirement to the standby's sticky mask, without and
  // with one frame lost (redundancy part, Retirements on the link)
  localparam int RETIRE_FRAME_TYPE = 5;
  localparam real MASK_BOUND_US = 26.4;
  localparam real MASK_BOUND_LOST_US = 40.6;

  int retire_frame_type;
  real retire_bound_us;

  string fault;
  real load_a;
  real death_us;
  int part;
  bit lose_frame;
  bit fresh_standby;

  int channel;
  int spare;
  realtime fault_at;
  realtime retired_at;
  realtime death_at;

  function new(tk_xs_env env);
    super.new(env, "retire_twin");
    if (!$value$plusargs("retire_fault=%s", fault)) fault = "short";
    if (!$value$plusargs("load_a=%f", load_a)) load_a = 48.0;
    if (!$value$plusargs("death_us=%f", death_us)) death_us = 10.0;
    if (!$value$plusargs("retire_part=%d", part)) part = 1;
    if (!$value$plusargs("lose_frame=%d", lose_frame)) lose_frame = 1'b0;
    if (!$value$plusargs("fresh_standby=%d", fresh_standby)) fresh_standby = 1'b0;
    retire_frame_type = RETIRE_FRAME_TYPE;
    retire_bound_us   = lose_frame ? MASK_BOUND_LOST_US : MASK_BOUND_US;
  endfunction

  // Ends with a MIRROR part of the owner's set decoded at the owner's transmitter
  task automatic wait_part(int unsigned p);
    int unsigned seen;
    realtime start;
    seen  = env.tx[0].good;
    start = $realtime;
    forever begin
      env.wait_cycles(1);
      if (env.tx[0].good != seen) begin
        tk_xs_frame f;
        seen = env.tx[0].good;
        f = env.tx[0].frames[$];
        if (f.frame_type == XS_MIRROR_FRAME && f.payload[0][3:0] == p) return;
      end
      if ($realtime - start > 200us) begin
        sb.check(1'b0, "mirror_part_seen", $sformatf("no MIRROR part %0d from the owner within 200 us", p));
        return;
      end
    end
  endtask

  task automatic pick_channels();
    logic [31:0] roles;
    channel = -1;
    spare   = -1;
    env.side[0].apb.read(ADDR_ROLES, roles);
    for (int k = 0; k < env.num_ch; k++) begin
      if (roles[4*k+:3] == 3'(ROLE_ACTIVE) && channel < 0 && k > 0) channel = k;
      if (roles[4*k+:3] == 3'(ROLE_SPARE) && spare < 0) spare = k;
    end
    $display("ROLES ctrl0 0x%08h, fault on channel %0d, spare %0d", roles, channel, spare);
    sb.check(channel >= 0 && spare >= 0, "channels_found", "no ACTIVE or no SPARE channel on the owner");
  endtask

  // Part of the owner's last MIRROR frame that had ended before the given time, -1 when none
  function int last_part_before(realtime t);
    for (int i = env.tx[0].frames.size() - 1; i >= 0; i--)
    if (env.tx[0].frames[i].end_time < t && env.tx[0].frames[i].frame_type == XS_MIRROR_FRAME)
      return int'(env.tx[0].frames[i].payload[0][3:0]);
    return -1;
  endfunction

  function void make_fault(real share_a);
    case (fault)
      "open":  env.stages.inject(channel, STAGE_FAULT_OPEN);
      "stuck": begin
        for (int c = 0; c < 2; c++) begin
          env.side[c].sense.inject(channel, STAGE_FAULT_STUCK_SENSOR);
          env.side[c].sense.stuck_value[channel] = tk_stage_model::current_code(share_a);
        end
      end
      default: env.stages.inject(channel, STAGE_FAULT_SHORT);
    endcase
  endfunction

  function stage_fault_e fault_kind();
    case (fault)
      "open": return STAGE_FAULT_OPEN;
      "stuck": return STAGE_FAULT_STUCK_SENSOR;
      default: return STAGE_FAULT_SHORT;
    endcase
  endfunction

  // Judges a woken channel from its first pulse to the cycle its bias fell
  function void judge_redetect(int c, realtime first_pulse, realtime unbiased_at);
    if (fault == "short")
      sb.measure_max("redetect_cycles", (unbiased_at - first_pulse) / 12.5ns, real'(SHORT_DETECT_CYCLES), "cycles");
    else
      check_redetect("redetect", c, channel, first_pulse, unbiased_at,
                     found_as_open(fault_kind(), int'(env.side[c].sense.stuck_value[channel])));
  endfunction

  // First rise of the channel from the given driver after a time
  function realtime first_pulse_by(int unsigned k, int drv, realtime after);
    for (int i = 0; i < env.pulses.rise[k].size(); i++)
    if (env.pulses.rise[k][i] > after && env.pulses.driver[k][i] == drv) return env.pulses.rise[k][i];
    return -1.0;
  endfunction

  function int unsigned pulses_since(int unsigned k, realtime after);
    int unsigned n;
    for (int i = 0; i < env.pulses.rise[k].size(); i++) if (env.pulses.rise[k][i] > after) n++;
    return n;
  endfunction

  virtual task run();
    bit ok;
    bit strict;
    bit use_ch[MAX_CH];
    realtime joined_at;
    realtime rebias_start;
    realtime rebias_end;
    realtime new_first;
    real low_mv;
    real high_mv;
    logic [31:0] roles;
    int unsigned rebiased_cycles;
    int unsigned spare_pulses;
    bit image_at_takeover;
    logic [31:0] status;
    standard_start(load_a);
    pick_channels();
    if (channel < 0 || spare < 0) return;

    // A standby that has just left reset has heard the owner and adopted nothing yet
    if (fresh_standby) begin
      realtime t_reset;
      env.reset(1, 10);
      t_reset = $realtime;
      configure(1);
      while (env.tx[1].role_time[XS_STANDBY] < t_reset && $realtime - t_reset < 100us) env.wait_cycles(1);
      sb.check(env.tx[1].role_time[XS_STANDBY] >= t_reset, "fresh_standby", "controller 1 sent no STANDBY frame");
      sb.check(!env.rx[1].set_valid, "fresh_standby_no_image", "controller 1 had adopted a set already");
    end else begin
      wait_part(part);
    end

    if (lose_frame) begin
      env.lnk[0].corrupt_type  = retire_frame_type;
      env.lnk[0].corrupt_count = 1;
    end

    // Fault, and the owner's retirement seen as the channel's bias falling
    fault_at = $realtime;
    env.vmon.start(env.cycle, target_v - band_mv(0.03) / 1000.0, target_v + band_mv(0.03) / 1000.0, env.plant.vout_v);
    make_fault(load_a / real'(active_count));
    retired_at = -1.0;
    while ($realtime - fault_at < 100us) begin
      env.wait_cycles(1);
      if (env.bif.pin_bias_en[channel] !== 1'b1) begin
        retired_at = $realtime;
        break;
      end
    end
    sb.check(retired_at > 0.0, "owner_retires", $sformatf("channel %0d still biased 100 us after the fault", channel));
    if (retired_at < 0.0) return;
    env.retired[channel] = 1'b1;
    sb.info("fault_to_retire_us", (retired_at - fault_at) / 1us, "us");
    sb.info("retire_after_mirror_part", real'(last_part_before(retired_at)), "part");
    sb.info("owner_vout_min_mv", env.vmon.window_min_v * 1000.0, "mV");

    // Owner loss
    while ($realtime < retired_at + death_us * 1us) env.wait_cycles(1);
    sb.measure_band("swap_before_loss_vout_min_mv", env.vmon.window_min_v * 1000.0, (target_v * 1000.0 - band_mv(0.03)),
                    (target_v * 1000.0 + band_mv(0.03)), "mV");
    sb.measure_band("swap_before_loss_vout_max_mv", env.vmon.window_max_v * 1000.0, (target_v * 1000.0 - band_mv(0.03)),
                    (target_v * 1000.0 + band_mv(0.03)), "mV");
    death_at = $realtime;
    env.power_off(0);

    // Once the standby can know of the retirement, the retired-channel rule holds throughout. A loss
    // before that leaves the channel to the new owner's detectors.
    strict = death_us >= retire_bound_us;
    sb.info("loss_after_retire_us", death_us, "us");
    sb.info("retire_bound_us", retire_bound_us, "us");
    if (!strict) env.retired[channel] = 1'b0;
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    if (!ok) return;
    takeover_at = $realtime;
    image_at_takeover = env.rx[1].set_valid;

    // A channel the new owner drives again must be retired by its detectors within their count
    rebias_start = -1.0;
    rebias_end = -1.0;
    while ($realtime - fault_at < COVER_US * 1us) begin
      env.wait_cycles(1);
      if (env.bif.pin_bias_en[channel] === 1'b1) begin
        rebiased_cycles++;
        if (rebias_start < 0.0) rebias_start = $realtime;
        rebias_end = $realtime;
      end
    end
    sb.info("new_owner_biased_failed_channel_cycles", real'(rebiased_cycles), "cycles");
    if (!strict && rebias_start > 0.0) begin
      new_first = first_pulse_by(channel, 1, rebias_start);
      if (new_first > 0.0) judge_redetect(1, new_first, rebias_end + 12.5ns);
      else begin
        sb.info("failed_channel_biased_without_pulse", 1.0, "");
        if (fault == "short")
          sb.measure_max("waking_short_biased_cycles", real'(rebiased_cycles), real'(WAKING_SHORT_BIAS_CYCLES),
                         "cycles");
      end
    end
    env.retired[channel] = 1'b1;

    // Spare cover, counted from the fault to the spare's first pulses. A new owner without a valid
    // image starts by the start rule, which leaves the retired channel's place empty and the
    // spares asleep (phase manager, Host retire mask).
    sb.info("new_owner_had_image", real'(image_at_takeover), "");
    if (!image_at_takeover && !strict) begin
      $display("no image at the takeover and the retirement not yet known: spare cover not judged");
    end else if (!image_at_takeover) begin
      env.side[1].apb.read(ADDR_ROLES, roles);
      $display("ROLES ctrl1 0x%08h", roles);
      sb.check(roles[4*channel+:3] == 3'(ROLE_RETIRED), "new_owner_retired", $sformatf(
               "channel %0d reads role %0d on the new owner", channel, roles[4*channel+:3]));
      sb.check(roles[4*spare+:3] == 3'(ROLE_SPARE), "new_owner_spare_kept", $sformatf(
               "spare %0d reads role %0d on the new owner", spare, roles[4*spare+:3]));
      measure_regulation("after_takeover", 50.0);
      check_owner(1, "after");
      return;
    end
    joined_at = -1.0;
    spare_pulses = 0;
    for (int i = 0; i < env.pulses.rise[spare].size(); i++) begin
      if (env.pulses.rise[spare][i] > fault_at) spare_pulses++;
      if (spare_pulses == JOIN_PULSES) begin
        joined_at = env.pulses.rise[spare][i];
        break;
      end
    end
    sb.check(joined_at > 0.0, "spare_joined", $sformatf("spare %0d not switching within %.0f us", spare, COVER_US));
    if (joined_at > 0.0) sb.measure_max("spare_cover_us", (joined_at - fault_at) / 1us, COVER_US, "us");
    env.side[1].apb.read(ADDR_ROLES, roles);
    $display("ROLES ctrl1 0x%08h", roles);
    sb.check(roles[4*channel+:3] == 3'(ROLE_RETIRED), "new_owner_retired", $sformatf(
             "channel %0d reads role %0d on the new owner", channel, roles[4*channel+:3]));
    sb.check(roles[4*spare+:3] == 3'(ROLE_ACTIVE), "new_owner_spare_active", $sformatf(
             "spare %0d reads role %0d on the new owner", spare, roles[4*spare+:3]));

    // Rail and shares once the takeover has recovered, which the death tests report separately
    env.wait_us(300.0);
    band_start(0.03);
    env.share = new();
    env.share.start();
    env.wait_cycles(SHARE_PERIODS * 192);
    band_check("after_cover", 0.03);
    for (int k = 0; k < MAX_CH; k++) begin
      use_ch[k] = k < env.num_ch && !env.retired[k] && pulses_since(k, $realtime - SHARE_PERIODS * XS_PERIOD) > 0;
      if (use_ch[k]) sb.info($sformatf("share_ch%0d_a", k), env.share.mean_a(k), "A");
    end
    sb.measure_max("share_spread_pct", env.share.spread(use_ch) * 100.0, 10.0, "%");
    measure_regulation("after_takeover", 50.0);
    check_owner(1, "after");
    check_xs(1, "after_ctrl1", 6, 1 << XS_OWNER);
    env.side[1].apb.read(ADDR_STATUS, status);
    $display("STATUS ctrl1 0x%08h", status);
    if (lose_frame) sb.measure_band("retire_frames_lost", real'(env.lnk[0].corrupted), 1.0, 1.0, "frames");
  endtask

endclass



// A lone owner with a retired phase is reset. The host writes the failed phase into RETIRE before
// it enables the rail again (+forget=0), or forgets it and the detectors must retire it again.
// With +early=1 the RETIRE write starts in the first cycle after the release and COMMIT follows
// at once, and STATUS must then read without unknown bits.
class tk_xs_test_lone_reset extends tk_xs_test_retire_twin;

  bit forget;
  bit early;
  int unsigned reset_cycles;

  function new(tk_xs_env env);
    super.new(env);
    name = "lone_reset";
    if (!$value$plusargs("forget=%d", forget)) forget = 1'b0;
    if (!$value$plusargs("early=%d", early)) early = 1'b0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 10;
  endfunction

  // RETIRE in the first cycle after the release, COMMIT right behind it and two STATUS polls
  task early_retire();
    bit err;
    logic [31:0] status;
    fork
      env.reset(0, reset_cycles);
      begin
        repeat (reset_cycles) @(negedge env.rif[0].clk);
        env.side[0].apb.write(ADDR_CFG_BASE + apb_addr_t'(4 * REG_RETIRE), 32'(1) << channel, 4'hf, err, 0);
      end
    join
    env.side[0].apb.write(ADDR_COMMIT, 32'h1, 4'hf, err, 0);
    for (int poll = 0; poll < 2; poll++) begin
      env.side[0].apb.read(ADDR_STATUS, status, 0);
      sb.check(!$isunknown(status), $sformatf("early_status%0d_known", poll),
               $sformatf("STATUS reads 0x%08h", status));
      sb.check(status[1] === 1'b0, $sformatf("early_status%0d_no_error", poll),
               $sformatf("commit_error reads %b", status[1]));
    end
  endtask

  virtual task run();
    bit ok;
    real took_us;
    realtime first_pulse;
    realtime restart_at;
    realtime pgood_at;
    logic [31:0] roles;
    int unsigned biased;
    standard_start(load_a);
    pick_channels();
    if (channel < 0 || spare < 0) return;
    env.power_off(1);
    env.wait_us(50.0);

    fault_at = $realtime;
    make_fault(load_a / real'(active_count));
    while (env.bif.pin_bias_en[channel] === 1'b1 && $realtime - fault_at < 100us) env.wait_cycles(1);
    sb.check(env.bif.pin_bias_en[channel] !== 1'b1, "owner_retires", $sformatf(
             "channel %0d still biased 100 us after the fault", channel));
    env.retired[channel] = 1'b1;
    env.wait_us(400.0);
    measure_regulation("before_reset", 50.0);

    // Lone reset and the host's restart
    polling = 1'b0;
    if (early) early_retire();
    else env.reset(0, reset_cycles);
    restart_at = $realtime;
    polling = 1'b1;
    if (!forget) begin
      env.side[0].apb.write_reg(REG_RETIRE, 32'(1) << channel);
      env.side[0].apb.commit();
    end else begin
      env.retired[channel] = 1'b0;
    end
    configure(0);
    wait_drive(0, 60.0, ok);
    sb.check(ok, "reclaimed", "controller 0 did not take the drive within 60 us of its reset");

    first_pulse = -1.0;
    biased = 0;
    pgood_at = -1.0;
    while ($realtime - restart_at < 1500us) begin
      if (pgood_at < 0.0 && env.rif[0].pgood === 1'b1) pgood_at = $realtime;
      env.wait_cycles(1);
      if (env.bif.pin_bias_en[channel] === 1'b1) biased++;
      if (first_pulse < 0.0 && env.bif.pin_pwm_en[channel] === 1'b1 && env.bif.pin_pwm[channel] === 1'b1)
        first_pulse = $realtime;
      if (forget && first_pulse >= 0.0 && env.bif.pin_bias_en[channel] !== 1'b1) break;
    end
    sb.info("failed_channel_biased_cycles", real'(biased), "cycles");
    // A short is found while the phase wakes, before its first pulse
    if (forget) begin
      if (first_pulse >= 0.0) judge_redetect(0, first_pulse, $realtime);
      else if (fault == "short")
        sb.measure_max("waking_short_biased_cycles", real'(biased), real'(WAKING_SHORT_BIAS_CYCLES), "cycles");
      else sb.check(1'b0, "failed_channel_driven", "the forgotten phase was never driven");
      env.retired[channel] = 1'b1;
    end else begin
      sb.measure_max("masked_channel_biased_cycles", real'(biased), 0.0, "cycles");
    end

    if (pgood_at < 0.0) wait_pgood(0, 1500.0, took_us);
    else sb.info("restart_to_pgood_us", (pgood_at - restart_at) / 1us, "us");
    env.wait_us(100.0);
    env.side[0].apb.read(ADDR_ROLES, roles);
    $display("ROLES ctrl0 0x%08h", roles);
    sb.check(roles[4*channel+:3] == 3'(ROLE_RETIRED), "retired_after_restart", $sformatf(
             "channel %0d reads role %0d", channel, roles[4*channel+:3]));

    // A channel masked before the start leaves its place empty (phase manager, Host retire mask),
    // one retired while the rail runs wakes a spare
    if (forget)
      sb.check(roles[4*spare+:3] == 3'(ROLE_ACTIVE), "spare_active_after_restart", $sformatf(
               "spare %0d reads role %0d", spare, roles[4*spare+:3]));
    else
      sb.check(roles[4*spare+:3] == 3'(ROLE_SPARE), "spare_kept_after_restart", $sformatf(
               "spare %0d reads role %0d", spare, roles[4*spare+:3]));
    measure_regulation("after_restart", 50.0);
  endtask

endclass
