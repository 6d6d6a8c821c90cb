// Top-level tests: transient cases, overcurrent persistence and resets in mid-operation

// One load step or release with the transient path set up for the reference rail
class tk_test_transient_case extends tk_test_transient;

  function new(tk_env env);
    super.new(env);
    name = "transient_case";
  endfunction

  // No override may start while the load stays constant
  task quiet_window(string label, real window_us);
    int unsigned allon_before;
    int unsigned blank_before;
    int unsigned events_before;
    int unsigned events_after;
    allon_before = allon_seen;
    blank_before = blank_seen;
    transient_events(events_before);
    env.wait_us(window_us);
    transient_events(events_after);
    sb.measure_max({label, "_overrides"}, real'(allon_seen - allon_before + blank_seen - blank_before), 0.0,
                   "count");
    sb.measure_max({label, "_transient_events"}, real'(events_after - events_before), 0.0, "count");
  endtask

  virtual task run();
    reg_trans_t trans;
    real from_a;
    real to_a;
    real edge_us;
    real before_v;
    real excursion_mv;
    real settle_us;
    bit rising;
    logic [31:0] faults;
    if (!$value$plusargs("trans_from_a=%f", from_a)) from_a = 12.0;
    if (!$value$plusargs("trans_to_a=%f", to_a)) to_a = 36.0;
    if (!$value$plusargs("trans_edge_us=%f", edge_us)) edge_us = 1.0;
    rising = to_a > from_a;

    // Reference-rail settings of the transient part, load_shift and TRANS_TIME left at reset
    trans = env.regs.get(REG_TRANS);
    trans.level_thr = 9'd4;
    trans.slope_thr = 8'd1;
    env.apb.write_reg(REG_TRANS, trans);
    start_and_regulate(from_a);
    measure_regulation("before", 150.0, 20.0, 0.01);
    before_v = env.vmon.mean_v();
    watch_handback();
    quiet_window("constant_before", 100.0);

    env.vmon.start(env.cycle, target_v - band_v(0.01), target_v + band_v(0.01), env.plant.vout_v);
    env.plant.set_load(to_a, (rising ? to_a - from_a : from_a - to_a) / edge_us);
    env.wait_us(100.0);
    if (rising) begin
      excursion_mv = (((before_v > target_v) ? before_v : target_v) - env.vmon.window_min_v) * 1000.0;
      sb.measure_min("allon_overrides", real'(allon_seen), 1.0, "count");
      sb.measure_max("undershoot_mv", excursion_mv, 35.0, "mV");
    end else begin
      excursion_mv = (env.vmon.window_max_v - ((before_v < target_v) ? before_v : target_v)) * 1000.0;
      sb.measure_min("blank_overrides", real'(blank_seen), 1.0, "count");
      sb.measure_max("overshoot_mv", excursion_mv, 35.0, "mV");
    end
    settle_us = real'(env.vmon.settle_cycles()) / real'(CLK_PER_US);
    sb.measure_max("settle_1pct_us", settle_us, 25.0, "us");
    sb.info("vout_min_mv", env.vmon.window_min_v * 1000.0, "mV");
    sb.info("vout_max_mv", env.vmon.window_max_v * 1000.0, "mV");
    sb.info("allon_seen", real'(allon_seen), "count");
    sb.info("blank_seen", real'(blank_seen), "count");

    quiet_window("constant_after", 100.0);
    measure_regulation("after", 0.0, 50.0, 0.01);
    watching_trans = 1'b0;
    sb.measure_min("handbacks_checked", real'(handbacks), 1.0, "count");
    sb.measure_max("handback_duty_errors", real'(handback_errors), 0.0, "count");
    read_faults(faults);
    sb.check((faults & BAD_START_FAULTS & ~(32'(1) << FLT_NEG_CURRENT)) == 0, "transient_no_faults",
             $sformatf("FAULT_STATUS 0x%08h", faults));
    sb.info("neg_current_logged", real'(faults[FLT_NEG_CURRENT]), "flag");
    check_pins("transient_case");
  endtask

endclass

// A current sensor pinned at full scale with the stuck detector off, which leaves the phase to the
// overcurrent persistence count alone
class tk_test_oc_persist extends tk_test_detect;

  function new(tk_env env);
    super.new(env);
    name = "oc_persist";
  endfunction

  virtual task run();
    reg_dpwm_t dpwm;
    reg_ocp_t ocp;
    reg_detect_time_t detect_time;
    int unsigned channel;
    int unsigned spare;
    int index;
    longint unsigned fault_cycle;
    longint unsigned off_cycle;
    longint unsigned window;
    real load_a;
    real bound;
    bit joined;
    bit use_ch[MAX_CH];
    role_e role;
    logic [31:0] faults;
    if (!$value$plusargs("fault_ch=%d", channel)) channel = 1;
    if (!$value$plusargs("swap_load_a=%f", load_a)) load_a = 2.0 * active_count;
    spare = active_count;
    detect_time = env.regs.get(REG_DETECT_TIME);
    detect_time.stuck_en = 1'b0;
    env.apb.write_reg(REG_DETECT_TIME, detect_time);
    regulate_at(load_a);
    dpwm = env.regs.active[REG_DPWM];
    period = dpwm.period;
    ocp = env.regs.active[REG_OCP];

    env.vmon.start(env.cycle, target_v - band_v(0.03), target_v + band_v(0.03), env.plant.vout_v);
    env.apb.read(ADDR_TIMESTAMP, fault_us, 0);
    make_fault(channel, "pinned", load_a / real'(active_count));
    fault_cycle = env.cycle;
    while (!(env.rif.pad_bias_en[channel] !== 1'b1 && env.rif.pad_pwm_en[channel] !== 1'b1) &&
           env.cycle - fault_cycle < 300 * CLK_PER_US) begin
      env.wait_cycles(1);
    end
    off_cycle = env.cycle;
    env.retired[channel] = 1'b1;
    env.apb.read(ADDR_TIMESTAMP, retired_us, 0);

    // The partial period of the fault, oc_persist whole periods, then pulse, retirement and tri-state
    bound = real'((ocp.oc_persist == 0 ? 1 : ocp.oc_persist) + 1) * real'(period) + 3.0;
    sb.measure_max("retire_cycles", real'(off_cycle - fault_cycle), bound, "cycles");

    joined = 1'b0;
    while (env.cycle - fault_cycle < 500 * CLK_PER_US) begin
      env.wait_cycles(16);
      if (env.pulses.pulses[spare] > 16) begin
        joined = 1'b1;
        break;
      end
    end
    sb.check(joined, "spare_joined", $sformatf("spare %0d not switching within 500 us", spare));
    if (joined) sb.info("spare_switching_us", real'(env.cycle - fault_cycle) / real'(CLK_PER_US), "us");
    window = SHARE_PERIODS * period;
    while (env.cycle - fault_cycle < 500 * CLK_PER_US - window) env.wait_cycles(1);
    env.share.start();
    env.pulses.clear_counts();
    env.wait_cycles(window);
    sb.measure_band("fault_vout_min_mv", env.vmon.window_min_v * 1000.0, (target_v - band_v(0.03)) * 1000.0,
                    (target_v + band_v(0.03)) * 1000.0, "mV");
    sb.measure_band("fault_vout_max_mv", env.vmon.window_max_v * 1000.0, (target_v - band_v(0.03)) * 1000.0,
                    (target_v + band_v(0.03)) * 1000.0, "mV");
    for (int k = 0; k < MAX_CH; k++) begin
      use_ch[k] = (k < env.num_ch) && !env.retired[k] && (env.pulses.pulses[k] > 0);
      if (use_ch[k]) sb.info($sformatf("share_ch%0d_a", k), env.share.mean_a(k), "A");
    end
    sb.measure_max("share_spread_pct", env.share.spread(use_ch) * 100.0, 10.0, "%");
    probe.read_role(spare, role);
    sb.check(role == ROLE_ACTIVE, "spare_active", $sformatf("spare %0d reads %s", spare, role.name()));
    probe.read_role(channel, role);
    sb.check(role == ROLE_RETIRED, "channel_retired", $sformatf("channel %0d reads %s", channel, role.name()));

    // OC_PHASE with the pinned sample as its value, and no detector entry
    probe.read_log();
    sb.measure_max("detector_entries", real'(probe.detector_entries()), 0.0, "entries");
    index = probe.find(FLT_OC_PHASE, channel);
    sb.check(index >= 0, "oc_phase_logged", $sformatf("no OC_PHASE entry for channel %0d", channel));
    if (index >= 0) begin
      sb.measure_band("oc_phase_value", real'(probe.entry_word[index][15:0]), 511.0, 511.0, "");
      sb.measure_band("oc_phase_time_us", real'(probe.entry_time[index]), real'(fault_us), real'(retired_us),
                      "us");
    end
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_OC_PHASE], "status_oc_phase", $sformatf("FAULT_STATUS 0x%08h", faults));
    sb.check((faults & tk_detect_probe::DETECT_FAULTS) == 0, "status_no_detector", $sformatf(
             "FAULT_STATUS 0x%08h", faults));
    sb.check(!faults[FLT_SPARE_EXHAUSTED], "status_no_exhausted", $sformatf("FAULT_STATUS 0x%08h", faults));
    check_pins("oc_persist");
  endtask

endclass

// Reset in the middle of host traffic, of a fault log read or of a spare swap: +reset_case=burst,
// log_read or swap. The access after it is set up in the cycle in which rst_n rises
// (+reset_access=first) or presented during the reset and held across its release (held).
class tk_test_reset_mid extends tk_test_reset;

  bit traffic_on;
  bit traffic_idle = 1'b1;
  int unsigned traffic_done;

  function new(tk_env env);
    super.new(env);
    name = "reset_mid";
  endfunction

  // Back-to-back shadow writes and reads, or reads of the log's entries, until reset stops them
  task automatic traffic(bit log_reads);
    traffic_on = 1'b1;
    traffic_idle = 1'b0;
    fork
      begin
        logic [31:0] data;
        bit err;
        int unsigned slot;
        slot = 0;
        while (traffic_on) begin
          if (log_reads) begin
            env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * slot + 4 * (traffic_done % 2)), data, 0);
            if (traffic_done % 2 == 1) slot = (slot + 1) % env.regs.log_depth();
          end else if (traffic_done % 2 == 0) begin
            env.apb.write(ADDR_CFG_BASE + apb_addr_t'(4 * REG_IRQ_MASK), 32'($urandom()), 4'($urandom()),
                          err, 0);
          end else begin
            env.apb.read(ADDR_CFG_BASE + apb_addr_t'(4 * REG_IRQ_MASK), data, 0);
          end
          traffic_done++;
        end
        traffic_idle = 1'b1;
      end
    join_none
  endtask

  // rst_n falls part-way into a cycle and stays low for at least `cycles` cycles
  task automatic reset_and_access(int unsigned cycles, bit held, string label);
    virtual tk_apb_if vif;
    int unsigned ready_in_reset;
    int unsigned waits;
    int unsigned abandoned;
    longint unsigned start;
    bit done;
    bit ready;
    logic [31:0] rdata;
    vif = env.apb.driver.vif;
    abandoned = env.apb.driver.abandoned_count;
    @(negedge env.rif.clk);
    #3ns;
    env.rif.rst_n = 1'b0;
    traffic_on = 1'b0;
    start = env.cycle;
    env.apb.driver.bus_lock.get();
    sb.info({label, "_traffic_abandoned"}, real'(env.apb.driver.abandoned_count - abandoned), "transfers");
    ready_in_reset = 0;

    // A read presented in reset must not be accepted before the release
    if (held) begin
      @(negedge env.rif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= ADDR_CFG_BASE + apb_addr_t'(4 * REG_VOUT);
      vif.pstrb <= 4'h0;
      vif.pprot <= 3'd0;
      @(negedge env.rif.clk);
      vif.penable <= 1'b1;
    end
    while (env.cycle - start < cycles) begin
      @(negedge env.rif.clk);
      #1ps;
      if (vif.pready === 1'b1) ready_in_reset++;
    end
    sb.measure_max({label, "_pready_in_reset"}, real'(ready_in_reset), 0.0, "cycles");
    sb.check(traffic_idle, {label, "_traffic_stopped"}, "host traffic still running at the release");
    env.regs.reset();
    env.regs.rail_running = 1'b0;
    env.rif.rst_n = 1'b1;
    if (!held) begin
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= ADDR_CFG_BASE + apb_addr_t'(4 * REG_VOUT);
      vif.pstrb <= 4'h0;
      vif.pprot <= 3'd0;
      @(negedge env.rif.clk);
      vif.penable <= 1'b1;
    end
    done = 1'b0;
    waits = 0;
    while (!done && waits < 64) begin
      #1ps;
      ready = vif.pready === 1'b1;
      rdata = vif.prdata;
      @(posedge env.rif.clk);
      if (ready) done = 1'b1;
      else begin
        waits++;
        @(negedge env.rif.clk);
      end
    end
    @(negedge env.rif.clk);
    env.apb.driver.idle();
    env.apb.driver.bus_lock.put();
    sb.check(done, {label, "_first_access"}, "the read after the reset did not complete");
    sb.measure_band({label, "_first_access_data"}, real'(rdata), real'(env.regs.shadow[REG_VOUT]),
                    real'(env.regs.shadow[REG_VOUT]), "");
    sb.info({label, "_first_access_wait_states"}, real'(waits), "cycles");
  endtask

  // A reset empties the fault log
  task check_log_empty(string label);
    logic [31:0] status;
    env.apb.read(ADDR_LOG_STATUS, status, 0);
    sb.check(status == 32'h0, {label, "_log_empty"}, $sformatf("LOG_STATUS 0x%08h after reset", status));
  endtask

  virtual task run();
    real took_us;
    string point;
    string access;
    bit held;
    logic [31:0] log_status;
    longint unsigned fault_cycle;
    if (!$value$plusargs("reset_case=%s", point)) point = "burst";
    if (!$value$plusargs("reset_access=%s", access)) access = "first";
    held = access == "held";
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(4.0 * active_count, 10.0);
    env.wait_us(100.0);
    case (point)
      "burst": begin
        traffic(1'b0);
        while (traffic_done < 9) env.wait_cycles(1);
        env.wait_cycles($urandom_range(3, 0));
      end
      "log_read": begin
        // Ready lost on one stage and overheating on another fill the log with a few entries
        env.stages.inject(1, STAGE_FAULT_READY_LOST);
        env.stages.inject(2, STAGE_FAULT_OVERTEMP);
        env.wait_us(100.0);
        env.apb.read(ADDR_LOG_STATUS, log_status);
        sb.measure_min("log_entries_before_reset", real'(log_status[15:8]), 2.0, "entries");
        traffic(1'b1);
        while (traffic_done < 5) env.wait_cycles(1);
        env.wait_cycles($urandom_range(3, 1));
      end
      default: begin
        // The first spare is waking for a stage that lost ready
        env.stages.inject(1, STAGE_FAULT_READY_LOST);
        fault_cycle = env.cycle;
        while (env.rif.pad_bias_en[active_count] !== 1'b1 && env.cycle - fault_cycle < 100 * CLK_PER_US) begin
          env.wait_cycles(1);
        end
        sb.check(env.rif.pad_bias_en[active_count] === 1'b1, "swap_started", "first spare never biased");
        env.wait_us(2.0);
      end
    endcase
    sb.info("reset_at_vout_mv", env.plant.vout_v * 1000.0, "mV");
    reset_and_access(8, held, point);
    check_log_empty(point);
    check_rail_off(point);
    check_reset_values(point);
    restart(point);
    check_pins("reset_mid");
  endtask

endclass

function automatic tk_test tk_extra_make(tk_env env);
  string mode;
  tk_test_transient_case transient_case;
  tk_test_oc_persist oc_persist;
  tk_test_reset_mid reset_mid;
  if (!$value$plusargs("extra=%s", mode)) mode = "transient_case";
  case (mode)
    "oc_persist": begin
      oc_persist = new(env);
      return oc_persist;
    end
    "reset_mid": begin
      reset_mid = new(env);
      return reset_mid;
    end
    default: begin
      transient_case = new(env);
      return transient_case;
    end
  endcase
endfunction
