// Phase manager against the reference model, random traffic on a fixed seed
module tb_pm_ref #(
    parameter int unsigned NUM_CH = tk_pkg::LARGE_NUM_CH
);
  import tk_pkg::*;

  `include "tk_ref_pm.sv"

  localparam int unsigned US_CYCLES = CLK_PER_US;
  int unsigned shown_per_kind = 3;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int READY_NEVER = 1_000_000;

  typedef tk_ref_pm#(NUM_CH) model_t;
  typedef model_t::inputs_t inputs_t;

  // Stage ready behaviour, drawn at each bias rise
  typedef enum int {
    READY_NORMAL,
    READY_LATE,
    READY_MISSING,
    READY_EARLY
  } ready_kind_e;

  logic clk;
  logic rst_n;

  cfg_phase_t cfg_pm_cfg;
  host_cmd_t cfg_all_cmd;
  seq_ctrl_t seq_all_ctrl;
  seq_status_t seq_all_status;
  logic [NUM_CH-1:0] sync_all_ready;
  logic tb_all_tick_us;
  itot_t bal_all_itotal;
  logic [NUM_CH-1:0] bal_pm_phase_fault;
  logic [NUM_CH-1:0] prot_pm_phase_fault;
  logic dpwm_all_period_tick;
  err_sample_t vloop_all_err_s2;
  duty_preload_t vloop_dpwm_duty_s6;
  trans_ctrl_t trans_all_ctrl;
  role_e [NUM_CH-1:0] pm_all_role;
  logic [NUM_CH-1:0] pm_all_bias_en;
  logic [3:0] pm_dpwm_n_active;
  pm_dpwm_t pm_dpwm_ctrl;
  logic pm_vloop_hold;
  duty_preload_t pm_vloop_preload;
  fault_event_t pm_prot_event;
  logic pm_prot_last_phase;
  logic pm_seq_phases_ready;
  pm_status_t pm_cfg_status;
  logic pm_scrub_tmr_err;

  tk_phase_mgr #(
      .NUM_CH(NUM_CH)
  ) u_phase_mgr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_pm_cfg(cfg_pm_cfg),
      .cfg_all_cmd(cfg_all_cmd),
      .seq_all_ctrl(seq_all_ctrl),
      .seq_all_status(seq_all_status),
      .sync_all_ready(sync_all_ready),
      .tb_all_tick_us(tb_all_tick_us),
      .bal_all_itotal(bal_all_itotal),
      .bal_pm_phase_fault(bal_pm_phase_fault),
      .prot_pm_phase_fault(prot_pm_phase_fault),
      .dpwm_all_period_tick(dpwm_all_period_tick),
      .vloop_all_err_s2(vloop_all_err_s2),
      .vloop_dpwm_duty_s6(vloop_dpwm_duty_s6),
      .trans_all_ctrl(trans_all_ctrl),
      .xs_all_ctrl('0),
      .xs_all_mirror('0),
      .pm_all_role(pm_all_role),
      .pm_all_bias_en(pm_all_bias_en),
      .pm_dpwm_n_active(pm_dpwm_n_active),
      .pm_dpwm_ctrl(pm_dpwm_ctrl),
      .pm_vloop_hold(pm_vloop_hold),
      .pm_vloop_preload(pm_vloop_preload),
      .pm_prot_event(pm_prot_event),
      .pm_prot_last_phase(pm_prot_last_phase),
      .pm_seq_phases_ready(pm_seq_phases_ready),
      .pm_cfg_status(pm_cfg_status),
      .pm_xs_state(),
      .pm_scrub_tmr_err(pm_scrub_tmr_err)
  );

  model_t model;
  inputs_t last_in;
  cfg_phase_t cfg_next;
  cfg_phase_t cfg_live;
  logic commit_in_decision = 1'b0;
  longint cycle = 0;
  int mismatches = 0;
  logic full_compare = 1'b1;
  int unsigned mismatch_kinds[string];
  int max_mismatches = 1;
  int unsigned rng_state;
  string trace[$];
  string diffs[$];
  int unsigned trace_depth = 12;
  cfg_phase_t last_cfg = '0;

  // Scenario knobs, read by the per-cycle driver
  seq_state_e seq_state = SEQ_OFF;
  logic seq_run = 1'b0;
  logic seq_ramping = 1'b0;
  ref_mv_t ref_mv = 10'd800;
  int load_level = 0;
  int load_noise = 8;
  int err_center = 0;
  int err_spread = 6;
  int unsigned duty_center = 510;
  int unsigned period_cycles = 96;
  int unsigned fault_rate = 0;
  int unsigned lost_rate = 0;
  int unsigned event_rate = 0;
  int unsigned stray_ready_rate = 0;
  logic [NUM_CH-1:0] clear_request = '0;
  logic [NUM_CH-1:0] fault_request = '0;

  // Per-cycle generator state
  int unsigned period_count = 1;
  int unsigned us_count = 0;
  int unsigned sample_count = 5;
  int unsigned duty_delay = 0;
  int unsigned hold_left = 0;
  logic [NUM_CH-1:0] bias_seen = '0;
  logic [NUM_CH-1:0] stage_ready = '0;
  logic [NUM_CH-1:0] stage_lost = '0;
  ready_kind_e ready_kind[NUM_CH];
  int forced_delay[NUM_CH];
  int unsigned ready_left[NUM_CH];
  int unsigned ready_off_left[NUM_CH];
  int unsigned testbench_stats[string];

  // Random source of our own, so every simulator sees the same traffic
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return (range == 0) ? 0 : next_random() % range;
  endfunction

  // The retire mask draws from a stream of its own, and only with +mask_draws=1,
  // so the other traffic of a seed stays as it was without the mask
  int unsigned mask_rng_state;
  bit mask_draws = 1'b0;

  function automatic int unsigned mask_pick(int unsigned range);
    mask_rng_state ^= mask_rng_state << 13;
    mask_rng_state ^= mask_rng_state >> 17;
    mask_rng_state ^= mask_rng_state << 5;
    return mask_rng_state % range;
  endfunction

  function automatic int between(int low, int high);
    return low + int'(pick(int'(high - low + 1)));
  endfunction

  function automatic logic chance(int unsigned per_million);
    return pick(1_000_000) < per_million;
  endfunction

  function automatic void count(string name);
    if (!testbench_stats.exists(name)) testbench_stats[name] = 0;
    testbench_stats[name]++;
  endfunction

  // Configuration draws
  function automatic cfg_phase_t random_cfg();
    cfg_phase_t value;
    value.active_count = 4'(chance(850_000) ? between(NUM_CH - 2, NUM_CH) : between(0, 15));
    value.spare_count = 2'(pick(4));
    value.n_max = 4'(chance(700_000) ? between(1, NUM_CH) : between(0, 15));
    value.dwell_periods = 8'(chance(900_000) ? between(0, 5) : between(6, 20));
    value.ready_timeout_us = 12'(chance(850_000) ? between(4, 24) : between(0, 3));
    value.shed_en = chance(850_000);
    value.skip_en = chance(750_000);
    value.i_add = 10'(between(120, 260));
    value.i_shed = 10'(between(60, int'(value.i_add)));
    value.skip_thr = 10'(between(20, 140));
    value.skip_on = 8'(between(1, 255));
    value.skip_band = 9'(between(0, 12));
    value.skip_exit = 4'(between(0, 6));
    value.join_rate = 8'(chance(950_000) ? between(4, 64) : between(0, 3));
    value.vin_recip = 16'(chance(500_000) ? 40265 : between(20000, 65535));
    value.retire_mask = (!mask_draws || mask_pick(10) != 0) ? '0 : MAX_CH'(1) << mask_pick(NUM_CH);
    return value;
  endfunction

  // Host retire mask: one bit toggled, at most two set in the large build and one in the small
  function automatic logic [MAX_CH-1:0] toggle_mask(logic [MAX_CH-1:0] mask);
    logic [MAX_CH-1:0] next = mask ^ (MAX_CH'(1) << mask_pick(NUM_CH));
    return ($countones(next) > ((NUM_CH > SMALL_NUM_CH) ? 2 : 1)) ? '0 : next;
  endfunction

  function automatic cfg_phase_t commit_change(cfg_phase_t value);
    cfg_phase_t draw = random_cfg();
    case (pick(
        8
    ))
      0: value.n_max = draw.n_max;
      1: begin
        value.i_add  = draw.i_add;
        value.i_shed = draw.i_shed;
      end
      2: value.shed_en = !value.shed_en;
      3: value.skip_en = !value.skip_en;
      4: value.dwell_periods = draw.dwell_periods;
      5: value.join_rate = draw.join_rate;
      6: value.ready_timeout_us = draw.ready_timeout_us;
      default: begin
        value.skip_thr  = draw.skip_thr;
        value.skip_band = draw.skip_band;
        value.skip_exit = draw.skip_exit;
        value.skip_on   = draw.skip_on;
      end
    endcase
    if (mask_draws && mask_pick(8) == 0) value.retire_mask = toggle_mask(value.retire_mask);
    return value;
  endfunction

  // Stage model: ready after a drawn delay, lost now and then, gone with the bias
  function automatic void stage_ready_step();
    for (int k = 0; k < NUM_CH; k++) begin
      if (pm_all_bias_en[k] && !bias_seen[k]) begin
        int unsigned timeout_cycles = cfg_pm_cfg.ready_timeout_us * US_CYCLES;
        int unsigned draw = pick(100);
        stage_lost[k] = 1'b0;
        if (draw < 70) ready_kind[k] = READY_NORMAL;
        else if (draw < 82) ready_kind[k] = READY_LATE;
        else if (draw < 92) ready_kind[k] = READY_MISSING;
        else ready_kind[k] = READY_EARLY;
        if (forced_delay[k] >= 0)
          ready_kind[k] = (forced_delay[k] == READY_NEVER) ? READY_MISSING : READY_NORMAL;
        case (ready_kind[k])
          READY_NORMAL:
          ready_left[k] = (forced_delay[k] >= 0) ? forced_delay[k] : (timeout_cycles > 2 * US_CYCLES) ?
              between(1, int'(timeout_cycles) - int'(US_CYCLES) - 1) : between(1, 20);
          READY_LATE:
          ready_left[k] = between(int'(timeout_cycles) - int'(US_CYCLES),
                                  int'(timeout_cycles) + int'(US_CYCLES));
          READY_EARLY: begin
            ready_left[k]  = 0;
            stage_ready[k] = 1'b1;
          end
          default: ready_left[k] = 0;
        endcase
        count($sformatf("ready_%s", ready_kind[k].name()));
      end
      if (pm_all_bias_en[k]) begin
        ready_off_left[k] = between(1, 3);
        if (ready_kind[k] != READY_MISSING && !stage_lost[k]) begin
          if (ready_left[k] > 0) ready_left[k]--;
          else stage_ready[k] = 1'b1;
        end
        if (stage_ready[k] && lost_rate != 0 && chance(lost_rate) && seq_state != SEQ_OFF) begin
          stage_ready[k] = 1'b0;
          stage_lost[k]  = 1'b1;
          count("ready_dropped");
        end
      end else begin
        if (ready_off_left[k] > 0) ready_off_left[k]--;
        else stage_ready[k] = stray_ready_rate != 0 && chance(stray_ready_rate);
      end
    end
    bias_seen = pm_all_bias_en;
  endfunction

  // The model's view of a retirement in this cycle, to keep clear of
  // combinations the specification does not order
  function automatic logic would_retire(int k, logic [NUM_CH-1:0] ready);
    role_e now = model.role[k];
    if (now inside {ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED} && !ready[k]) return 1'b1;
    return now == ROLE_WAKING && !ready[k] && model.timer[k] >= model.timeout_local;
  endfunction

  function automatic logic fault_allowed(int k, logic [NUM_CH-1:0] ready);
    if (would_retire(k, ready)) return 1'b0;
    if (model.role[k] == ROLE_SPARE && model.demand != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Inputs of one cycle
  function automatic inputs_t make_inputs();
    inputs_t in;
    logic stopping;
    logic starting;
    logic any_retire = 1'b0;

    stage_ready_step();
    in.ready = stage_ready;

    // Sequencer: no stop in a cycle with a retirement pending
    in.seq = '0;
    in.seq.state = seq_state;
    if (seq_state == SEQ_OFF && model.mode != LOOP_OFF) begin
      for (int k = 0; k < NUM_CH; k++) if (would_retire(k, in.ready)) any_retire = 1'b1;
      if (any_retire) begin
        in.seq.state = seq_all_ctrl.state;
        count("stop_delayed");
      end
    end
    in.seq.run = (in.seq.state == SEQ_OFF) ? 1'b0 : seq_run;
    in.seq.ramping = (in.seq.state == SEQ_OFF) ? 1'b0 : seq_ramping;
    stopping = in.seq.state == SEQ_OFF && model.mode != LOOP_OFF;
    starting = in.seq.state != SEQ_OFF && model.mode == LOOP_OFF;

    // Half of the commits land in a decision cycle, where the local copies of
    // n_max and ready_timeout_us still hold the old values
    if (cfg_next != cfg_live && (!commit_in_decision || model.due)) begin
      cfg_live = cfg_next;
      commit_in_decision = pick(2);
      if (model.due) count("commit_in_decision");
    end
    in.cfg = cfg_live;
    in.ref_mv = ref_mv;

    // Time bases
    in.tick_us = 1'b0;
    if (++us_count >= US_CYCLES) begin
      us_count   = 0;
      in.tick_us = 1'b1;
    end
    in.period_tick = 1'b0;
    if (--period_count == 0) begin
      in.period_tick = 1'b1;
      period_count   = chance(20_000) ? between(20, 40) : period_cycles;
    end

    // Samples and duty
    in.err = '0;
    if (--sample_count == 0) begin
      int value = err_center + between(-err_spread, err_spread);
      if (value > 255) value = 255;
      if (value < -256) value = -256;
      in.err.valid = 1'b1;
      in.err.err   = adc_err_t'(value);
      sample_count = chance(900_000) ? ADC_SAMPLE_CYCLES : between(6, 30);
      duty_delay   = 5;
    end
    in.duty = '0;
    if (duty_delay != 0 && --duty_delay == 0) begin
      in.duty.valid = 1'b1;
      in.duty.duty  = duty_t'(int'(duty_center) + between(-12, 12));
    end

    in.itotal = load_level + between(-int'(load_noise), int'(load_noise));
    if (in.itotal > 4095) in.itotal = 4095;
    if (in.itotal < -4096) in.itotal = -4096;

    // Faults, clears and transient events
    in.phase_fault = '0;
    if (!stopping && !starting && fault_rate != 0
        && chance(model.due ? 8_000 : fault_rate)) begin
      int k = pick(NUM_CH);
      if (model.n_active() == 1 && chance(400_000))
        for (int j = 0; j < NUM_CH; j++) if (model.role[j] == ROLE_ACTIVE) k = j;
      if (fault_allowed(k, in.ready)) begin
        in.phase_fault[k] = 1'b1;
        count(pick(2) ? "fault_balance" : "fault_protection");
        if (model.due) count("fault_in_decision");
      end
    end
    in.clear_retired = '0;
    if (!stopping && !starting) begin
      in.clear_retired = clear_request;
      clear_request = '0;
      in.phase_fault |= fault_request;
      fault_request = '0;
    end
    in.trans = '0;
    if (event_rate != 0 && model.mode != LOOP_OFF && !starting && chance(event_rate)) begin
      in.trans.event_pulse = 1'b1;
      hold_left = between(0, 40);
      count("transient_event");
    end
    if (hold_left != 0 && model.mode != LOOP_OFF && !starting) begin
      in.trans.hold = 1'b1;
      hold_left--;
    end else hold_left = 0;
    return in;
  endfunction

  function automatic void apply_inputs(inputs_t in);
    logic as_protection = pick(2);
    cfg_pm_cfg = in.cfg;
    cfg_all_cmd = '0;
    cfg_all_cmd.clear_retired[NUM_CH-1:0] = in.clear_retired;
    seq_all_ctrl = in.seq;
    seq_all_status = '0;
    seq_all_status.state = in.seq.state;
    seq_all_status.ref_mv = in.ref_mv;
    sync_all_ready = in.ready;
    tb_all_tick_us = in.tick_us;
    bal_all_itotal = itot_t'(in.itotal);
    bal_pm_phase_fault = as_protection ? '0 : in.phase_fault;
    prot_pm_phase_fault = as_protection ? in.phase_fault : '0;
    dpwm_all_period_tick = in.period_tick;
    vloop_all_err_s2 = in.err;
    vloop_dpwm_duty_s6 = in.duty;
    trans_all_ctrl = in.trans;
  endfunction

  function automatic string roles_text(input role_e roles[NUM_CH]);
    string text = "";
    foreach (roles[k]) text = {text, $sformatf(" %0d:%s", k, roles[k].name())};
    return text;
  endfunction

  function automatic string dut_roles_text();
    string text = "";
    for (int k = 0; k < NUM_CH; k++) text = {text, $sformatf(" %0d:%s", k, pm_all_role[k].name())};
    return text;
  endfunction

  function automatic void remember(inputs_t in);
    string line;
    line = $sformatf(
        "cycle %0d: seq %s run %0b ramp %0b tick %0b us %0b itotal %0d ready %b fault %b clear %b",
        cycle,
        in.seq.state.name(),
        in.seq.run,
        in.seq.ramping,
        in.period_tick,
        in.tick_us,
        in.itotal,
        in.ready,
        in.phase_fault,
        in.clear_retired
    );
    if (in.err.valid) line = {line, $sformatf(" err %0d", in.err.err)};
    if (in.duty.valid) line = {line, $sformatf(" duty %0d", in.duty.duty)};
    if (in.trans.event_pulse) line = {line, " event"};
    if (in.trans.hold) line = {line, " hold"};
    if (in.cfg != last_cfg)
      line = {
        line,
        $sformatf(
            " | commit n_max %0d timeout %0d dwell %0d skip_on %0d shed_en %0b skip_en %0b",
            in.cfg.n_max,
            in.cfg.ready_timeout_us,
            in.cfg.dwell_periods,
            in.cfg.skip_on,
            in.cfg.shed_en,
            in.cfg.skip_en
        )
      };
    last_cfg = in.cfg;
    foreach (model.notes[k]) line = {line, " | ", model.notes[k]};
    trace.push_back(line);
    if (trace.size() > trace_depth) void'(trace.pop_front());
  endfunction

  // Every output of this cycle against the model. A difference in the roles
  // or the loop outputs ends the run after max_mismatches cycles, because the
  // two no longer share a state. Events and the summary outputs do not feed
  // back, so their differences are counted and the run goes on.
  function automatic void differ(string kind, string text);
    if (!mismatch_kinds.exists(kind)) mismatch_kinds[kind] = 0;
    mismatch_kinds[kind]++;
    if (mismatch_kinds[kind] <= shown_per_kind) diffs.push_back(text);
  endfunction

  function automatic void compare();
    logic state_differs = 1'b0;
    model_t::outputs_t want = model.out;
    diffs.delete();
    for (int k = 0; k < NUM_CH; k++)
    if (pm_all_role[k] !== want.role[k]) begin
      differ("role", $sformatf(
             "role[%0d] expected %s seen %s", k, want.role[k].name(), pm_all_role[k].name()));
      state_differs = 1'b1;
    end
    if (pm_all_bias_en !== want.bias) begin
      differ("bias", $sformatf("bias expected %b seen %b", want.bias, pm_all_bias_en));
      state_differs = 1'b1;
    end
    if (pm_dpwm_n_active !== 4'(want.n_active)) begin
      differ("n_active", $sformatf("N expected %0d seen %0d", want.n_active, pm_dpwm_n_active));
      state_differs = 1'b1;
    end
    if (pm_dpwm_ctrl.skip_mode !== want.ctrl.skip_mode) begin
      differ("skip_mode", $sformatf(
             "skip_mode expected %0b seen %0b", want.ctrl.skip_mode, pm_dpwm_ctrl.skip_mode));
      state_differs = 1'b1;
    end
    if (pm_dpwm_ctrl.join_valid !== want.ctrl.join_valid) begin
      differ("join_valid", $sformatf(
             "join_valid expected %0b seen %0b", want.ctrl.join_valid, pm_dpwm_ctrl.join_valid));
      state_differs = 1'b1;
    end
    if (want.ctrl.join_valid && pm_dpwm_ctrl.join_duty !== want.ctrl.join_duty) begin
      differ("join_duty", $sformatf(
             "join_duty expected %0d seen %0d", want.ctrl.join_duty, pm_dpwm_ctrl.join_duty));
      state_differs = 1'b1;
    end
    if (pm_vloop_hold !== want.hold) begin
      differ("hold", $sformatf("hold expected %0b seen %0b", want.hold, pm_vloop_hold));
      state_differs = 1'b1;
    end
    if (pm_vloop_preload.valid !== want.preload.valid
        || (want.preload.valid && pm_vloop_preload.duty !== want.preload.duty)) begin
      differ("preload", $sformatf(
             "preload expected %0b/%0d seen %0b/%0d",
             want.preload.valid,
             want.preload.duty,
             pm_vloop_preload.valid,
             pm_vloop_preload.duty
             ));
      state_differs = 1'b1;
    end
    if (want.ctrl.skip_mode && pm_dpwm_ctrl.skip_fire !== want.ctrl.skip_fire)
      differ("skip_fire", $sformatf(
             "skip_fire expected %0b seen %0b", want.ctrl.skip_fire, pm_dpwm_ctrl.skip_fire));
    if (want.ctrl.skip_mode && pm_dpwm_ctrl.skip_on !== want.ctrl.skip_on)
      differ("skip_on", $sformatf(
             "skip_on expected %0d seen %0d", want.ctrl.skip_on, pm_dpwm_ctrl.skip_on));
    if (!full_compare) begin
      if (state_differs) mismatches++;
      report(want);
      return;
    end
    if (pm_prot_event.valid !== want.event_out.valid
        || (want.event_out.valid && pm_prot_event !== want.event_out))
      differ("event", $sformatf(
             "event expected %0b %s ch %0d value %h seen %0b %s ch %0d value %h",
             want.event_out.valid,
             want.event_out.code.name(),
             want.event_out.channel,
             want.event_out.value,
             pm_prot_event.valid,
             pm_prot_event.code.name(),
             pm_prot_event.channel,
             pm_prot_event.value
             ));
    if (pm_prot_last_phase !== want.last_phase)
      differ("last_phase", $sformatf(
             "last_phase expected %0b seen %0b", want.last_phase, pm_prot_last_phase));
    if (pm_seq_phases_ready !== want.phases_ready)
      differ("phases_ready", $sformatf(
             "phases_ready expected %0b seen %0b", want.phases_ready, pm_seq_phases_ready));
    if (pm_cfg_status !== want.status)
      differ("status", $sformatf(
             "status expected %s/%0d/%0d seen %s/%0d/%0d",
             want.status.mode.name(),
             want.status.n_active,
             want.status.spares_left,
             pm_cfg_status.mode.name(),
             pm_cfg_status.n_active,
             pm_cfg_status.spares_left
             ));
    if (pm_scrub_tmr_err !== 1'b0) differ("tmr_err", "tmr_err seen high without an upset");
    if (state_differs) mismatches++;
    report(want);
  endfunction

  function automatic void report(model_t::outputs_t want);
    if (diffs.size() == 0) return;
    $display("MISMATCH cycle %0d", cycle);
    foreach (diffs[k]) $display("  %s", diffs[k]);
    $display("  model roles:%s", roles_text(want.role));
    $display("  dut roles:  %s", dut_roles_text());
    $display("  model mode %s N %0d demand %0d join %0d shed_dwell %0d skip_dwell %0d",
             model.mode.name(), model.n_active(), model.demand, model.join_duty, model.shed_dwell,
             model.skip_dwell);
    for (int k = 0; k < NUM_CH; k++)
    if (model.role[k] == ROLE_WAKING)
      $display("  model timer[%0d] %0d of %0d", k, model.timer[k], model.timeout_local);
    foreach (trace[k]) $display("  %s", trace[k]);
    if (mismatches >= max_mismatches) finish_run();
  endfunction

  // One clock: compare, drive, step the model
  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) begin
      inputs_t in;
      @(negedge clk);
      if (!rst_n) continue;
      compare();
      in = make_inputs();
      apply_inputs(in);
      model.step(in);
      remember(in);
      last_in = in;
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    end
  endtask

  task automatic run_us(int unsigned us);
    run_cycles(us * US_CYCLES);
  endtask

  task automatic run_periods(int unsigned periods);
    run_cycles(periods * period_cycles);
  endtask

  function automatic void retired_clear_request(int unsigned per_channel);
    for (int k = 0; k < NUM_CH; k++)
    if (pm_all_role[k] == ROLE_RETIRED && pick(100) < per_channel) clear_request[k] = 1'b1;
    if (clear_request != '0) count("clear_request");
  endfunction

  // Load and error classes relative to the phase count the unit shows
  task automatic load_segment();
    int unsigned n = (pm_dpwm_n_active == 0) ? 1 : pm_dpwm_n_active;
    int unsigned draw = pick(100);
    if (draw < 25) begin
      load_level = int'(n * cfg_next.i_add) + between(1, 300);
      count("load_heavy");
    end else if (draw < 45) begin
      load_level = between(int'((n - 1) * cfg_next.i_shed), int'(n * cfg_next.i_add));
      count("load_band");
    end else if (draw < 70) begin
      load_level = between(int'(cfg_next.skip_thr), int'(n * cfg_next.i_shed));
      count("load_light");
    end else if (draw < 95) begin
      load_level = between(-20, int'(cfg_next.skip_thr) - 10);
      count("load_very_light");
    end else begin
      load_level = between(-4096, 4095);
      count("load_extreme");
    end
    load_noise = between(0, 12);
    draw = pick(100);
    if (draw < 50) begin
      err_center = 0;
      err_spread = int'(cfg_next.skip_band) + 4;
    end else if (draw < 75) begin
      err_center = int'(cfg_next.skip_band) + 6;
      err_spread = 4;
    end else if (draw < 95) begin
      err_center = -4;
      err_spread = 3;
    end else begin
      err_center = 0;
      err_spread = 256;
    end
    duty_center = between(380, 640);
  endtask

  // One run of the rail from OFF to OFF
  task automatic episode(int unsigned index);
    int unsigned segments;
    period_cycles = chance(700_000) ? between(48, 120) : between(121, 192);
    seq_state = SEQ_OFF;
    seq_run = 1'b0;
    seq_ramping = 1'b0;
    fault_rate = 0;
    lost_rate = 0;
    event_rate = 0;
    if (pick(2)) retired_clear_request(60);
    run_cycles(between(20, 120));

    cfg_next = random_cfg();
    if (index == 0) begin
      cfg_next.active_count = 4'(NUM_CH - 1);
      cfg_next.spare_count = 2'd1;
      cfg_next.n_max = 4'(NUM_CH);
      cfg_next.join_rate = 8'd2;
      cfg_next.ready_timeout_us = 12'd16;
    end
    ref_mv = 10'(chance(800_000) ? 800 : between(0, 1023));
    load_segment();

    // Second episode: more channels wake than the limit takes
    if (index == 1) begin
      cfg_next.active_count = 4'(NUM_CH);
      cfg_next.n_max = 4'(NUM_CH - 1);
    end

    // First episode: a slow join from a low pre-bias duty, so ready spares queue
    if (index == 0) begin
      cfg_next.vin_recip = 16'd40265;
      ref_mv = 10'd800;
      duty_center = 640;
    end
    stray_ready_rate = chance(300_000) ? 2000 : 0;
    run_cycles(between(2, 10));

    // Start into the pre-bias, then ramp and regulate
    seq_state  = SEQ_PREBIAS;
    fault_rate = chance(500_000) ? 300 : 0;
    run_us((index == 0) ? 1 : chance(300_000) ? between(1, 3) : between(4, 40));
    seq_state = SEQ_RAMP;
    seq_run = 1'b1;
    seq_ramping = 1'b1;
    ref_mv = 10'(800);
    run_us(between(5, 60));
    seq_state = SEQ_REGULATE;
    seq_ramping = 1'b0;

    // Every third episode lowers n_max below the running count
    if (index % 3 == 1 && pm_dpwm_n_active > 1) begin
      cfg_next.n_max = 4'(pm_dpwm_n_active - 1);
      count("commit_n_max");
    end

    segments = between(6, 16);
    for (int unsigned segment = 0; segment < segments; segment++) begin
      int unsigned draw = pick(100);
      load_segment();
      fault_rate = chance(600_000) ? between(20, 200) : 0;
      lost_rate  = chance(300_000) ? between(5, 40) : 0;
      event_rate = chance(500_000) ? between(50, 400) : 0;
      if (draw < 12) begin
        cfg_next = commit_change(cfg_next);
        count("commit");
      end else if (draw < 24) begin
        cfg_next.n_max = 4'((pm_dpwm_n_active > 1 && chance(700_000)) ?
                            between(1, int'(pm_dpwm_n_active) - 1) : between(0, 15));
        count("commit_n_max");
      end else if (draw < 34) begin
        retired_clear_request(70);
      end else if (draw < 40) begin
        seq_ramping = 1'b1;
        run_periods(between(1, 6));
        seq_ramping = 1'b0;
        count("margin_ramp");
      end else if (draw < 48) begin
        seq_state = seq_state_e'(pick(3) + SEQ_HICCUP);
        seq_run   = chance(500_000);
        count($sformatf("visit_%s", seq_state.name()));
        run_us(between(2, 30));
        seq_state = SEQ_REGULATE;
        seq_run   = 1'b1;
      end
      run_periods(between(8, 70));
      // End pulse skipping from the host or the sequencer now and then
      if (pm_dpwm_ctrl.skip_mode) begin
        case (pick(3))
          0: begin
            cfg_next.skip_en = 1'b0;
            count("commit_skip_off");
            run_periods(between(2, 10));
            cfg_next.skip_en = 1'b1;
          end
          1: begin
            seq_ramping = 1'b1;
            count("margin_ramp_in_skip");
            run_periods(between(1, 4));
            seq_ramping = 1'b0;
          end
          default: ;
        endcase
      end else if (pm_dpwm_n_active > 1 && chance(150_000)) begin
        cfg_next.n_max = 4'(pm_dpwm_n_active - 1);
        count("commit_n_max");
      end
    end

    // Stop
    fault_rate  = 0;
    lost_rate   = 0;
    event_rate  = 0;
    seq_state   = SEQ_STOP;
    seq_ramping = 1'b1;
    run_us(between(1, 10));
    seq_state = SEQ_OFF;
    seq_run = 1'b0;
    seq_ramping = 1'b0;
    run_cycles(between(10, 60));
  endtask

  // A demand with no SPARE left while another channel is still waking, then a
  // host clear while a slow join runs
  task automatic exhaust_then_clear();
    cfg_next = random_cfg();
    cfg_next.retire_mask = '0;
    cfg_next.active_count = 4'd3;
    cfg_next.spare_count = 2'd0;
    cfg_next.n_max = 4'(NUM_CH);
    cfg_next.ready_timeout_us = 12'd6;
    cfg_next.shed_en = 1'b0;
    cfg_next.skip_en = 1'b0;
    cfg_next.join_rate = 8'd1;
    cfg_next.vin_recip = 16'd40265;
    ref_mv = 10'd800;
    duty_center = 640;
    load_level = 300;
    period_cycles = 64;
    forced_delay[0] = READY_NEVER;
    forced_delay[1] = US_CYCLES;
    forced_delay[2] = 3 * US_CYCLES;
    run_cycles(20);
    seq_state = SEQ_PREBIAS;
    run_us(2);
    seq_state = SEQ_RAMP;
    seq_run = 1'b1;
    seq_ramping = 1'b1;
    run_us(8);
    retired_clear_request(100);
    run_us(200);
    seq_state = SEQ_STOP;
    run_us(2);
    seq_state = SEQ_OFF;
    seq_run = 1'b0;
    seq_ramping = 1'b0;
    foreach (forced_delay[k]) forced_delay[k] = -1;
    run_cycles(40);
  endtask

  // A spare gets ready in the decision in which the load would also add a SHED
  // channel
  int unsigned join_decisions = 0;
  int unsigned join_decisions_loaded = 0;
  int unsigned adds_with_join = 0;
  int unsigned adds_after_join = 0;
  string directed_errors[$];

  function automatic void directed_error(string text);
    directed_errors.push_back($sformatf("cycle %0d: %s", cycle, text));
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Checks one role change of either side and tells whether a join started in it
  function automatic logic check_join_step(string side, input role_e earlier[NUM_CH],
                                           input role_e later[NUM_CH], output logic added);
    logic joined = 1'b0;
    added = 1'b0;
    foreach (later[k]) begin
      if (earlier[k] == ROLE_WAKING && later[k] == ROLE_JOINING) joined = 1'b1;
      if (earlier[k] == ROLE_SHED && later[k] == ROLE_ACTIVE) added = 1'b1;
    end
    if (joined && added)
      directed_error($sformatf("%s added a SHED channel in the decision of a join", side));
    return joined;
  endfunction

  task automatic add_during_join();
    localparam int unsigned SPARE = 4;
    model_t::outputs_t shown;
    role_e dut_before[NUM_CH];
    role_e dut_after[NUM_CH];
    role_e model_before[NUM_CH];
    logic tick_seen = 1'b0;
    logic add_at_tick = 1'b0;
    logic loaded = 1'b0;
    logic added;

    cfg_next = random_cfg();
    cfg_next.retire_mask = '0;
    cfg_next.active_count = 4'd4;
    cfg_next.spare_count = 2'd1;
    cfg_next.n_max = 4'(NUM_CH);
    cfg_next.dwell_periods = 8'd0;
    cfg_next.ready_timeout_us = 12'd4000;
    cfg_next.shed_en = 1'b1;
    cfg_next.skip_en = 1'b0;
    cfg_next.i_add = 10'd200;
    cfg_next.i_shed = 10'd100;
    cfg_next.join_rate = 8'd2;
    cfg_next.vin_recip = 16'd40265;
    ref_mv = 10'd800;
    duty_center = 640;
    load_level = 150;
    load_noise = 0;
    period_cycles = 64;
    for (int k = 0; k < 4; k++) forced_delay[k] = US_CYCLES;
    forced_delay[SPARE] = READY_NEVER;
    run_cycles(20);

    // Start on four phases, then shed to two at 150 LSB
    seq_state = SEQ_PREBIAS;
    run_us(4);
    seq_state = SEQ_RAMP;
    seq_run = 1'b1;
    seq_ramping = 1'b1;
    run_us(4);
    seq_state = SEQ_REGULATE;
    seq_ramping = 1'b0;
    run_periods(6);
    if (pm_dpwm_n_active != 2 || pm_all_role[2] != ROLE_SHED || pm_all_role[3] != ROLE_SHED)
      directed_error($sformatf("expected N = 2 with channels 2 and 3 SHED, seen N = %0d:%s",
                               pm_dpwm_n_active, dut_roles_text()));

    // Retire channel 1, so N is 1 and the spare wakes
    fault_request[1] = 1'b1;
    run_periods(4);
    if (pm_dpwm_n_active != 1 || pm_all_role[SPARE] != ROLE_WAKING)
      directed_error($sformatf("expected N = 1 with channel %0d WAKING, seen N = %0d:%s", SPARE,
                               pm_dpwm_n_active, dut_roles_text()));

    // A few cycles after a tick, raise the load above 3 * i_add and give the
    // spare its ready, so the next decision sees both
    do run_cycles(1); while (!last_in.period_tick);
    run_cycles(4);
    load_level = 700;
    ready_kind[SPARE] = READY_NORMAL;
    ready_left[SPARE] = 0;

    // Follow every role change of the design and the model for four periods
    shown = model.out;
    run_cycles(1);
    foreach (dut_before[k]) begin
      dut_before[k] = pm_all_role[k];
      model_before[k] = shown.role[k];
    end
    repeat (4 * period_cycles) begin
      shown = model.out;
      run_cycles(1);
      foreach (dut_after[k]) dut_after[k] = pm_all_role[k];
      if (check_join_step("design", dut_before, dut_after, added)) begin
        join_decisions++;
        if (loaded) join_decisions_loaded++;
        if (added) adds_with_join++;
      end else if (added && join_decisions != 0) begin
        adds_after_join++;
      end
      if (check_join_step("model", model_before, shown.role, added) && added) adds_with_join++;
      dut_before = dut_after;
      model_before = shown.role;

      // The decision of this cycle: the add comparison of the tick, a ready
      // WAKING channel and a ready SHED channel
      loaded = 1'b0;
      if (tick_seen && add_at_tick) begin
        logic waking_ready = 1'b0;
        logic shed_ready = 1'b0;
        foreach (shown.role[k]) begin
          if (shown.role[k] == ROLE_WAKING && last_in.ready[k]) waking_ready = 1'b1;
          if (shown.role[k] == ROLE_SHED && last_in.ready[k]) shed_ready = 1'b1;
        end
        loaded = waking_ready && shed_ready;
      end
      tick_seen = last_in.period_tick;
      add_at_tick = last_in.itotal > int'(shown.n_active * last_in.cfg.i_add);
    end

    seq_state = SEQ_STOP;
    seq_ramping = 1'b1;
    run_us(2);
    seq_state = SEQ_OFF;
    seq_run = 1'b0;
    seq_ramping = 1'b0;
    foreach (forced_delay[k]) forced_delay[k] = -1;
    run_cycles(40);
  endtask

  function automatic void finish_add_during_join();
    foreach (mismatch_kinds[kind])
    $display("  mismatch %-21s %0d cycles", kind, mismatch_kinds[kind]);
    $display("  design: %0d joins (%0d with the add condition), %0d adds after the first",
             join_decisions, join_decisions_loaded, adds_after_join);
    $display("  adds in a join decision, design or model: %0d", adds_with_join);
    if (join_decisions_loaded == 0) directed_error("no join started with the add condition true");
    if (adds_after_join == 0)
      directed_error("the SHED channel was never added after the join started");
    if (mismatch_kinds.size() != 0) begin
      $display("TEST FAILED: outputs differ from the model");
      $error("model and design differ");
    end else if (directed_errors.size() != 0) begin
      $display("TEST FAILED: %0d directed checks failed", directed_errors.size());
      $error("directed check failed");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  endfunction

  // Reset while the rail regulates, then restart from the first cycle after it
  task automatic release_reset();
    inputs_t in = make_idle_inputs();
    apply_inputs(in);
    #1 rst_n = 1'b1;
    model.step(in);
  endtask

  task automatic mid_reset();
    cfg_next = random_cfg();
    load_segment();
    seq_state = SEQ_PREBIAS;
    run_us(between(10, 30));
    seq_state = SEQ_RAMP;
    seq_run   = 1'b1;
    run_us(between(5, 20));
    seq_state  = SEQ_REGULATE;
    fault_rate = 200;
    run_periods(between(5, 30));
    @(negedge clk);
    rst_n = 1'b0;
    model.reset();
    seq_state = SEQ_OFF;
    seq_run = 1'b0;
    seq_ramping = 1'b0;
    fault_rate = 0;
    apply_inputs(make_idle_inputs());
    repeat (3) @(negedge clk);
    release_reset();
    count("reset_in_traffic");
  endtask

  function automatic inputs_t make_idle_inputs();
    inputs_t in;
    cfg_live = cfg_next;
    in.cfg = cfg_live;
    in.clear_retired = '0;
    in.seq = '0;
    in.ref_mv = ref_mv;
    in.ready = '0;
    in.tick_us = 1'b0;
    in.itotal = 0;
    in.phase_fault = '0;
    in.period_tick = 1'b0;
    in.err = '0;
    in.duty = '0;
    in.trans = '0;
    return in;
  endfunction

  // Report and required behaviours
  function automatic void finish_run();
    string required[$] = '{
        "start",
        "stop",
        "phase_fault",
        "ready_timeout",
        "ready_lost",
        "spare_woken",
        "join_start",
        "join_done",
        "wake_active",
        "wake_shed",
        "rescue",
        "add",
        "shed",
        "over_limit",
        "skip_entry",
        "skip_exit_count",
        "skip_exit_transient",
        "skip_exit_sequencer",
        "skip_exit_disabled",
        "spare_exhausted",
        "host_clear",
        "prebias_restart",
        "wake_wait"
    };
    string missing = "";
    $display("pm_ref: %0d cycles, %0d channels, %s", cycle, NUM_CH,
             full_compare ? "every output compared" : "events and summary outputs not compared");
    foreach (model.stats[name]) $display("  model %-24s %0d", name, model.stats[name]);
    foreach (testbench_stats[name]) $display("  stimulus %-21s %0d", name, testbench_stats[name]);
    if (model.stats.exists("join_done"))
      $display(
          "  swaps %0d, sheds %0d, adds %0d, skips %0d, rescues %0d",
          model.stats["join_done"],
          model.stats.exists(
              "shed"
          ) ? model.stats["shed"] : 0,
          model.stats.exists(
              "add"
          ) ? model.stats["add"] : 0,
          model.stats.exists(
              "skip_entry"
          ) ? model.stats["skip_entry"] : 0,
          model.stats.exists(
              "rescue"
          ) ? model.stats["rescue"] : 0
      );
    foreach (required[k])
    if (!model.stats.exists(required[k])) missing = {missing, " ", required[k]};
    foreach (mismatch_kinds[kind])
    $display("  mismatch %-21s %0d cycles", kind, mismatch_kinds[kind]);
    if (mismatch_kinds.size() != 0) begin
      $display("TEST FAILED: outputs differ from the model");
      $error("model and design differ");
    end else if (missing != "") begin
      $display("TEST FAILED: never reached:%s", missing);
      $error("coverage hole");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  endfunction

  initial begin
    int unsigned seed = 1;
    int unsigned episodes = 16;
    string scope = "all";
    string scenario = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mask_draws=%d", mask_draws));
    void'($value$plusargs("compare=%s", scope));
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("trace=%d", trace_depth));
    full_compare = scope != "decisions";
    void'($value$plusargs("episodes=%d", episodes));
    void'($value$plusargs("max_mismatches=%d", max_mismatches));
    void'($value$plusargs("shown=%d", shown_per_kind));
    rng_state = 32'h9e37_79b9 ^ (seed * 32'h0101_0101) ^ NUM_CH;
    if (rng_state == 0) rng_state = 1;
    mask_rng_state = rng_state ^ 32'h5bd1_e995;
    if (mask_rng_state == 0) mask_rng_state = 1;
    model = new();
    foreach (ready_kind[k]) begin
      ready_kind[k] = READY_NORMAL;
      ready_left[k] = 0;
      ready_off_left[k] = 0;
      forced_delay[k] = -1;
    end
    cfg_next = random_cfg();
    rst_n = 1'b0;
    apply_inputs(make_idle_inputs());
    repeat (4) @(negedge clk);
    release_reset();

    if (scenario == "exhaust_clear") begin
      exhaust_then_clear();
      finish_directed();
    end
    if (scenario == "add_during_join") begin
      add_during_join();
      finish_add_during_join();
    end
    for (int unsigned index = 0; index < episodes; index++) begin
      episode(index);
      if (index == episodes / 2) mid_reset();
    end
    finish_run();
  end

  function automatic void finish_directed();
    foreach (mismatch_kinds[kind])
    $display("  mismatch %-21s %0d cycles", kind, mismatch_kinds[kind]);
    if (mismatch_kinds.size() != 0) begin
      $display("TEST FAILED: outputs differ from the model");
      $error("model and design differ");
    end else if (!model.stats.exists("spare_exhausted") || !model.stats.exists("host_clear")) begin
      $display("TEST FAILED: the scenario did not reach its exhaustion and clear");
      $error("scenario not reached");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

endmodule
