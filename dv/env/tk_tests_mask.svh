// Top-level tests of the host retire mask

class tk_test_retire_mask extends tk_test;

  // Commit copy within 16 cycles of the write, then the unit config and the role, less the
  // setup cycle that the write has already spent
  localparam int unsigned MASK_BIAS_OFF_CYCLES = 16 + 3 - 1;
  localparam int unsigned SPARE_COVER_US = 500;

  function new(tk_env env);
    super.new(env, "retire_mask");
  endfunction

  task write_mask(logic [7:0] mask);
    env.apb.write_reg(REG_RETIRE, 32'(mask));
  endtask

  // Commit written here, so the time to the bias drop counts from the COMMIT access
  task commit_mask(int unsigned channel, string label);
    bit err;
    logic [31:0] status;
    longint unsigned start;
    env.apb.write(ADDR_COMMIT, 32'h1, 4'hf, err, 0);
    start = env.cycle;
    while (env.rif.pad_bias_en[channel] === 1'b1 && env.cycle - start < 1000) env.wait_cycles(1);
    env.retired[channel] = 1'b1;
    sb.measure_max({label, "_bias_off_cycles"}, real'(env.cycle - start),
                   real'(MASK_BIAS_OFF_CYCLES), "cycles");
    env.apb.read(ADDR_STATUS, status);
    sb.check(!status[0], {label, "_commit_done"}, "commit still pending");
  endtask

  function role_e role_of(logic [31:0] roles, int unsigned channel);
    return role_e'(roles[4*channel+:3]);
  endfunction

  task expect_role(int unsigned channel, role_e want, string label);
    logic [31:0] roles;
    env.apb.read(ADDR_ROLES, roles);
    sb.check(role_of(roles, channel) == want, label, $sformatf(
             "channel %0d is %s, not %s (ROLES 0x%08h)", channel, role_of(roles, channel).name(),
             want.name(), roles));
  endtask

  // Number of log entries with the code and channel, and the value of the last one
  task find_log(fault_code_e code, int unsigned channel, output int unsigned found,
                output logic [15:0] value);
    logic [31:0] status;
    logic [31:0] word1;
    int unsigned depth;
    int unsigned count;
    int unsigned oldest;
    found = 0;
    value = '0;
    depth = env.regs.log_depth();
    env.apb.read(ADDR_LOG_STATUS, status);
    count = status[15:8];
    oldest = (int'(status[7:0]) + depth - count) % depth;
    for (int unsigned age = 0; age < count; age++) begin
      int unsigned slot;
      slot = (oldest + age) % depth;
      env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * slot + 4), word1);
      if (fault_code_e'(word1[24:20]) == code && word1[19:16] == channel) begin
        found++;
        value = word1[15:0];
      end
    end
  endtask

  task wait_joined(int unsigned spare, longint unsigned since, string label);
    bit joined;
    joined = 1'b0;
    env.pulses.clear_counts();
    while (!joined && env.cycle - since < SPARE_COVER_US * CLK_PER_US) begin
      env.wait_cycles(16);
      joined = env.pulses.pulses[spare] > 16;
    end
    sb.check(joined, {label, "_spare_joined"}, $sformatf("spare %0d not switching", spare));
    sb.measure_max({label, "_spare_cover_us"}, real'(env.cycle - since) / real'(CLK_PER_US),
                   real'(SPARE_COVER_US), "us");
  endtask

  // Ready loss on a running channel, as a failed stage shows it
  task fail_channel(int unsigned channel, string label);
    longint unsigned start;
    env.stages.inject(channel, STAGE_FAULT_READY_LOST);
    start = env.cycle;
    while (env.rif.pad_bias_en[channel] === 1'b1 && env.cycle - start < 1000) env.wait_cycles(1);
    sb.measure_max({label, "_bias_off_cycles"}, real'(env.cycle - start), 8.0, "cycles");
    env.retired[channel] = 1'b1;
  endtask

  task regulate(real load_a);
    real took_us;
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(load_a, 10.0);
    env.wait_us(100.0);
  endtask

  // Mask written before the enable: the rail starts without the channel and keeps its spares
  task run_before(int unsigned masked, real load_a);
    int unsigned found;
    logic [15:0] value;
    write_mask(8'(1) << masked);
    env.apb.commit();
    env.retired[masked] = 1'b1;
    env.wait_cycles(4);
    expect_role(masked, ROLE_RETIRED, "off_masked_role");
    regulate(load_a);
    measure_regulation("masked_start", 50.0, 20.0, 0.01);
    expect_role(masked, ROLE_RETIRED, "running_masked_role");
    for (int k = 0; k < env.num_ch; k++) begin
      if (k == masked) continue;
      if (k < active_count) expect_role(k, ROLE_ACTIVE, "active_role");
      else if (k < active_count + spare_count) expect_role(k, ROLE_SPARE, "spare_role");
    end
    check_idle_from(active_count, "masked_start_spares");
    find_log(FLT_RETIRE_MASK, masked, found, value);
    sb.check(found == 0, "no_event_rail_off", $sformatf("%0d RETIRE_MASK entries", found));
    check_no_faults("masked_start");
  endtask

  // Mask set on an ACTIVE channel under load: retired with its event, the spare covers
  task run_running(int unsigned masked, real load_a);
    int unsigned found;
    logic [15:0] value;
    longint unsigned since;
    regulate(load_a);
    measure_regulation("before_mask", 20.0, 20.0, 0.01);
    expect_role(masked, ROLE_ACTIVE, "masked_was_active");
    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    write_mask(8'(1) << masked);
    since = env.cycle;
    commit_mask(masked, "running_mask");
    wait_joined(active_count, since, "running_mask");
    sb.measure_band("running_mask_vout_min_mv", env.vmon.window_min_v * 1000.0,
                    (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_band("running_mask_vout_max_mv", env.vmon.window_max_v * 1000.0,
                    (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    expect_role(masked, ROLE_RETIRED, "running_masked_role");
    find_log(FLT_RETIRE_MASK, masked, found, value);
    sb.check(found == 1, "mask_event_logged", $sformatf("%0d RETIRE_MASK entries", found));
    sb.check(value[1:0] == 2'b00 && role_e'(value[6:4]) == ROLE_ACTIVE, "mask_event_value",
             $sformatf("value 0x%04h", value));
    find_log(FLT_READY, masked, found, value);
    sb.check(found == 0, "mask_no_ready_event", $sformatf("%0d READY entries", found));
    check_no_faults("running_mask");
  endtask

  // A cleared bit leaves the channel RETIRED until the host clears it
  task run_cleared(int unsigned masked, real load_a);
    bit err;
    run_running(masked, load_a);
    write_mask(8'd0);
    env.apb.commit();
    env.wait_us(50.0);
    expect_role(masked, ROLE_RETIRED, "unmasked_stays_retired");
    sb.check(env.rif.pad_bias_en[masked] !== 1'b1, "unmasked_unbiased", "biased");

    // The host clear makes it a spare, still without bias
    env.apb.write(ADDR_CMD, 32'(1) << (8 + masked), 4'hf, err);
    env.wait_cycles(4);
    expect_role(masked, ROLE_SPARE, "host_cleared_spare");
    env.wait_us(50.0);
    sb.check(env.rif.pad_bias_en[masked] !== 1'b1, "cleared_spare_unbiased", "biased");
    env.retired[masked] = 1'b0;
    measure_regulation("after_clear", 0.0, 20.0, 0.01);
  endtask

  // Mask before the enable, then faults until the last spare runs, then one more: the masked
  // channel is never woken for the demand that no spare can serve
  task run_last_spare(int unsigned masked, real load_a);
    logic [31:0] faults;
    int unsigned victim;
    longint unsigned since;
    run_before(masked, load_a);
    victim = 0;
    for (int unsigned s = 0; s < spare_count; s++) begin
      while (victim == masked) victim++;
      env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03),
                     env.plant.vout_v);
      since = env.cycle;
      fail_channel(victim, $sformatf("fault%0d", s));
      wait_joined(active_count + s, since, $sformatf("fault%0d", s));
      sb.measure_band($sformatf("fault%0d_vout_min_mv", s), env.vmon.window_min_v * 1000.0,
                      (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0,
                      "mV");
      victim++;
    end
    expect_role(masked, ROLE_RETIRED, "masked_after_spares");

    // No spare left
    while (victim == masked) victim++;
    fail_channel(victim, "exhausting");
    env.wait_us(50.0);
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_SPARE_EXHAUSTED], "spare_exhausted", $sformatf("FAULT_STATUS 0x%08h",
                                                                        faults));
    expect_role(masked, ROLE_RETIRED, "masked_after_exhaust");
    sb.check(env.rif.pad_bias_en[masked] !== 1'b1, "masked_unbiased_after_exhaust", "biased");
  endtask

  // A lone controller with a failed phase is reset while it regulates, and the host keeps the
  // phase out with the mask before it enables the rail again
  task run_reset(int unsigned failed, real load_a);
    logic [31:0] data;
    int unsigned completed;
    real took_us;
    regulate(load_a);
    fail_channel(failed, "before_reset");
    wait_joined(active_count, env.cycle, "before_reset");
    measure_regulation("before_reset", 20.0, 20.0, 0.01);

    // Reset, with a read in the first cycle after it
    completed = env.apb.driver.completed_count;
    fork
      env.reset(6);
      begin
        env.wait_cycles(6);
        env.apb.read(ADDR_CFG_BASE + apb_addr_t'(4 * REG_RETIRE), data, 0);
      end
    join
    sb.check(env.apb.driver.completed_count == completed + 1, "reset_first_access",
             "not completed");
    sb.check(data == '0, "reset_mask_value", $sformatf("RETIRE reads 0x%08h", data));
    env.regs.rail_running = 1'b0;
    env.wait_owner();

    // The failed stage keeps its fault through the reset
    write_mask(8'(1) << failed);
    env.apb.commit();
    env.wait_cycles(4);
    expect_role(failed, ROLE_RETIRED, "reset_masked_role");
    start_rail();
    wait_pgood(2000.0, took_us);
    sb.info("reset_restart_to_pgood_us", took_us, "us");
    measure_regulation("reset_restart", 100.0, 20.0, 0.01);
    expect_role(failed, ROLE_RETIRED, "reset_running_masked_role");
    check_no_faults("reset_restart");
  endtask

  // RETIRE and COMMIT in the first cycles after a short reset, and STATUS read without
  // unknown bits
  task run_reset_early(int unsigned failed, real load_a, int unsigned cycles);
    bit err;
    logic [31:0] status;
    real took_us;
    regulate(load_a);
    fail_channel(failed, "before_reset");
    wait_joined(active_count, env.cycle, "before_reset");

    fork
      env.reset(cycles);
      begin
        env.wait_cycles(cycles);
        env.apb.write(ADDR_CFG_BASE + apb_addr_t'(4 * REG_RETIRE), 32'(8'(1) << failed), 4'hf, err, 0);
      end
    join
    env.regs.rail_running = 1'b0;
    env.apb.write(ADDR_COMMIT, 32'h1, 4'hf, err, 0);
    for (int poll = 0; poll < 2; poll++) begin
      env.apb.read(ADDR_STATUS, status, 0);
      sb.check(!$isunknown(status), $sformatf("reset_early_status%0d_known", poll),
               $sformatf("STATUS reads 0x%08h", status));
      sb.check(status[1] === 1'b0, $sformatf("reset_early_status%0d_no_error", poll),
               $sformatf("commit_error reads %b", status[1]));
    end
    env.apb.commit();
    env.wait_owner();
    env.wait_cycles(4);
    expect_role(failed, ROLE_RETIRED, "reset_early_masked_role");
    start_rail();
    wait_pgood(2000.0, took_us);
    sb.info("reset_early_restart_to_pgood_us", took_us, "us");
    expect_role(failed, ROLE_RETIRED, "reset_early_running_masked_role");
  endtask

  virtual task run();
    string mode;
    int unsigned masked;
    int unsigned cycles;
    real load_a;
    if (!$value$plusargs("mask_case=%s", mode)) mode = "before";
    if (!$value$plusargs("mask_ch=%d", masked)) masked = 1;
    if (!$value$plusargs("mask_load_a=%f", load_a)) load_a = 6.0 * active_count;
    if (!$value$plusargs("reset_cycles=%d", cycles)) cycles = 4;
    env.wait_us(2.0);
    case (mode)
      "running": run_running(masked, load_a);
      "cleared": run_cleared(masked, load_a);
      "last_spare": run_last_spare(masked, load_a);
      "reset": run_reset(masked, load_a);
      "reset_early": run_reset_early(masked, load_a, cycles);
      default: run_before(masked, load_a);
    endcase
    check_pins("retire_mask");
  endtask

endclass
