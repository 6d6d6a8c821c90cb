// Duty words and phase-manager outputs of the top against the reference models

class tk_model_check_base;

  longint unsigned words_compared;
  longint unsigned words_skipped;
  longint unsigned word_errors;
  longint unsigned hold_checks;
  longint unsigned pm_cycles;
  longint unsigned pm_skipped;
  longint unsigned pm_role_changes;
  longint unsigned pm_n_changes;
  longint unsigned pm_errors;
  bit regulated;
  string skip_reason;
  bit skip_seen[string];
  int unsigned max_reports = 12;

  // Comparisons stop while a test runs a mode the models do not cover
  function void pause(string reason);
    skip_reason = reason;
    skip_seen[reason] = 1'b1;
  endfunction

  function void resume();
    skip_reason = "";
  endfunction

  virtual function void observe(longint cycle, logic rst_n, logic adc_valid, adc_err_t adc_error);
  endfunction

  // Counts of every test, and an error for a regulating test that compared nothing
  function void report(tk_scoreboard sb);
    string reasons = "";
    foreach (skip_seen[r]) reasons = {reasons, " '", r, "'"};
    $display("MODEL duty words: %0d compared, %0d skipped, %0d differ; %0d hold cycles checked",
             words_compared, words_skipped, word_errors, hold_checks);
    $display("MODEL phase manager: %0d cycles compared, %0d skipped, %0d role changes, %0d N changes, %0d differ",
             pm_cycles, pm_skipped, pm_role_changes, pm_n_changes, pm_errors);
    if (reasons != "") $display("MODEL skipped in:%s", reasons);
    sb.check(word_errors == 0, "model_duty_words", $sformatf("%0d words differ", word_errors));
    sb.check(pm_errors == 0, "model_phase_manager", $sformatf("%0d cycles differ", pm_errors));
    if (regulated) begin
      sb.check(words_compared > 0, "model_words_compared", "regulated, but no duty word compared");
      sb.check(pm_cycles > 0, "model_pm_compared", "regulated, but no phase-manager cycle compared");
    end
  endfunction

endclass

