// Phase-manager decisions at transaction level
class tk_ref_pm #(
    int unsigned NUM_CH = tk_pkg::LARGE_NUM_CH
);

  tk_pkg::cfg_phase_t cfg;
  tk_pkg::role_e role[NUM_CH];
  tk_pkg::loop_mode_e mode;
  int unsigned timer[NUM_CH];
  int unsigned shed_dwell;
  int unsigned skip_dwell;
  int unsigned skip_run;
  int unsigned demand;
  int unsigned join_duty;
  logic fired_history[$];

  // Outputs of the last call
  tk_pkg::duty_preload_t preload;
  tk_pkg::fault_event_t events[$];

  function new();
    cfg = '0;
    foreach (role[k]) role[k] = tk_pkg::ROLE_OFF;
    mode = tk_pkg::LOOP_OFF;
    clear_counters();
  endfunction

  function void configure(tk_pkg::cfg_phase_t value);
    cfg = value;
  endfunction

  function void clear_counters();
    foreach (timer[k]) timer[k] = 0;
    shed_dwell = 0;
    skip_dwell = 0;
    skip_run = 0;
    demand = 0;
    join_duty = 0;
    fired_history.delete();
  endfunction

  // Counts and derived outputs
  function int unsigned count(tk_pkg::role_e which);
    int unsigned total = 0;
    foreach (role[k]) if (role[k] == which) total++;
    return total;
  endfunction

  function int unsigned n_active();
    return count(tk_pkg::ROLE_ACTIVE) + count(tk_pkg::ROLE_JOINING);
  endfunction

  function int unsigned limit();
    int unsigned value = (cfg.n_max > NUM_CH) ? NUM_CH : cfg.n_max;
    return (value == 0) ? 1 : value;
  endfunction

  function logic powered(int unsigned k);
    return role[k] inside {tk_pkg::ROLE_WAKING, tk_pkg::ROLE_JOINING, tk_pkg::ROLE_ACTIVE,
                           tk_pkg::ROLE_SHED};
  endfunction

  function logic [NUM_CH-1:0] bias();
    logic [NUM_CH-1:0] value;
    foreach (role[k]) value[k] = powered(k);
    return value;
  endfunction

  function logic last_phase(logic [NUM_CH-1:0] ready);
    foreach (role[k]) if (role[k] == tk_pkg::ROLE_SHED && ready[k]) return 1'b0;
    return n_active() <= 1;
  endfunction

  function logic phases_ready();
    return count(tk_pkg::ROLE_WAKING) == 0 && count(tk_pkg::ROLE_ACTIVE) > 0;
  endfunction

  function int unsigned spares_left();
    int unsigned value = count(tk_pkg::ROLE_SPARE);
    return (value > 3) ? 3 : value;
  endfunction

  function logic skip_fire(tk_pkg::adc_err_t latest_error);
    return mode == tk_pkg::LOOP_SKIP && int'(latest_error) > int'(cfg.skip_band);
  endfunction

  function void raise(tk_pkg::fault_code_e code, int channel, int value);
    tk_pkg::fault_event_t e;
    e.valid = 1'b1;
    e.code = code;
    e.channel = 4'(channel);
    e.value = 16'(value);
    events.push_back(e);
  endfunction

  // Sequencer leaves OFF, or comes back to it
  function void sequencer(tk_pkg::seq_state_e state);
    if (mode == tk_pkg::LOOP_OFF && state != tk_pkg::SEQ_OFF) begin
      int unsigned active_end = (cfg.active_count > NUM_CH) ? NUM_CH : cfg.active_count;
      int unsigned spare_end = active_end + cfg.spare_count;
      if (spare_end > NUM_CH) spare_end = NUM_CH;
      for (int unsigned k = 0; k < NUM_CH; k++) begin
        if (role[k] == tk_pkg::ROLE_RETIRED) continue;
        if (k < active_end) role[k] = tk_pkg::ROLE_WAKING;
        else if (k < spare_end) role[k] = tk_pkg::ROLE_SPARE;
        else role[k] = tk_pkg::ROLE_OFF;
        timer[k] = 0;
      end
      mode = tk_pkg::LOOP_LINEAR;
    end else if (mode != tk_pkg::LOOP_OFF && state == tk_pkg::SEQ_OFF) begin
      foreach (role[k]) if (role[k] != tk_pkg::ROLE_RETIRED) role[k] = tk_pkg::ROLE_OFF;
      clear_counters();
      mode = tk_pkg::LOOP_OFF;
    end
  endfunction

  // Microsecond tick of the ready timers
  function void tick_us();
    foreach (role[k]) begin
      if (role[k] == tk_pkg::ROLE_WAKING && timer[k] < 4095) timer[k]++;
    end
  endfunction

  // Faults seen in one cycle; returns the retired channels
  function logic [NUM_CH-1:0] faults(logic [NUM_CH-1:0] phase_fault, logic [NUM_CH-1:0] ready);
    logic [NUM_CH-1:0] retire = '0;
    preload = '0;

    foreach (role[k]) begin
      if (phase_fault[k] && !(role[k] inside {tk_pkg::ROLE_OFF, tk_pkg::ROLE_RETIRED}))
        retire[k] = 1'b1;
      if (!ready[k] && role[k] inside {tk_pkg::ROLE_JOINING, tk_pkg::ROLE_ACTIVE, tk_pkg::ROLE_SHED}) begin
        if (!retire[k]) raise(tk_pkg::FLT_READY, k, {role[k], 4'b0000});
        retire[k] = 1'b1;
      end
      if (role[k] == tk_pkg::ROLE_WAKING && !ready[k] && timer[k] >= cfg.ready_timeout_us) begin
        if (!retire[k]) raise(tk_pkg::FLT_READY, k, {role[k], 4'b0001});
        retire[k] = 1'b1;
      end
    end
    if (retire == '0) return retire;

    foreach (role[k]) begin
      if (!retire[k]) continue;
      if (powered(k)) demand++;
      role[k] = tk_pkg::ROLE_RETIRED;
    end

    // Rescue from a shed channel so something still switches
    if (n_active() == 0) begin
      foreach (role[k]) begin
        if (role[k] == tk_pkg::ROLE_SHED && ready[k] && !phase_fault[k]) begin
          role[k] = tk_pkg::ROLE_ACTIVE;
          break;
        end
      end
    end

    if (mode == tk_pkg::LOOP_SKIP) leave_skip();
    return retire;
  endfunction

  // Spare wake-ups, one at a time in channel order. The demand is a
  // register, so the caller runs this once a cycle before that cycle's faults.
  function void serve_demand();
    if (demand == 0) return;
    if (count(tk_pkg::ROLE_SPARE) == 0) begin
      raise(tk_pkg::FLT_SPARE_EXHAUSTED, tk_pkg::FAULT_CH_NONE, 0);
      demand = 0;
      return;
    end
    if (count(tk_pkg::ROLE_WAKING) != 0 || count(tk_pkg::ROLE_JOINING) != 0) return;
    foreach (role[k]) begin
      if (role[k] == tk_pkg::ROLE_SPARE) begin
        role[k]  = tk_pkg::ROLE_WAKING;
        timer[k] = 0;
        demand--;
        return;
      end
    end
  endfunction

  function void clear_retired(logic [NUM_CH-1:0] mask);
    foreach (role[k]) begin
      if (!mask[k] || role[k] != tk_pkg::ROLE_RETIRED) continue;
      role[k] = (mode == tk_pkg::LOOP_OFF) ? tk_pkg::ROLE_OFF : tk_pkg::ROLE_SPARE;
    end
  endfunction

  // Immediate ends of pulse skipping
  function void transient_event();
    preload = '0;
    if (mode == tk_pkg::LOOP_SKIP) leave_skip();
  endfunction

  function void check_skip(tk_pkg::seq_state_e state, logic ramping);
    preload = '0;
    if (mode != tk_pkg::LOOP_SKIP) return;
    if (state != tk_pkg::SEQ_REGULATE || ramping || !cfg.skip_en) leave_skip();
  endfunction

  function void leave_skip();
    int unsigned fired = 0;
    foreach (fired_history[k]) if (fired_history[k]) fired++;
    preload.valid = 1'b1;
    preload.duty = tk_pkg::duty_t'(cfg.skip_on * fired);
    mode = tk_pkg::LOOP_LINEAR;
    skip_run = 0;
    skip_dwell = 0;
  endfunction

  // Decisions at a period tick
  function void period_tick(int itotal, logic [NUM_CH-1:0] ready, tk_pkg::seq_state_e state,
                            logic run, logic ramping, tk_pkg::adc_err_t latest_error,
                            tk_pkg::duty_t common_duty);
    tk_pkg::role_e previous[NUM_CH];
    logic added = 1'b0;
    logic regulating = state == tk_pkg::SEQ_REGULATE && !ramping;
    logic busy;
    int unsigned n;

    preload = '0;
    foreach (role[k]) previous[k] = role[k];

    // Pulse skipping bookkeeping
    if (mode == tk_pkg::LOOP_SKIP) begin
      logic fired = skip_fire(latest_error);
      fired_history.push_back(fired);
      if (fired_history.size() > 16) void'(fired_history.pop_front());
      skip_run = fired ? skip_run + 1 : 0;
      if (!regulating || !cfg.skip_en) leave_skip();
      else if (skip_run >= ((cfg.skip_exit == 0) ? 1 : cfg.skip_exit)) leave_skip();
    end

    // Wake done
    foreach (role[k]) begin
      if (role[k] != tk_pkg::ROLE_WAKING || !ready[k]) continue;
      if (n_active() < limit()) begin
        role[k] = run ? tk_pkg::ROLE_JOINING : tk_pkg::ROLE_ACTIVE;
        if (run) join_duty = 0;
      end else begin
        role[k] = tk_pkg::ROLE_SHED;
      end
    end

    // Join done
    foreach (role[k]) begin
      if (previous[k] == tk_pkg::ROLE_JOINING && role[k] == tk_pkg::ROLE_JOINING
          && join_duty >= common_duty)
        role[k] = tk_pkg::ROLE_ACTIVE;
    end

    // Over the limit
    for (int k = NUM_CH - 1; k >= 0 && n_active() > limit(); k--) begin
      if (role[k] == tk_pkg::ROLE_ACTIVE) role[k] = tk_pkg::ROLE_SHED;
    end

    // Add
    n = n_active();
    if (mode == tk_pkg::LOOP_LINEAR && n < limit()
        && (!cfg.shed_en || n == 0 || itotal > int'(n * cfg.i_add))) begin
      foreach (role[k]) begin
        if (!added && role[k] == tk_pkg::ROLE_SHED && previous[k] == tk_pkg::ROLE_SHED && ready[k]) begin
          role[k] = tk_pkg::ROLE_ACTIVE;
          added   = 1'b1;
        end
      end
    end

    // Shed
    n = n_active();
    busy = count(tk_pkg::ROLE_WAKING) != 0 || count(tk_pkg::ROLE_JOINING) != 0;
    if (cfg.shed_en && mode == tk_pkg::LOOP_LINEAR && regulating && n > 1 && !busy && !added
        && itotal < int'((n - 1) * cfg.i_shed)) begin
      if (shed_dwell >= cfg.dwell_periods) begin
        for (int k = NUM_CH - 1; k >= 0; k--) begin
          if (role[k] == tk_pkg::ROLE_ACTIVE) begin
            role[k] = tk_pkg::ROLE_SHED;
            break;
          end
        end
        shed_dwell = 0;
      end else begin
        shed_dwell++;
      end
    end else begin
      shed_dwell = 0;
    end

    // Skip entry
    n = n_active();
    if (cfg.skip_en && mode == tk_pkg::LOOP_LINEAR && !preload.valid && regulating && n == 1
        && !busy && itotal < int'(cfg.skip_thr)) begin
      if (skip_dwell >= cfg.dwell_periods) begin
        mode = tk_pkg::LOOP_SKIP;
        skip_dwell = 0;
        skip_run = 0;
        fired_history.delete();
      end else begin
        skip_dwell++;
      end
    end else begin
      skip_dwell = 0;
    end

    // Join ramp
    if (count(tk_pkg::ROLE_JOINING) != 0) begin
      join_duty += cfg.join_rate;
      if (join_duty > 4095) join_duty = 4095;
    end
  endfunction

endclass
