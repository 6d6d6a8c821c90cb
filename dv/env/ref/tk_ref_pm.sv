// Phase-manager decisions at transaction level
class tk_ref_pm #(
    int unsigned NUM_CH = tk_pkg::LARGE_NUM_CH
);

  localparam int unsigned TIMER_MAX = 4095;
  localparam int unsigned DWELL_MAX = 255;
  localparam int unsigned RUN_MAX = 15;
  localparam int unsigned DUTY_MAX = 4095;
  localparam int unsigned PRODUCT_CYCLES = 11;

  // Inputs of one cycle
  typedef struct {
    tk_pkg::cfg_phase_t cfg;
    logic [NUM_CH-1:0] clear_retired;
    tk_pkg::seq_ctrl_t seq;
    tk_pkg::ref_mv_t ref_mv;
    logic [NUM_CH-1:0] ready;
    logic tick_us;
    int itotal;
    logic [NUM_CH-1:0] phase_fault;
    logic period_tick;
    tk_pkg::err_sample_t err;
    tk_pkg::duty_preload_t duty;
    tk_pkg::trans_ctrl_t trans;
  } inputs_t;

  // Registered outputs of one cycle
  typedef struct {
    tk_pkg::role_e role[NUM_CH];
    logic [NUM_CH-1:0] bias;
    int unsigned n_active;
    tk_pkg::pm_dpwm_t ctrl;
    logic hold;
    tk_pkg::duty_preload_t preload;
    tk_pkg::fault_event_t event_out;
    logic last_phase;
    logic phases_ready;
    tk_pkg::pm_status_t status;
  } outputs_t;

  // Voted state
  tk_pkg::role_e role[NUM_CH];
  int unsigned timer[NUM_CH];
  tk_pkg::loop_mode_e mode;
  int unsigned shed_dwell;
  int unsigned skip_dwell;
  int unsigned skip_run;
  int unsigned demand;
  int unsigned join_duty;
  logic due;
  logic add_light;
  logic allon_seen;
  logic shed_light;
  logic skip_light;
  logic join_done;

  // Other registers
  int unsigned n_max_local;
  int unsigned timeout_local;
  logic fire_compare;
  int unsigned common_duty;
  int unsigned prebias;
  logic product_busy;
  int unsigned product_age;
  int unsigned product_value;
  logic ready_pending[NUM_CH];
  logic [15:0] ready_value[NUM_CH];
  logic ready_masked[NUM_CH];
  logic exhausted_pending;
  tk_pkg::fault_event_t event_taken;
  logic preload_armed;
  logic retire_seen;

  outputs_t out;

  // What the last step did, and totals for the run
  string notes[$];
  int unsigned stats[string];

  function new();
    reset();
  endfunction

  function void reset();
    foreach (role[k]) begin
      role[k] = tk_pkg::ROLE_OFF;
      ready_pending[k] = 1'b0;
      ready_value[k] = '0;
      ready_masked[k] = 1'b0;
    end
    mode = tk_pkg::LOOP_OFF;
    clear_counters();
    due = 1'b0;
    add_light = 1'b0;
    allon_seen = 1'b0;
    shed_light = 1'b0;
    skip_light = 1'b0;
    join_done = 1'b0;
    n_max_local = 0;
    timeout_local = 0;
    fire_compare = 1'b0;
    common_duty = 0;
    prebias = 0;
    product_busy = 1'b0;
    product_age = 0;
    product_value = 0;
    exhausted_pending = 1'b0;
    event_taken = '0;
    preload_armed = 1'b0;
    retire_seen = 1'b0;
    out = reset_outputs();
  endfunction

  function void clear_counters();
    foreach (timer[k]) timer[k] = 0;
    shed_dwell = 0;
    skip_dwell = 0;
    skip_run = 0;
    demand = 0;
    join_duty = 0;
  endfunction

  function outputs_t reset_outputs();
    outputs_t value;
    foreach (value.role[k]) value.role[k] = tk_pkg::ROLE_OFF;
    value.bias = '0;
    value.n_active = 0;
    value.ctrl = '0;
    value.hold = 1'b0;
    value.preload = '0;
    value.event_out = '0;
    value.last_phase = 1'b0;
    value.phases_ready = 1'b0;
    value.status = '0;
    return value;
  endfunction

  function void note(string text);
    notes.push_back(text);
  endfunction

  function void count_stat(string name, int unsigned amount = 1);
    if (!stats.exists(name)) stats[name] = 0;
    stats[name] += amount;
  endfunction

  // Role helpers
  static function logic powered(tk_pkg::role_e value);
    return value inside {tk_pkg::ROLE_WAKING, tk_pkg::ROLE_JOINING, tk_pkg::ROLE_ACTIVE,
                         tk_pkg::ROLE_SHED};
  endfunction

  static function logic in_count(tk_pkg::role_e value);
    return value inside {tk_pkg::ROLE_JOINING, tk_pkg::ROLE_ACTIVE};
  endfunction

  static function int unsigned count_of(const ref tk_pkg::role_e roles[NUM_CH],
                                        input tk_pkg::role_e which);
    int unsigned total = 0;
    foreach (roles[k]) if (roles[k] == which) total++;
    return total;
  endfunction

  static function int unsigned n_of(const ref tk_pkg::role_e roles[NUM_CH]);
    int unsigned total = 0;
    foreach (roles[k]) if (in_count(roles[k])) total++;
    return total;
  endfunction

  function int unsigned n_active();
    return n_of(role);
  endfunction

  function int unsigned limit();
    int unsigned value = (n_max_local > NUM_CH) ? NUM_CH : n_max_local;
    return (value == 0) ? 1 : value;
  endfunction

  // Host retire mask of this build
  static function logic [NUM_CH-1:0] masked(tk_pkg::cfg_phase_t cfg);
    return cfg.retire_mask[NUM_CH-1:0];
  endfunction

  // Sequencer leaves OFF
  function void start(tk_pkg::cfg_phase_t cfg);
    int unsigned active_end = (cfg.active_count > NUM_CH) ? NUM_CH : cfg.active_count;
    int unsigned spare_end = active_end + ((cfg.spare_count > NUM_CH) ? NUM_CH : cfg.spare_count);
    if (spare_end > NUM_CH) spare_end = NUM_CH;
    for (int unsigned k = 0; k < NUM_CH; k++) begin
      if (role[k] == tk_pkg::ROLE_RETIRED) continue;
      if (k < active_end) role[k] = tk_pkg::ROLE_WAKING;
      else if (k < spare_end) role[k] = tk_pkg::ROLE_SPARE;
      else role[k] = tk_pkg::ROLE_OFF;
      timer[k] = 0;
    end
    mode = tk_pkg::LOOP_LINEAR;
    note($sformatf("start: %0d waking, %0d spare", active_end, spare_end - active_end));
    count_stat("start");
  endfunction

  // Sequencer back to OFF
  function void stop();
    foreach (role[k]) if (role[k] != tk_pkg::ROLE_RETIRED) role[k] = tk_pkg::ROLE_OFF;
    clear_counters();
    mode = tk_pkg::LOOP_OFF;
    note("stop");
    count_stat("stop");
  endfunction

  // Retirement causes seen in one cycle, taken on the roles at its start
  function logic [NUM_CH-1:0] faults(const ref tk_pkg::role_e start_role[NUM_CH],
                                     input inputs_t in);
    logic [NUM_CH-1:0] retire = '0;
    foreach (start_role[k]) begin
      logic lost;
      logic timeout;
      lost = !in.ready[k] && start_role[k] inside {tk_pkg::ROLE_JOINING, tk_pkg::ROLE_ACTIVE,
                                                   tk_pkg::ROLE_SHED};
      timeout = start_role[k] == tk_pkg::ROLE_WAKING && !in.ready[k] && timer[k] >= timeout_local;
      if (in.phase_fault[k] && !(start_role[k] inside {tk_pkg::ROLE_OFF, tk_pkg::ROLE_RETIRED}))
      begin
        retire[k] = 1'b1;
        note($sformatf("retire %0d: phase fault as %s", k, start_role[k].name()));
        count_stat("phase_fault");
      end
      if (lost || timeout) begin
        retire[k] = 1'b1;
        ready_pending[k] = 1'b1;
        ready_value[k] = {9'd0, start_role[k], 3'd0, timeout};
        ready_masked[k] = 1'b0;
        note($sformatf(
             "retire %0d: ready %s as %s", k, timeout ? "timeout" : "lost", start_role[k].name()));
        count_stat(timeout ? "ready_timeout" : "ready_lost");
      end

      // The retire mask raises one event of its own, even with a ready fault
      if (masked(in.cfg)[k] && !(start_role[k] inside {tk_pkg::ROLE_OFF, tk_pkg::ROLE_RETIRED}))
      begin
        retire[k] = 1'b1;
        ready_pending[k] = 1'b1;
        ready_value[k] = {9'd0, start_role[k], 4'd0};
        ready_masked[k] = 1'b1;
        note($sformatf("retire %0d: retire mask as %s", k, start_role[k].name()));
        count_stat("retire_mask");
      end
    end
    return retire;
  endfunction

  // Retire, raise the demand, and rescue from SHED when nothing is left
  function void retire_and_rescue(const ref tk_pkg::role_e start_role[NUM_CH],
                                  input logic [NUM_CH-1:0] retire, input inputs_t in);
    if (retire == '0) return;
    foreach (role[k]) begin
      if (!retire[k]) continue;
      if (powered(start_role[k])) demand++;
      role[k] = tk_pkg::ROLE_RETIRED;
    end
    if (n_active() != 0) return;
    foreach (role[k]) begin
      if (role[k] == tk_pkg::ROLE_SHED && in.ready[k] && !retire[k]) begin
        role[k] = tk_pkg::ROLE_ACTIVE;
        note($sformatf("rescue %0d from SHED", k));
        count_stat("rescue");
        return;
      end
    end
  endfunction

  // Spare wake-ups, one at a time, from the registered demand and roles
  function void serve_demand(const ref tk_pkg::role_e start_role[NUM_CH], input int unsigned owed,
                             input logic [NUM_CH-1:0] retire, output logic cleared,
                             output logic served);
    cleared = 1'b0;
    served  = 1'b0;
    if (owed == 0) return;

    // A wake-up or join in progress holds the demand, exhaustion included
    if (count_of(
            start_role, tk_pkg::ROLE_WAKING
        ) != 0 || count_of(
            start_role, tk_pkg::ROLE_JOINING
        ) != 0)
      return;
    // A spare retired in this cycle is passed over
    foreach (start_role[k]) begin
      if (start_role[k] == tk_pkg::ROLE_SPARE && !retire[k]) begin
        role[k] = tk_pkg::ROLE_WAKING;
        served = 1'b1;
        note($sformatf("wake spare %0d", k));
        count_stat("spare_woken");
        return;
      end
    end
    exhausted_pending = 1'b1;
    cleared = 1'b1;
    note("spare exhausted");
    count_stat("spare_exhausted");
  endfunction

  function void clear_retired(const ref tk_pkg::role_e start_role[NUM_CH],
                              input logic [NUM_CH-1:0] mask, input tk_pkg::seq_state_e state);
    foreach (role[k]) begin
      if (!mask[k] || start_role[k] != tk_pkg::ROLE_RETIRED) continue;
      role[k] = (state == tk_pkg::SEQ_OFF) ? tk_pkg::ROLE_OFF : tk_pkg::ROLE_SPARE;
      note($sformatf("host clear %0d", k));
      count_stat("host_clear");
    end
  endfunction

  function void leave_skip(string why);
    preload_armed = 1'b1;
    mode = tk_pkg::LOOP_LINEAR;
    skip_run = 0;
    note($sformatf("skip exit (%s)", why));
    count_stat({"skip_exit_", why});
  endfunction

  // Period decision, run in the cycle after a due tick on the roles at its start
  function void decide(const ref tk_pkg::role_e start_role[NUM_CH], input inputs_t in);
    int unsigned n = n_of(start_role);
    int unsigned lim = limit();
    int waking_ready[$];
    logic takes_slot;
    logic joining_at_start = count_of(start_role, tk_pkg::ROLE_JOINING) != 0;
    logic busy = joining_at_start || count_of(start_role, tk_pkg::ROLE_WAKING) != 0;
    logic regulating = in.seq.state == tk_pkg::SEQ_REGULATE && !in.seq.ramping;
    logic linear = mode == tk_pkg::LOOP_LINEAR;
    logic over = n > lim;
    logic added = 1'b0;
    logic shed_step = 1'b0;
    logic skip_step = 1'b0;
    logic started_join = 1'b0;
    logic shed_cond;
    logic skip_cond;
    int unsigned run_limit = (in.cfg.skip_exit == 0) ? 1 : in.cfg.skip_exit;

    count_stat("decision");

    // Fired periods in SKIP
    if (mode == tk_pkg::LOOP_SKIP) begin
      skip_run = fire_compare ? ((skip_run < RUN_MAX) ? skip_run + 1 : RUN_MAX) : 0;
      if (skip_run >= run_limit) leave_skip("count");
    end

    foreach (start_role[k])
    if (start_role[k] == tk_pkg::ROLE_WAKING && in.ready[k]) waking_ready.push_back(k);
    takes_slot = waking_ready.size() != 0 && n < lim;

    if (over) begin
      // Over the limit
      int unsigned excess = n - lim;
      for (int k = NUM_CH - 1; k >= 0 && excess != 0; k--) begin
        if (start_role[k] == tk_pkg::ROLE_ACTIVE) begin
          role[k] = tk_pkg::ROLE_SHED;
          excess--;
          note($sformatf("over the limit: shed %0d", k));
        end
      end
      count_stat("over_limit");
    end else if (waking_ready.size() != 0) begin
      // Wake done
      foreach (waking_ready[rank]) begin
        int k = waking_ready[rank];
        if (rank < int'(lim) - int'(n)) begin
          if (!in.seq.run) begin
            role[k] = tk_pkg::ROLE_ACTIVE;
            note($sformatf("wake done: %0d ACTIVE", k));
            count_stat("wake_active");
          end else if (rank == 0 && !joining_at_start) begin
            role[k] = tk_pkg::ROLE_JOINING;
            started_join = 1'b1;
            note($sformatf("wake done: %0d JOINING from %0d", k, prebias));
            count_stat("join_start");
          end else begin
            count_stat("wake_wait");
          end
        end else begin
          role[k] = tk_pkg::ROLE_SHED;
          note($sformatf("wake done: %0d SHED (rank)", k));
          count_stat("wake_shed");
        end
      end
    end else if (n < lim && linear && (!in.cfg.shed_en || n == 0 || add_light || allon_seen)) begin
      // Add one, or after an all-on every ready SHED channel up to the limit
      int unsigned room = allon_seen ? lim - n : 1;
      foreach (start_role[k]) begin
        if (room != 0 && start_role[k] == tk_pkg::ROLE_SHED && in.ready[k]) begin
          role[k] = tk_pkg::ROLE_ACTIVE;
          added   = 1'b1;
          room--;
          note($sformatf("add %0d", k));
          count_stat(allon_seen ? "add_after_allon" : "add");
        end
      end
    end

    // Shed and skip entry with their dwell counters
    shed_cond = in.cfg.shed_en && linear && regulating && !busy && n > 1 && shed_light;
    skip_cond = in.cfg.skip_en && linear && regulating && !busy && n == 1 && skip_light &&
        !retire_seen;
    if (!over && !takes_slot && !added && shed_cond && shed_dwell >= in.cfg.dwell_periods) begin
      for (int k = NUM_CH - 1; k >= 0; k--) begin
        if (start_role[k] == tk_pkg::ROLE_ACTIVE) begin
          role[k] = tk_pkg::ROLE_SHED;
          note($sformatf("shed %0d", k));
          count_stat("shed");
          break;
        end
      end
      shed_step = 1'b1;
    end
    if (!over && !takes_slot && !added && !shed_step && skip_cond
        && skip_dwell >= in.cfg.dwell_periods) begin
      mode = tk_pkg::LOOP_SKIP;
      skip_run = 0;
      skip_step = 1'b1;
      note("skip entry");
      count_stat("skip_entry");
    end
    if (shed_cond && !added && !shed_step && !takes_slot)
      shed_dwell = (shed_dwell < DWELL_MAX) ? shed_dwell + 1 : DWELL_MAX;
    else shed_dwell = 0;
    if (skip_cond && !added && !shed_step && !takes_slot && !skip_step)
      skip_dwell = (skip_dwell < DWELL_MAX) ? skip_dwell + 1 : DWELL_MAX;
    else skip_dwell = 0;

    // Join done and join ramp
    if (joining_at_start) begin
      if (join_done) begin
        foreach (start_role[k]) begin
          if (start_role[k] == tk_pkg::ROLE_JOINING) begin
            role[k] = tk_pkg::ROLE_ACTIVE;
            note($sformatf("join done: %0d ACTIVE at %0d", k, join_duty));
            count_stat("join_done");
          end
        end
      end
      join_duty = join_duty + ((in.cfg.join_rate == 0) ? 1 : in.cfg.join_rate);
      if (join_duty > DUTY_MAX) join_duty = DUTY_MAX;
    end
    if (started_join) join_duty = prebias;
  endfunction

  // Immediate ends of pulse skipping
  function void skip_exits(input inputs_t in, input logic retired);
    if (mode != tk_pkg::LOOP_SKIP) return;
    if (in.trans.event_pulse) leave_skip("transient");
    else if (retired) leave_skip("retirement");
    else if (in.seq.state != tk_pkg::SEQ_REGULATE || in.seq.ramping)
      leave_skip("sequencer");
    else if (!in.cfg.skip_en) leave_skip("disabled");
  endfunction

  // Pre-bias product of the latest sample, done 11 cycles after its valid
  function void prebias_product(input inputs_t in);
    if (in.err.valid) begin
      int volts = int'(in.ref_mv) - 2 * int'(in.err.err);
      if (volts < 0) volts = 0;
      if (product_busy) count_stat("prebias_restart");
      product_busy  = 1'b1;
      product_age   = 0;
      product_value = (longint'(volts) * longint'(in.cfg.vin_recip)) >> 16;
    end else if (product_busy) begin
      product_age++;
      if (product_age == PRODUCT_CYCLES) begin
        prebias = product_value;
        product_busy = 1'b0;
      end
    end
  endfunction

  // One clock cycle: inputs seen in it, outputs of the next one
  function void step(inputs_t in);
    tk_pkg::role_e start_role[NUM_CH];
    tk_pkg::loop_mode_e start_mode = mode;
    int unsigned start_n;
    int unsigned owed = demand;
    int unsigned start_join = join_duty;
    logic [NUM_CH-1:0] retire = '0;
    logic cleared = 1'b0;
    logic served = 1'b0;
    logic fire_shown = fire_compare;
    logic armed = preload_armed;
    int unsigned armed_duty = prebias;
    outputs_t next;

    notes.delete();
    foreach (role[k]) start_role[k] = role[k];
    start_n = n_of(start_role);
    preload_armed = 1'b0;

    if (in.seq.state == tk_pkg::SEQ_OFF && mode != tk_pkg::LOOP_OFF) begin
      stop();
      clear_retired(start_role, in.clear_retired, in.seq.state);
    end else if (in.seq.state != tk_pkg::SEQ_OFF && mode == tk_pkg::LOOP_OFF) begin
      start(in.cfg);
    end else if (mode == tk_pkg::LOOP_OFF) begin
      clear_retired(start_role, in.clear_retired, in.seq.state);
    end else begin
      retire = faults(start_role, in);
      retire_seen = retire != '0;
      if (due) decide(start_role, in);
      serve_demand(start_role, owed, retire, cleared, served);
      retire_and_rescue(start_role, retire, in);
      clear_retired(start_role, in.clear_retired, in.seq.state);
      if (cleared) demand -= owed;
      else if (served) demand--;
      if (start_mode == tk_pkg::LOOP_SKIP && mode == tk_pkg::LOOP_SKIP)
        skip_exits(in, retire != '0);
    end

    // A masked channel is RETIRED whatever else happened in the cycle
    foreach (role[k]) if (masked(in.cfg)[k]) role[k] = tk_pkg::ROLE_RETIRED;

    // Ready timers
    foreach (role[k]) begin
      if (role[k] != tk_pkg::ROLE_WAKING) timer[k] = 0;
      else if (start_role[k] != tk_pkg::ROLE_WAKING) timer[k] = 0;
      else if (in.tick_us && timer[k] < TIMER_MAX) timer[k]++;
    end

    // An all-on is remembered until the next decision
    allon_seen = start_mode != tk_pkg::LOOP_OFF && (in.trans.allon || (allon_seen && !due));

    // Comparisons registered in the tick cycle
    due = in.period_tick && in.seq.state != tk_pkg::SEQ_OFF && start_mode != tk_pkg::LOOP_OFF;
    add_light = in.itotal > int'(start_n * in.cfg.i_add);
    shed_light = start_n > 1 && in.itotal < int'((start_n - 1) * in.cfg.i_shed);
    skip_light = in.itotal < int'(in.cfg.skip_thr);
    join_done = start_join >= common_duty;

    // Local copies and sample registers
    n_max_local = in.cfg.n_max;
    timeout_local = in.cfg.ready_timeout_us;
    if (in.err.valid) fire_compare = int'(in.err.err) > int'(in.cfg.skip_band);
    if (in.duty.valid) common_duty = in.duty.duty;
    prebias_product(in);

    // Registered outputs
    foreach (role[k]) next.role[k] = role[k];
    foreach (role[k]) next.bias[k] = powered(role[k]);
    next.n_active = n_active();
    next.ctrl = '0;
    next.ctrl.skip_mode = mode == tk_pkg::LOOP_SKIP;
    next.ctrl.skip_fire = fire_shown;
    next.ctrl.skip_on = in.cfg.skip_on;
    next.ctrl.join_valid = count_of(role, tk_pkg::ROLE_JOINING) != 0;
    next.ctrl.join_duty = tk_pkg::duty_t'(join_duty);
    next.hold = mode == tk_pkg::LOOP_SKIP || start_mode == tk_pkg::LOOP_SKIP;
    next.preload.valid = armed;
    next.preload.duty = armed ? tk_pkg::duty_t'(armed_duty) : '0;

    // Events, one register behind the roles
    next.event_out = event_taken;
    event_taken = '0;
    foreach (ready_pending[k]) begin
      if (ready_pending[k] && !event_taken.valid) begin
        event_taken.valid = 1'b1;
        event_taken.code = ready_masked[k] ? tk_pkg::FLT_RETIRE_MASK : tk_pkg::FLT_READY;
        event_taken.channel = 4'(k);
        event_taken.value = ready_value[k];
        ready_pending[k] = 1'b0;
      end
    end
    if (exhausted_pending && !event_taken.valid) begin
      event_taken.valid = 1'b1;
      event_taken.code = tk_pkg::FLT_SPARE_EXHAUSTED;
      event_taken.channel = tk_pkg::FAULT_CH_NONE;
      event_taken.value = '0;
      exhausted_pending = 1'b0;
    end

    // Summary outputs, one cycle behind the roles
    next.last_phase = start_mode != tk_pkg::LOOP_OFF && start_n <= 1;
    foreach (start_role[k])
    if (start_role[k] == tk_pkg::ROLE_SHED && in.ready[k]) next.last_phase = 1'b0;
    next.phases_ready = count_of(start_role, tk_pkg::ROLE_WAKING) == 0 &&
        count_of(start_role, tk_pkg::ROLE_ACTIVE) != 0;
    next.status.mode = in.trans.hold ? tk_pkg::LOOP_OVERRIDE : start_mode;
    next.status.n_active = 4'(start_n);
    next.status.spares_left = 2'((count_of(start_role, tk_pkg::ROLE_SPARE) > 3) ? 3 :
                                 count_of(start_role, tk_pkg::ROLE_SPARE));
    out = next;
  endfunction

endclass