class tk_model_check #(
    int unsigned NUM_CH = LARGE_NUM_CH
) extends tk_model_check_base;

  typedef tk_ref_pm#(NUM_CH) pm_model_t;
  typedef pm_model_t::inputs_t pm_inputs_t;

  // Cycles the internal reset lags rst_n, through the reset synchronizer
  localparam int unsigned RESET_LAG = 4;

  typedef struct {
    logic adc_valid;
    adc_err_t adc_error;
    cfg_vloop_t cfg;
    logic ref_step;
    logic hold_any;
    logic pm_hold;
    duty_preload_t seq_preload;
    duty_preload_t trans_preload;
    duty_preload_t pm_preload;
    ref_ff_t seq_ff;
    logic ff_hold;
    longint ff_pending;
    logic limited;
    logic [MAX_CH-1:0] oc_fast;
    itot_t itotal;
    logic period_tick;
    duty_preload_t duty_s6;
    trim_t trim[NUM_CH];
    int correction[NUM_CH];
    pm_dpwm_t pm_ctrl;
    role_e role[NUM_CH];
    duty_t chan_duty[NUM_CH];
    logic skipping;
    logic run;
    logic seq_hold;
    logic ramping;
  } obs_t;

  typedef struct {
    longint start;
    adc_err_t value;
    logic started;
    err_sample_t filtered;
    int error;
  } sample_t;

  typedef struct {
    logic is_preload;
    longint key;
    duty_t duty;
  } pending_t;

  typedef struct {
    duty_t duty;
    logic from_sample;
    longint start;
  } emission_t;

  virtual tk_obs_if oif;
  tk_reg_model regs;
  tk_ref_comp comp;
  pm_model_t pm;

  obs_t history[longint];
  sample_t samples[longint];
  pending_t pending[$];
  emission_t model_emit[longint];
  longint last_start;
  int unsigned since_reset;

  // AVP request
  logic avp_running;
  longint avp_tick;
  longint avp_product;
  logic avp_product_known;
  logic [17:0] avp_gain_taken;
  itot_t avp_itotal_taken;

  // Phase manager
  bit pm_diverged;
  role_e last_role[NUM_CH];
  int unsigned last_n;

  function new(virtual tk_obs_if oif, tk_reg_model regs);
    this.oif = oif;
    this.regs = regs;
    comp = new();
    pm = new();
    clear();
  endfunction

  function void clear();
    history.delete();
    samples.delete();
    pending.delete();
    model_emit.delete();
    last_start = -1000;
    avp_running = 1'b0;
    avp_product_known = 1'b0;
    since_reset = 0;
    comp.reset();
    pm.reset();
    foreach (last_role[k]) last_role[k] = ROLE_OFF;
    last_n = 0;
    pm_diverged = 1'b0;
  endfunction

  function void fail(string text);
    word_errors++;
    if (word_errors <= max_reports) $display("[%0t] MODEL MISMATCH %s", $time, text);
  endfunction

  function logic blocked(longint cycle);
    obs_t o;
    if (!history.exists(cycle)) return 1'b0;
    o = history[cycle];
    return o.hold_any || o.seq_preload.valid || o.trans_preload.valid || o.pm_preload.valid;
  endfunction

  function logic blocked_range(longint first, longint last);
    for (longint k = first; k <= last; k++) if (blocked(k)) return 1'b1;
    return 1'b0;
  endfunction

  // A drop in cycle k frees the schedule from k + 1, no admission from cycle 3
  function longint schedule_free(longint first);
    for (int k = 1; k <= 10; k++) begin
      if (blocked(first + k)) return first + k + 1;
      if (k == 2 && !samples[first].filtered.valid) return first + 3;
    end
    return first + 11;
  endfunction

  function logic admitted(sample_t s);
    return s.started && s.filtered.valid && !blocked_range(s.start + 1, s.start + 2);
  endfunction

  function logic uses_multiplier_b(longint cycle);
    foreach (samples[start]) begin
      longint offset = cycle - start;
      if (offset != 7 && offset != 9) continue;
      if (!admitted(samples[start])) continue;
      if (blocked_range(start + 1, cycle - 1)) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function obs_t sample_obs(logic adc_valid, adc_err_t adc_error);
    obs_t o;
    o.adc_valid = adc_valid;
    o.adc_error = adc_error;
    o.cfg = oif.cfg_vloop;
    o.ref_step = oif.seq_ctrl.ref_step;
    o.pm_hold = oif.pm_hold;
    o.hold_any = oif.seq_ctrl.hold | oif.trans_ctrl.hold | oif.pm_hold;
    o.seq_preload = oif.seq_preload;
    o.trans_preload = oif.trans_preload;
    o.pm_preload = oif.pm_preload;
    o.seq_ff = oif.seq_ff;
    o.ff_hold = 1'b0;
    o.ff_pending = 0;
    o.limited = 1'b0;
    o.oc_fast = oif.oc_fast;
    o.itotal = oif.itotal;
    o.period_tick = oif.period_tick;
    o.duty_s6 = oif.duty_s6;
    o.pm_ctrl = oif.pm_ctrl;
    for (int k = 0; k < NUM_CH; k++) begin
      o.trim[k] = oif.trim[k];
      o.correction[k] = int'(oif.correction[k]);
      o.role[k] = oif.role[k];
      o.chan_duty[k] = oif.chan_duty[k];
    end
    o.skipping = skip_reason != "";
    o.run = oif.seq_ctrl.run;
    o.seq_hold = oif.seq_ctrl.hold;
    o.ramping = oif.seq_ctrl.ramping;
    return o;
  endfunction

  virtual function void observe(longint cycle, logic rst_n, logic adc_valid, adc_err_t adc_error);
    obs_t o;
    logic avp_was_running;
    longint c = cycle;

    if (rst_n !== 1'b1) begin
      clear();
      return;
    end
    if (since_reset < RESET_LAG) begin
      since_reset++;
      pm.step(pm_inputs());
      return;
    end
    o = sample_obs(adc_valid, adc_error);
    history[c] = o;
    if (oif.seq_ctrl.state == SEQ_REGULATE) regulated = 1'b1;

    compare_pm(o);
    pm.step(pm_inputs());

    // Spike filter in cycle 1, or a reference step without a sample there
    if (samples.exists(c - 1)) samples[c-1].filtered = comp.filter(samples[c-1].value, o.ref_step, o.cfg);
    else if (o.ref_step) comp.step_reference(o.cfg);
    comp.end_cycle();

    // e[n] with the AVP correction of cycle 2
    if (samples.exists(c - 2) && samples[c-2].filtered.valid)
      samples[c-2].error = comp.error_of(samples[c-2].filtered.err, o.cfg);

    // AVP request
    avp_was_running = avp_running;
    if (avp_running) begin
      if (c == avp_tick + 2 && !avp_product_known) begin
        avp_product = uses_multiplier_b(c) ? c + 1 : c;
        avp_product_known = 1'b1;
      end
      if (avp_product_known && c == avp_product) begin
        avp_gain_taken   = o.cfg.avp_gain;
        avp_itotal_taken = o.itotal;
      end
      if (o.pm_hold && c >= avp_tick + 1) begin
        avp_running = 1'b0;
      end else if (avp_product_known && c == avp_product + 1) begin
        comp.avp_update(avp_gain_taken, avp_itotal_taken);
        avp_running = 1'b0;
      end
    end
    if (o.period_tick && !avp_was_running) begin
      avp_running = 1'b1;
      avp_tick = c;
      avp_product_known = 1'b0;
    end

    // Preloads go ahead of a sample in the same cycle
    if (o.seq_preload.valid || o.trans_preload.valid || o.pm_preload.valid) begin
      pending_t t;
      t.is_preload = 1'b1;
      t.key = c;
      t.duty = o.seq_preload.valid ? o.seq_preload.duty
             : o.trans_preload.valid ? o.trans_preload.duty : o.pm_preload.duty;
      pending.push_back(t);
    end
    if (o.adc_valid) begin
      sample_t  s;
      pending_t t;
      s.start = c;
      s.value = o.adc_error;
      s.started = !samples.exists(last_start) || (c >= schedule_free(last_start));
      s.filtered = '0;
      s.error = 0;
      if (s.started) last_start = c;
      samples[c] = s;
      t.is_preload = 1'b0;
      t.key = c;
      t.duty = '0;
      pending.push_back(t);
    end

    track_feed_forward(c);
    process_pending(c);
    compare_registers(c - 11);

    if (history.exists(c - 64)) history.delete(c - 64);
    if (samples.exists(c - 64)) samples.delete(c - 64);
    if (model_emit.exists(c - 64)) model_emit.delete(c - 64);
  endfunction

  // Feed-forward in real time: a step is applied a cycle after it is sent, and
  // the commit of the sample from c - 10 or a preload sent in c - 1 restarts F
  function void track_feed_forward(longint c);
    logic apply;
    logic restart;
    logic sample;
    logic extend;
    int step;
    apply = history.exists(c - 1) && history[c-1].seq_ff.valid;
    step = apply ? int'(history[c-1].seq_ff.step) : 0;
    restart = history.exists(c - 1) && (history[c-1].seq_preload.valid
        || history[c-1].trans_preload.valid || history[c-1].pm_preload.valid);
    if (samples.exists(c - 10) && admitted(samples[c-10]) && !blocked_range(c - 9, c)) restart = 1'b1;
    history[c].ff_hold = comp.ff_holding();
    sample = samples.exists(c - 2) && samples[c-2].filtered.valid;
    extend = comp.catch_up_edge(history[c].run, history[c].seq_preload.valid && history[c].seq_hold,
                                history[c].ramping, sample, sample ? int'(samples[c-2].filtered.err) : 0);
    history[c].ff_pending = comp.ff_edge(apply, step, restart, extend);
    track_current_limit(c);
  endfunction

  // Current limit of the integrator: the flag in cycle c, then the edge that closes it
  function void track_current_limit(longint c);
    logic [tk_ref_comp::MAX_CHANNELS-1:0] active;
    logic [tk_ref_comp::MAX_CHANNELS-1:0] cut;
    active = '0;
    cut = '0;
    for (int k = 0; k < NUM_CH; k++) begin
      active[k] = history[c].role[k] == ROLE_ACTIVE;
      cut[k] = history[c].oc_fast[k];
    end
    history[c].limited = comp.current_limited();
    comp.limit_edge(history[c].period_tick, cut, active);
  endfunction

  function void process_pending(longint c);
    while (pending.size() > 0) begin
      pending_t t = pending[0];
      if (t.is_preload) begin
        emission_t e;
        duty_preload_t out;
        if (c < t.key + 2) return;
        out = comp.preload(t.duty, history[t.key+1].cfg);
        e.duty = out.duty;
        e.from_sample = 1'b0;
        e.start = t.key;
        model_emit[t.key+2] = e;
      end else begin
        if (c < t.key + 12) return;
        apply_sample(samples[t.key]);
      end
      void'(pending.pop_front());
    end
  endfunction

  function void apply_sample(sample_t s);
    tk_ref_comp::sample_result_t result;
    logic emit;
    logic commit;
    longint c0 = s.start;
    if (!admitted(s)) return;
    emit = !blocked_range(c0 + 1, c0 + 5);
    commit = !blocked_range(c0 + 1, c0 + 10);

    // Coefficients as the host left them; the bank in use cannot be written while the rail runs.
    // The coefficient port follows the active CTRL, a cycle ahead of cfg_vloop, so a commit in
    // the capture cycle already sets the bank of this sample: cfg_vloop shows it in c0 + 2.
    for (int b = 0; b < COEF_BANKS; b++)
    for (int w = 0; w < COEF_WORDS; w++) comp.coef[b][w] = int'(coef_t'(regs.coef[b][w]));
    result = comp.compensate(s.error, int'(history[c0+2].cfg.bank_sel), history[c0+5].cfg, emit,
                             commit, history[c0+6].ff_hold, history[c0+10].ff_pending,
                             history[c0+9].cfg.duty_min, history[c0+9].cfg.duty_max,
                             history[c0+6].limited);
    if (emit) begin
      emission_t e;
      e.duty = result.duty;
      e.from_sample = 1'b1;
      e.start = c0;
      model_emit[c0+6] = e;
    end
  endfunction

  // Mixer: clamp(u + trim + correction, 0, 4095), a JOINING channel limited to join_duty
  function duty_t mixed(duty_t u, obs_t at, int k);
    int value = int'(u) + int'(at.trim[k]) + at.correction[k];
    if (value < 0) value = 0;
    if (value > 4095) value = 4095;
    if (at.role[k] == ROLE_JOINING && at.pm_ctrl.join_valid && value > int'(at.pm_ctrl.join_duty))
      value = int'(at.pm_ctrl.join_duty);
    return duty_t'(value);
  endfunction

  // Channel duty registers in cycle g: cleared after a cycle with run low,
  // otherwise written from an update in cycle g - 1 or held
  function void compare_registers(longint g);
    longint h = g - 1;
    obs_t now;
    if (!history.exists(g) || !history.exists(h)) return;
    now = history[g];
    if (history[h].run !== 1'b1) begin
      if (model_emit.exists(h) && history[h].duty_s6.valid !== 1'b1 && !now.skipping) begin
        fail($sformatf("cycle %0d: no duty update, expected %0d (%s at %0d)", h,
                       model_emit[h].duty, model_emit[h].from_sample ? "sample" : "preload",
                       model_emit[h].start));
      end
      if (!model_emit.exists(h) && history[h].duty_s6.valid === 1'b1 && !now.skipping)
        fail($sformatf("cycle %0d: duty update %0d, none expected", h, history[h].duty_s6.duty));
      if (!now.skipping) begin
        hold_checks++;
        for (int k = 0; k < NUM_CH; k++) begin
          if (now.chan_duty[k] !== '0) begin
            fail($sformatf("cycle %0d: channel %0d duty %0d with run low, expected 0", g, k,
                           now.chan_duty[k]));
          end
        end
      end
    end else if (model_emit.exists(h)) begin
      emission_t e = model_emit[h];
      if (history[h].duty_s6.valid !== 1'b1) begin
        if (!now.skipping) begin
          fail($sformatf("cycle %0d: no duty update, expected %0d (%s at %0d)", h, e.duty,
                         e.from_sample ? "sample" : "preload", e.start));
        end
      end
      for (int k = 0; k < NUM_CH; k++) begin
        duty_t want = mixed(e.duty, history[h], k);
        if (now.skipping) begin
          words_skipped++;
        end else begin
          words_compared++;
          if (now.chan_duty[k] !== want) begin
            fail($sformatf(
                 "cycle %0d: channel %0d duty %0d, expected %0d (u %0d from %s at %0d, trim %0d, role %s, join %0b/%0d, duty_s6 %0b/%0d)",
                 g, k, now.chan_duty[k], want, e.duty, e.from_sample ? "sample" : "preload",
                 e.start, history[h].trim[k], history[h].role[k].name(),
                 history[h].pm_ctrl.join_valid, history[h].pm_ctrl.join_duty,
                 history[h].duty_s6.valid, history[h].duty_s6.duty));
          end
        end
      end
    end else begin
      if (history[h].duty_s6.valid === 1'b1 && !now.skipping)
        fail($sformatf("cycle %0d: duty update %0d, none expected", h, history[h].duty_s6.duty));
      if (!now.skipping) begin
        hold_checks++;
        for (int k = 0; k < NUM_CH; k++) begin
          if (now.chan_duty[k] !== history[h].chan_duty[k]) begin
            fail($sformatf("cycle %0d: channel %0d duty moved from %0d to %0d with no update", g, k,
                           history[h].chan_duty[k], now.chan_duty[k]));
          end
        end
      end
    end
  endfunction

  function pm_inputs_t pm_inputs();
    pm_inputs_t in;
    in.cfg = oif.cfg_phase;
    in.clear_retired = oif.cmd.clear_retired[NUM_CH-1:0];
    in.seq = oif.seq_ctrl;
    in.ref_mv = oif.seq_status.ref_mv;
    in.ready = oif.ready[NUM_CH-1:0];
    in.tick_us = oif.tick_us;
    in.itotal = int'(oif.itotal);
    in.phase_fault = oif.bal_fault[NUM_CH-1:0] | oif.prot_fault[NUM_CH-1:0];
    in.period_tick = oif.period_tick;
    in.err = oif.err_s2;
    in.duty = oif.duty_s6;
    in.trans = oif.trans_ctrl;
    return in;
  endfunction

  function string roles_text(input role_e roles[NUM_CH]);
    string text = "";
    foreach (roles[k]) text = {text, $sformatf(" %0d:%s", k, roles[k].name())};
    return text;
  endfunction

  // Registered outputs of the phase manager against the model, roles and N first
  function void compare_pm(obs_t o);
    pm_model_t::outputs_t want = pm.out;
    string diff = "";
    if (pm_diverged) return;
    if (o.skipping) begin
      pm_skipped++;
      return;
    end
    pm_cycles++;
    for (int k = 0; k < NUM_CH; k++)
    if (o.role[k] !== want.role[k])
      diff = {diff, $sformatf(" role[%0d] %s expected %s", k, o.role[k].name(), want.role[k].name())};
    if (oif.bias[NUM_CH-1:0] !== want.bias) diff = {diff, $sformatf(" bias %b expected %b", oif.bias[NUM_CH-1:0], want.bias)};
    if (oif.n_active !== 4'(want.n_active))
      diff = {diff, $sformatf(" N %0d expected %0d", oif.n_active, want.n_active)};
    if (o.pm_ctrl.skip_mode !== want.ctrl.skip_mode) diff = {diff, " skip_mode"};
    if (o.pm_ctrl.join_valid !== want.ctrl.join_valid) diff = {diff, " join_valid"};
    if (want.ctrl.join_valid && o.pm_ctrl.join_duty !== want.ctrl.join_duty)
      diff = {diff, $sformatf(" join_duty %0d expected %0d", o.pm_ctrl.join_duty, want.ctrl.join_duty)};
    if (o.pm_hold !== want.hold) diff = {diff, " hold"};
    if (o.pm_preload.valid !== want.preload.valid
        || (want.preload.valid && o.pm_preload.duty !== want.preload.duty))
      diff = {diff, $sformatf(" preload %0b/%0d expected %0b/%0d", o.pm_preload.valid,
                              o.pm_preload.duty, want.preload.valid, want.preload.duty)};
    if (diff != "") begin
      pm_errors++;
      pm_diverged = 1'b1;
      $display("[%0t] MODEL PHASE MANAGER MISMATCH%s", $time, diff);
      $display("  model roles:%s", roles_text(want.role));
      $display("  seen roles: %s", roles_text(o.role));
      $display("  phase-manager comparison stops here, the model no longer shares the design's state");
      return;
    end
    for (int k = 0; k < NUM_CH; k++) if (o.role[k] != last_role[k]) pm_role_changes++;
    if (oif.n_active != last_n) pm_n_changes++;
    foreach (last_role[k]) last_role[k] = o.role[k];
    last_n = oif.n_active;
  endfunction

endclass
