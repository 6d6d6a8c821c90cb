// Top-level tests of the retire mask and the transient path's arming, from the specification alone

class tk_test_verify extends tk_test_transient;

  // Commit copy, unit config and role, counted from the COMMIT access
  localparam int unsigned MASK_BIAS_OFF_CYCLES = 18;
  localparam int unsigned SPARE_COVER_US = 500;

  // Start rule of the detector, kept beside the design
  bit arm_watching;
  int unsigned model_starts;
  int unsigned design_starts;
  int unsigned start_mismatches;
  int unsigned unsynced_starts;
  longint unsigned armed_cycles;
  longint unsigned disarm_cycles[5];

  function new(tk_env env);
    super.new(env);
    name = "verify";
  endfunction

  // Host retire mask helpers

  task write_mask(logic [31:0] mask);
    env.apb.write_reg(REG_RETIRE, mask);
  endtask

  task read_mask(output logic [31:0] shadow, output logic [31:0] active);
    env.apb.read(ADDR_CFG_BASE + apb_addr_t'(4 * REG_RETIRE), shadow);
    env.apb.read(ADDR_CFG_BASE + apb_addr_t'(4 * REG_RETIRE) + apb_addr_t'(12'h100), active);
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

  // Log entries with the code and channel, and the value of the last one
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

  task commit_and_time(int unsigned channel, string label);
    bit err;
    longint unsigned start;
    env.apb.write(ADDR_COMMIT, 32'h1, 4'hf, err, 0);
    start = env.cycle;
    while (env.rif.pad_bias_en[channel] === 1'b1 && env.cycle - start < 1000) env.wait_cycles(1);
    env.retired[channel] = 1'b1;
    sb.measure_max({label, "_bias_off_cycles"}, real'(env.cycle - start),
                   real'(MASK_BIAS_OFF_CYCLES), "cycles");
  endtask

  task fail_channel(int unsigned channel);
    longint unsigned start;
    env.stages.inject(channel, STAGE_FAULT_READY_LOST);
    start = env.cycle;
    while (env.rif.pad_bias_en[channel] === 1'b1 && env.cycle - start < 1000) env.wait_cycles(1);
    env.retired[channel] = 1'b1;
  endtask

  task wait_switching(int unsigned channel, longint unsigned since, string label);
    bit joined;
    joined = 1'b0;
    env.pulses.clear_counts();
    while (!joined && env.cycle - since < SPARE_COVER_US * CLK_PER_US) begin
      env.wait_cycles(16);
      joined = env.pulses.pulses[channel] > 16;
    end
    sb.check(joined, {label, "_switching"}, $sformatf("channel %0d not switching", channel));
    sb.measure_max({label, "_cover_us"}, real'(env.cycle - since) / real'(CLK_PER_US),
                   real'(SPARE_COVER_US), "us");
  endtask

  task expect_mask_event(int unsigned channel, role_e was, string label);
    int unsigned found;
    logic [15:0] value;
    logic [31:0] faults;
    reg_word_t irq_mask;
    find_log(FLT_RETIRE_MASK, channel, found, value);
    sb.check(found == 1, {label, "_logged"}, $sformatf("%0d RETIRE_MASK entries for channel %0d",
                                                       found, channel));
    sb.check(value[1:0] == 2'b00 && role_e'(value[6:4]) == was, {label, "_value"}, $sformatf(
             "value 0x%04h, expected bits 1 and 0 clear and role %s", value, was.name()));
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_RETIRE_MASK], {label, "_fault_status"}, $sformatf("FAULT_STATUS 0x%08h",
                                                                     faults));
    find_log(FLT_READY, channel, found, value);
    sb.check(found == 0, {label, "_no_ready"}, $sformatf("%0d READY entries for channel %0d", found,
                                                         channel));
    irq_mask = env.regs.active[REG_IRQ_MASK];
    sb.check((env.rif.irq === 1'b1) == |(faults & irq_mask), {label, "_irq"}, $sformatf(
             "irq %b with IRQ_MASK 0x%08h", env.rif.irq, irq_mask));
  endtask

  task regulate(real load_a);
    start_and_regulate(load_a);
    env.wait_us(100.0);
  endtask

  // Retire mask cases

  // A mask in the shadow word only changes nothing
  task mask_uncommitted();
    logic [31:0] shadow;
    logic [31:0] active;
    regulate(24.0);
    write_mask(32'h4);
    read_mask(shadow, active);
    sb.check(shadow == 32'h4 && active == 32'h0, "uncommitted_readback", $sformatf(
             "shadow 0x%08h active 0x%08h", shadow, active));
    env.wait_us(50.0);
    expect_role(2, ROLE_ACTIVE, "uncommitted_role");
    sb.check(env.rif.pad_bias_en[2] === 1'b1, "uncommitted_biased", "channel 2 lost its bias");
    env.pulses.clear_counts();
    env.wait_us(20.0);
    sb.measure_min("uncommitted_ch2_pulses", real'(env.pulses.pulses[2]), 6.0, "count");

    // The commit takes it
    commit_and_time(2, "committed");
    read_mask(shadow, active);
    sb.check(shadow == 32'h4 && active == 32'h4, "committed_readback", $sformatf(
             "shadow 0x%08h active 0x%08h", shadow, active));
    expect_role(2, ROLE_RETIRED, "committed_role");
    wait_switching(active_count, env.cycle, "committed_spare");
    measure_regulation("committed", 50.0, 20.0, 0.01);
  endtask

  // Read-back: bits 31:8 read zero, bits at and above NUM_CH are stored and have no effect
  task mask_readback();
    logic [31:0] shadow;
    logic [31:0] active;
    logic [31:0] high;
    write_mask(32'hffff_ffff);
    read_mask(shadow, active);
    sb.check(shadow == 32'hff && active == 32'h0, "all_ones_shadow", $sformatf(
             "shadow 0x%08h active 0x%08h", shadow, active));
    write_mask(32'h0);
    env.apb.commit();

    // Only the bits above the build's channels
    high = 32'hff & ~((32'(1) << env.num_ch) - 1);
    write_mask(high);
    env.apb.commit();
    read_mask(shadow, active);
    sb.check(shadow == high && active == high, "high_bits_stored", $sformatf(
             "shadow 0x%08h active 0x%08h, expected 0x%08h", shadow, active, high));
    regulate(4.0 * active_count);
    for (int k = 0; k < env.num_ch; k++) begin
      if (k < active_count) expect_role(k, ROLE_ACTIVE, "high_bits_active");
      else if (k < active_count + spare_count) expect_role(k, ROLE_SPARE, "high_bits_spare");
    end
    measure_regulation("high_bits", 0.0, 20.0, 0.01);
    sb.measure_band("high_bits_switching", real'(switching_now(10.0)), real'(active_count),
                    real'(active_count), "count");
  endtask

  // A masked spare is passed over by the next swap, and with no spare left the demand exhausts
  task mask_spare_then_fail();
    int unsigned spare;
    int unsigned last;
    logic [31:0] faults;
    longint unsigned since;
    spare = active_count;
    last = active_count + spare_count - 1;
    regulate(6.0 * active_count);
    expect_role(spare, ROLE_SPARE, "spare_before");
    write_mask(32'(1) << spare);
    env.apb.commit();
    env.retired[spare] = 1'b1;
    env.wait_cycles(8);
    expect_role(spare, ROLE_RETIRED, "masked_spare_role");
    expect_mask_event(spare, ROLE_SPARE, "masked_spare_event");
    sb.check(env.rif.pad_bias_en[spare] !== 1'b1, "masked_spare_unbiased", "biased");

    // First fault: the next spare covers, or with none left SPARE_EXHAUSTED
    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    since = env.cycle;
    fail_channel(1);
    if (last > spare) begin
      wait_switching(last, since, "second_spare");
      sb.check(env.pulses.pulses[spare] == 0 && env.rif.pad_bias_en[spare] !== 1'b1,
               "masked_spare_passed_over", $sformatf("masked spare %0d has %0d pulses", spare,
                                                     env.pulses.pulses[spare]));
      sb.measure_band("swap_vout_min_mv", env.vmon.window_min_v * 1000.0,
                      (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
      since = env.cycle;
      fail_channel(2);
    end
    env.wait_us(50.0);
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_SPARE_EXHAUSTED], "spare_exhausted", $sformatf("FAULT_STATUS 0x%08h",
                                                                        faults));
    expect_role(spare, ROLE_RETIRED, "masked_spare_after");
    sb.check(env.rif.pad_bias_en[spare] !== 1'b1, "masked_spare_still_unbiased", "biased");
  endtask

  // Every channel but channel 0 masked before the start: one phase at light load
  task mask_all_but_one();
    logic [31:0] roles;
    real took_us;
    env.plant.set_load(1.0, 10.0);
    write_mask(32'hff & ((32'(1) << env.num_ch) - 2));
    env.apb.commit();
    for (int k = 1; k < env.num_ch; k++) env.retired[k] = 1'b1;
    env.wait_cycles(8);

    // One phase takes the whole soft-start charge current, so the ramp is six times slower
    start_rail(60);
    wait_pgood(6000.0, took_us);
    sb.info("lone_phase_to_pgood_us", took_us, "us");
    env.plant.set_load(3.0, 10.0);
    env.wait_us(100.0);
    env.apb.read(ADDR_ROLES, roles);
    sb.check(role_of(roles, 0) == ROLE_ACTIVE, "lone_active", $sformatf("ROLES 0x%08h", roles));
    for (int k = 1; k < env.num_ch; k++) begin
      sb.check(role_of(roles, k) == ROLE_RETIRED, "others_retired", $sformatf(
               "channel %0d in ROLES 0x%08h", k, roles));
    end
    measure_regulation("lone_phase", 100.0, 20.0, 0.01);
    check_idle_from(1, "lone_phase_others");
    check_no_faults("lone_phase");
  endtask

  // A SHED channel at light load masked: it loses its bias and raises the demand
  task mask_shed();
    reg_ctrl_t ctrl;
    logic [31:0] roles;
    int shed;
    ctrl = env.regs.get(REG_CTRL);
    ctrl.shed_en = 1'b1;
    write_ctrl(ctrl);
    regulate(2.0);
    env.wait_us(400.0);
    env.apb.read(ADDR_ROLES, roles);
    shed = -1;
    for (int k = env.num_ch - 1; k >= 0; k--) if (role_of(roles, k) == ROLE_SHED) shed = k;
    sb.check(shed >= 0, "shed_found", $sformatf("no SHED channel at 2 A, ROLES 0x%08h", roles));
    if (shed < 0) return;
    sb.info("shed_channel", real'(shed), "");
    write_mask(32'(1) << shed);
    commit_and_time(shed, "shed_mask");
    env.wait_cycles(8);
    expect_role(shed, ROLE_RETIRED, "shed_masked_role");
    expect_mask_event(shed, ROLE_SHED, "shed_mask_event");
    env.wait_us(300.0);
    env.apb.read(ADDR_ROLES, roles);
    sb.check(role_of(roles, active_count) != ROLE_SPARE, "shed_demand_woke_spare", $sformatf(
             "spare %0d still SPARE after a powered channel was masked, ROLES 0x%08h",
             active_count, roles));
    measure_regulation("shed_mask", 0.0, 20.0, 0.01);
  endtask

  // The last ACTIVE channel masked at light load: the lowest SHED channel with ready takes over
  task mask_last_active();
    reg_ctrl_t ctrl;
    logic [31:0] roles;
    int active;
    int shed;
    ctrl = env.regs.get(REG_CTRL);
    ctrl.shed_en = 1'b1;
    write_ctrl(ctrl);
    regulate(2.0);
    env.wait_us(400.0);
    env.apb.read(ADDR_ROLES, roles);
    active = -1;
    shed = -1;
    for (int k = env.num_ch - 1; k >= 0; k--) begin
      if (role_of(roles, k) == ROLE_ACTIVE) active = k;
      if (role_of(roles, k) == ROLE_SHED) shed = k;
    end
    sb.check(active >= 0 && shed >= 0 && ((roles >> (4 * active + 4)) & 32'h7) != 3'(ROLE_ACTIVE),
             "one_active_with_shed", $sformatf("ROLES 0x%08h", roles));
    if (active < 0 || shed < 0) return;
    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    write_mask(32'(1) << active);
    commit_and_time(active, "last_active_mask");
    env.wait_cycles(4);
    env.apb.read(ADDR_ROLES, roles);
    sb.check(role_of(roles, shed) == ROLE_ACTIVE, "shed_rescued", $sformatf(
             "lowest SHED channel %0d is %s right after the mask, ROLES 0x%08h", shed,
             role_of(roles, shed).name(), roles));
    env.wait_us(100.0);
    sb.measure_band("last_active_vout_min_mv", env.vmon.window_min_v * 1000.0,
                    (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    expect_mask_event(active, ROLE_ACTIVE, "last_active_event");
    measure_regulation("last_active", 100.0, 20.0, 0.01);
  endtask

  // A spare masked while it is waking or joining for a swap: the next spare covers
  task mask_during_swap();
    logic [31:0] roles;
    role_e was;
    longint unsigned since;
    int unsigned spare;
    spare = active_count;
    regulate(6.0 * active_count);
    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    fail_channel(1);
    while (env.rif.pad_bias_en[spare] !== 1'b1) env.wait_cycles(1);
    env.wait_cycles(40);
    env.apb.read(ADDR_ROLES, roles);
    was = role_of(roles, spare);
    sb.info("swap_spare_role_at_mask", real'(was), "role");
    sb.check(was inside {ROLE_WAKING, ROLE_JOINING}, "swap_in_progress", $sformatf(
             "spare %0d is %s", spare, was.name()));
    write_mask(32'(1) << spare);
    since = env.cycle;
    commit_and_time(spare, "swap_mask");
    if (spare_count > 1) begin
      wait_switching(spare + 1, since, "next_spare");
      sb.measure_band("swap_mask_vout_min_mv", env.vmon.window_min_v * 1000.0,
                      (target_v - band_v(0.03)) * 1000.0, (target_v + band_v(0.03)) * 1000.0, "mV");
    end
    env.wait_us(20.0);
    expect_mask_event(spare, was, "swap_mask_event");
  endtask

  // Transient arming model

  // Compares, sample by sample, the start of every override with the detection rules: armed only
  // with enable, REGULATE, pgood, no ramp, no skipping and no join, after rearm_samples in-band
  // samples, and only on the sample that crosses level_thr
  task watch_arming();
    arm_watching = 1'b1;
    fork
      begin
        int history[4];
        int depth;
        int observed;
        int rearm_count;
        bit idle;
        bit expect_start;
        bit expect_allon;
        bit hold_last;
        bit pending;
        reg_trans_t trans;
        reg_trans_time_t times;
        reg_ctrl_t ctrl;
        reg_skip_t skip;
        bit skip_last;
        int base;
        int deferred;
        bit [MAX_CH-1:0] active_last;
        int n_active_last;
        bit retired_lost;
        active_last = '0;
        n_active_last = 0;
        retired_lost = 1'b0;
        skip_last = 1'b0;
        deferred = 0;
        depth = 0;
        observed = 0;
        rearm_count = 0;
        idle = 1'b0;
        pending = 1'b0;
        hold_last = 1'b0;
        while (arm_watching) begin
          bit armed;
          bit hold_now;
          bit started;
          env.wait_cycles(1);
          trans = env.regs.active[REG_TRANS];
          times = env.regs.active[REG_TRANS_TIME];
          ctrl = env.regs.active[REG_CTRL];
          skip = env.regs.active[REG_SKIP];
          hold_now = env.oif.trans_ctrl.hold === 1'b1;
          started = hold_now && !hold_last;

          // An ACTIVE channel retired with the last error above the band's centre waives the
          // span size until the count rises or the detector returns to IDLE
          if (int'(env.oif.n_active) > n_active_last) retired_lost = 1'b0;
          for (int ch = 0; ch < MAX_CH; ch++) begin
            if (active_last[ch] && env.oif.role[ch] == ROLE_RETIRED && depth >= 1 &&
                history[0] > ((env.oif.pm_ctrl.skip_mode === 1'b1) ? int'(skip.skip_band) : 0))
              retired_lost = 1'b1;
            active_last[ch] = env.oif.role[ch] == ROLE_ACTIVE;
          end
          n_active_last = int'(env.oif.n_active);

          // A start in pulse skipping shows within three cycles, once skip_mode has dropped
          if (deferred != 0) begin
            if (started) begin
              design_starts++;
              model_starts++;
              if (env.oif.trans_ctrl.allon !== 1'b1) start_mismatches++;
              deferred = 0;
              started = 1'b0;
            end else if (deferred >= 3) begin
              model_starts++;
              start_mismatches++;
              $display("[%0t] ARMING MISMATCH: model start in pulse skipping never shown", $time);
              deferred = 0;
            end else begin
              deferred++;
            end
          end

          // The sample of the last cycle decides this cycle's outputs
          if (pending || started) begin
            if (started) design_starts++;
            if (pending) model_starts++;
            if (pending != started || (started && pending &&
                                       (env.oif.trans_ctrl.allon === 1'b1) != expect_allon)) begin
              if (observed < 6) unsynced_starts++;
              else begin
                start_mismatches++;
                $display("[%0t] ARMING MISMATCH: design start %0b model start %0b (allon %0b), history %0d %0d %0d %0d depth %0d",
                         $time, started, pending, expect_allon, history[0], history[1], history[2],
                         history[3], depth);
              end
            end
          end
          pending = 1'b0;

          // Pulse skipping leaves the detector armed with its levels taken from skip_band, and
          // its end without an override rearms through the window. An all-on started there
          // shows once skip_mode has dropped.
          armed = ctrl.transient_en && env.oif.seq_ctrl.state == SEQ_REGULATE &&
              env.oif.seq_status.pgood === 1'b1 && env.oif.seq_ctrl.ramping !== 1'b1 &&
              env.oif.pm_ctrl.join_valid !== 1'b1;
          base = (env.oif.pm_ctrl.skip_mode === 1'b1) ? int'(skip.skip_band) : 0;
          if (skip_last && env.oif.pm_ctrl.skip_mode !== 1'b1 && !hold_now) begin
            idle = 1'b0;
            rearm_count = 0;
          end
          skip_last = env.oif.pm_ctrl.skip_mode === 1'b1;
          if (armed) armed_cycles++;
          if (env.oif.seq_ctrl.state != SEQ_REGULATE) disarm_cycles[0]++;
          if (env.oif.seq_status.pgood !== 1'b1) disarm_cycles[1]++;
          if (env.oif.seq_ctrl.ramping === 1'b1) disarm_cycles[2]++;
          if (env.oif.pm_ctrl.skip_mode === 1'b1) disarm_cycles[3]++;
          if (env.oif.pm_ctrl.join_valid === 1'b1) disarm_cycles[4]++;

          // An override that ended, or a disarmed detector, waits for the window again
          if (hold_now) idle = 1'b0;
          if (!hold_now && hold_last) rearm_count = 0;
          if (!armed) begin
            idle = 1'b0;
            rearm_count = 0;
          end

          if (env.oif.err_s2.valid === 1'b1) begin
            int e;
            e = int'($signed(env.oif.err_s2.err));
            observed++;
            if (env.oif.err_s2.seed === 1'b1) begin
              depth = 1;
              history[0] = e;
            end else begin
              if (armed && !hold_now && idle && depth >= 1) begin
                int slope;
                bit span_ok_up;
                bit span_ok_down;
                slope = e - history[0];
                span_ok_up = trans.span_thr == 0 ||
                    (depth >= 4 && (e - history[3] >= int'(trans.span_thr) || retired_lost) &&
                     history[3] <= history[2] && history[2] <= history[1] &&
                     history[1] <= history[0]);
                span_ok_down = trans.span_thr == 0 ||
                    (depth >= 4 && e - history[3] <= -int'(trans.span_thr) &&
                     history[3] >= history[2] && history[2] >= history[1] &&
                     history[1] >= history[0]);
                if (slope >= int'(trans.slope_thr) && e - base >= int'(trans.level_thr) &&
                    (history[0] - base < int'(trans.level_thr) || base != 0) && span_ok_up) begin
                  pending = 1'b1;
                  expect_allon = 1'b1;
                end else if (base == 0 && env.oif.pm_ctrl.skip_mode !== 1'b1 &&
                             slope <= -int'(trans.slope_thr) && e <= -int'(trans.level_thr) &&
                             history[0] > -int'(trans.level_thr) && span_ok_down) begin
                  pending = 1'b1;
                  expect_allon = 1'b0;
                end
                if (pending) idle = 1'b0;
                if (pending && base != 0) begin
                  pending  = 1'b0;
                  deferred = 1;
                end
              end else if (armed && !hold_now && !idle) begin
                if (e - base > -int'(trans.level_thr) && e - base < int'(trans.level_thr))
                  rearm_count++;
                else rearm_count = 0;
              end
              for (int i = 3; i > 0; i--) history[i] = history[i-1];
              history[0] = e;
              if (depth < 4) depth++;
            end
          end

          // Idle from the cycle after the last in-band sample of the window
          if (armed && !hold_now && !idle && !pending && rearm_count >= int'(times.rearm_samples)) begin
            idle = 1'b1;
            retired_lost = 1'b0;
          end
          hold_last = hold_now;
        end
      end
    join_none
  endtask

  function void arming_report(string label);
    sb.info({label, "_design_starts"}, real'(design_starts), "count");
    sb.info({label, "_model_starts"}, real'(model_starts), "count");
    sb.info({label, "_armed_us"}, real'(armed_cycles) / real'(CLK_PER_US), "us");
    sb.info({label, "_not_regulate_us"}, real'(disarm_cycles[0]) / real'(CLK_PER_US), "us");
    sb.info({label, "_no_pgood_us"}, real'(disarm_cycles[1]) / real'(CLK_PER_US), "us");
    sb.info({label, "_ramping_us"}, real'(disarm_cycles[2]) / real'(CLK_PER_US), "us");
    sb.info({label, "_skip_us"}, real'(disarm_cycles[3]) / real'(CLK_PER_US), "us");
    sb.info({label, "_join_us"}, real'(disarm_cycles[4]) / real'(CLK_PER_US), "us");
    sb.measure_max({label, "_start_mismatches"}, real'(start_mismatches), 0.0, "count");
  endfunction

  task step_figures(string label, real from_a, real to_a, real edge_us, real limit_mv);
    real before_v;
    real excursion_mv;
    real settle_us;
    bit rising;
    rising = to_a > from_a;

    // A large load change at power-good can leave the window, and the detector then waits for
    // pg_delay_us and its rearm window
    measure_regulation({label, "_before"}, 100.0, 20.0, 0.01);
    while (env.rif.pgood !== 1'b1) env.wait_cycles(1);
    env.wait_us(30.0);
    before_v = env.vmon.mean_v();
    env.vmon.start(env.cycle, target_v - band_v(0.01), target_v + band_v(0.01), env.plant.vout_v);
    env.plant.set_load(to_a, (rising ? to_a - from_a : from_a - to_a) / edge_us);
    env.wait_us(100.0);
    if (rising) excursion_mv = (((before_v > target_v) ? before_v : target_v) -
                                env.vmon.window_min_v) * 1000.0;
    else excursion_mv = (env.vmon.window_max_v - ((before_v < target_v) ? before_v : target_v)) *
        1000.0;
    settle_us = real'(env.vmon.settle_cycles()) / real'(CLK_PER_US);
    if (limit_mv > 0.0) begin
      sb.measure_max({label, "_excursion_mv"}, excursion_mv, limit_mv, "mV");
      sb.measure_max({label, "_settle_1pct_us"}, settle_us, 25.0, "us");
    end else begin
      sb.info({label, "_excursion_mv"}, excursion_mv, "mV");
      sb.info({label, "_settle_1pct_us"}, settle_us, "us");
    end
    sb.info({label, "_vout_min_mv"}, env.vmon.window_min_v * 1000.0, "mV");
    sb.info({label, "_vout_max_mv"}, env.vmon.window_max_v * 1000.0, "mV");
  endtask

  // Transient cases, every one with the reset TRANS and TRANS_TIME

  // The requirement's step, 12 A to 36 A in 1 us (6 A to 18 A on the small build), and back
  task trans_reset_step();
    real low_a;
    real high_a;
    logic [31:0] trans_word;
    logic [31:0] time_word;
    logic [31:0] trans_reset;
    low_a = 2.0 * active_count;
    high_a = 6.0 * active_count;

    // Reset words from the field table: span 2, load shift 4 (3 small), level 4, slope 1, and
    // rearm 64, blank 64, all-on 160
    trans_reset = (32'd2 << 21) | (32'(env.num_ch == 4 ? 3 : 4) << 17) | (32'd4 << 8) | 32'd1;
    env.apb.read(12'h160, trans_word);
    env.apb.read(12'h164, time_word);
    sb.check(trans_word == trans_reset, "trans_reset_word", $sformatf("TRANS 0x%08h, expected 0x%08h",
                                                                      trans_word, trans_reset));
    sb.check(time_word == ((32'd64 << 16) | (32'd64 << 8) | 32'd160), "trans_time_reset_word",
             $sformatf("TRANS_TIME 0x%08h", time_word));
    watch_arming();
    start_and_regulate(low_a);
    watch_handback();
    step_figures("step", low_a, high_a, 1.0, 35.0);
    sb.measure_min("step_allon", real'(allon_seen), 1.0, "count");
    step_figures("release", high_a, low_a, 1.0, 0.0);
    sb.measure_min("release_blank", real'(blank_seen), 1.0, "count");
  endtask

  // Release of 48 A to 12 A in 1 us
  task trans_release_48();
    watch_arming();
    start_and_regulate(48.0);
    watch_handback();
    step_figures("release48", 48.0, 12.0, 1.0, 0.0);
    sb.measure_min("release48_blank", real'(blank_seen), 1.0, "count");
  endtask

  // Step during the soft start, then during a margin slew: no override while ramping
  task trans_ramping();
    reg_ctrl_t ctrl;
    int unsigned holds;
    watch_arming();
    env.wait_us(2.0);
    start_rail();
    env.wait_us(100.0);
    sb.check(env.rif.pgood !== 1'b1, "still_starting", "pgood already high 100 us into the start");
    holds = 0;
    env.plant.set_load(12.0, 24.0);
    repeat (20 * CLK_PER_US) begin
      env.wait_cycles(1);
      if (env.oif.trans_ctrl.hold === 1'b1) holds++;
    end
    sb.measure_max("soft_start_step_hold_cycles", real'(holds), 0.0, "cycles");
    while (env.rif.pgood !== 1'b1) env.wait_cycles(1);
    env.wait_us(200.0);

    ctrl = env.regs.get(REG_CTRL);
    ctrl.margin = MARGIN_DOWN;
    commit_ctrl(ctrl);
    while (env.oif.seq_ctrl.ramping !== 1'b1) env.wait_cycles(1);
    env.wait_us(1.0);
    holds = 0;
    env.plant.set_load(36.0, 24.0);
    repeat (10 * CLK_PER_US) begin
      env.wait_cycles(1);
      if (env.oif.seq_ctrl.ramping === 1'b1 && env.oif.trans_ctrl.hold === 1'b1) holds++;
    end
    sb.measure_max("margin_step_hold_cycles", real'(holds), 0.0, "cycles");
    sb.info("margin_still_ramping", real'(env.oif.seq_ctrl.ramping === 1'b1), "flag");
    env.wait_us(300.0);
    ctrl.margin = MARGIN_NONE;
    commit_ctrl(ctrl);
    env.wait_us(300.0);
  endtask

  // Step while a spare joins after a phase fault: no override while join_valid
  task trans_joining();
    int unsigned spare;
    int unsigned holds;
    int unsigned join_cycles;
    spare = active_count;
    watch_arming();
    start_and_regulate(2.0 * active_count);
    env.wait_us(150.0);
    fail_channel(1);
    while (env.oif.pm_ctrl.join_valid !== 1'b1) env.wait_cycles(1);
    env.plant.set_load(6.0 * active_count, 4.0 * active_count);
    holds = 0;
    join_cycles = 0;
    while (env.oif.pm_ctrl.join_valid === 1'b1) begin
      env.wait_cycles(1);
      join_cycles++;
      if (env.oif.trans_ctrl.hold === 1'b1) holds++;
    end
    sb.info("join_us", real'(join_cycles) / real'(CLK_PER_US), "us");
    sb.measure_max("join_step_hold_cycles", real'(holds), 0.0, "cycles");
    env.wait_us(200.0);
    measure_regulation("after_join", 0.0, 20.0, 0.01);
  endtask

  // Step in pulse skipping at 1 A: no override in skip, none in the window after it
  task trans_skip();
    reg_ctrl_t ctrl;
    int unsigned holds;
    bit skipping;
    ctrl = env.regs.get(REG_CTRL);
    ctrl.skip_en = 1'b1;
    ctrl.shed_en = 1'b1;
    write_ctrl(ctrl);
    watch_arming();
    start_and_regulate(1.0);
    env.wait_us(600.0);
    skipping = env.oif.pm_ctrl.skip_mode === 1'b1;
    sb.check(skipping, "skip_reached", "not pulse skipping at 1 A");
    holds = 0;
    env.plant.set_load(12.0, 12.0);
    repeat (30 * CLK_PER_US) begin
      env.wait_cycles(1);
      if (env.oif.pm_ctrl.skip_mode === 1'b1 && env.oif.trans_ctrl.hold === 1'b1) holds++;
    end
    sb.measure_max("skip_step_hold_cycles", real'(holds), 0.0, "cycles");
    env.wait_us(300.0);
    measure_regulation("after_skip_step", 0.0, 20.0, 0.01);
  endtask

  // A slow ramp of the load that creeps past level_thr
  task trans_slow_ramp();
    int unsigned starts_before;
    watch_arming();
    start_and_regulate(2.0 * active_count);
    env.wait_us(200.0);
    starts_before = design_starts;
    env.plant.set_load(6.0 * active_count, 0.05);
    env.wait_us(real'(4 * active_count) / 0.05 + 50.0);
    sb.info("slow_ramp_starts", real'(design_starts - starts_before), "count");
    sb.info("slow_ramp_model_starts", real'(model_starts), "count");
    measure_regulation("after_ramp", 0.0, 20.0, 0.01);
  endtask

  // Two steps closer than the rearm window
  task trans_double_step(real gap_us);
    real low_a;
    real high_a;
    int unsigned starts_before;
    longint unsigned first_end;
    low_a = 2.0 * active_count;
    high_a = 6.0 * active_count;
    watch_arming();
    start_and_regulate(low_a);
    watch_handback();
    env.wait_us(200.0);
    starts_before = design_starts;
    env.plant.set_load(high_a, high_a - low_a);
    while (env.oif.trans_ctrl.hold !== 1'b1 && design_starts == starts_before) env.wait_cycles(1);
    while (env.oif.trans_ctrl.hold === 1'b1) env.wait_cycles(1);
    first_end = env.cycle;
    env.wait_us(gap_us);
    starts_before = design_starts;
    env.plant.set_load(low_a, high_a - low_a);
    env.wait_us(12.8 - gap_us);
    sb.info("second_step_starts_in_window", real'(design_starts - starts_before), "count");
    sb.info("first_override_end_us", real'(first_end) / real'(CLK_PER_US), "us");
    env.wait_us(100.0);
    measure_regulation("after_double", 0.0, 20.0, 0.01);
  endtask

  virtual task run();
    string mode;
    if (!$value$plusargs("verify=%s", mode)) mode = "trans_reset_step";
    env.wait_us(2.0);
    case (mode)
      "mask_uncommitted": mask_uncommitted();
      "mask_readback": mask_readback();
      "mask_spare_then_fail": mask_spare_then_fail();
      "mask_all_but_one": mask_all_but_one();
      "mask_shed": mask_shed();
      "mask_during_swap": mask_during_swap();
      "mask_last_active": mask_last_active();
      "trans_release_48": trans_release_48();
      "trans_ramping": trans_ramping();
      "trans_joining": trans_joining();
      "trans_skip": trans_skip();
      "trans_slow_ramp": trans_slow_ramp();
      "trans_double_step": trans_double_step(3.0);
      default: trans_reset_step();
    endcase
    if (mode.substr(0, 4) == "trans") begin
      watching_trans = 1'b0;
      arm_watching = 1'b0;
      arming_report(mode);
      if (handbacks > 0) sb.measure_max("handback_duty_errors", real'(handback_errors), 0.0, "count");
      sb.info("handbacks_checked", real'(handbacks), "count");
    end
    check_pins(mode);
  endtask

endclass
