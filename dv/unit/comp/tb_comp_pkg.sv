// Compensator testbench scoreboard
package tb_comp_pkg;
  import tk_pkg::*;

  `include "tk_ref_comp.sv"

  // Everything the monitor sees in one cycle
  typedef struct {
    longint cycle;
    logic rst_n;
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
    logic [MAX_CH-1:0] oc_fast;
    logic [MAX_CH-1:0] active;
    logic limited;
    itot_t itotal;
    logic period_tick;
    logic coef_rd;
    coef_addr_t coef_addr;
    logic idle;
    err_sample_t err_s2;
    duty_preload_t duty_s6;
    vloop_status_t status;
    logic gate_en;
    logic tmr_err;
  } comp_obs_t;

  typedef struct {
    longint start;
    adc_err_t value;
    logic started;
    err_sample_t filtered;
    int error;
    logic committed;
  } sample_rec_t;

  typedef struct {
    logic   is_preload;
    longint key;
    duty_t  duty;
  } transaction_t;

  typedef struct {
    duty_t  duty;
    logic   clamp_hi;
    logic   clamp_lo;
    logic   from_sample;
    longint start;
  } emission_t;

  class comp_scoreboard;
    tk_ref_comp model;
    int unsigned errors;
    int unsigned max_reports = 20;

    comp_obs_t history[longint];
    sample_rec_t samples[longint];
    transaction_t pending[$];
    err_sample_t expected_err[longint];
    emission_t model_emit[longint];
    duty_preload_t dut_emit[longint];
    int unsigned expected_sat[longint];
    longint last_start;

    // AVP request tracking
    logic avp_running;
    longint avp_tick;
    longint avp_product;
    logic avp_product_known;
    logic [17:0] avp_gain_taken;
    itot_t avp_itotal_taken;

    // Figures
    int unsigned err_checked;
    int unsigned emissions_checked;
    int unsigned samples_committed;
    int unsigned samples_emitted;
    int unsigned samples_dropped;
    int unsigned samples_skipped;
    int unsigned preloads_applied;
    int unsigned avp_updates;
    int unsigned clamp_hi_seen;
    int unsigned clamp_lo_seen;
    int unsigned saturated_samples;
    int unsigned seeds_seen;
    int unsigned replaced_seen;
    int unsigned discarded_seen;
    int unsigned idle_gaps_checked;
    int unsigned ff_applied;
    int unsigned ff_folded;
    int unsigned ff_limited_seen;
    int unsigned integrator_holds;
    int unsigned limit_holds;
    int unsigned limit_passes;

    // DUT duty of each sample, for the lfilter comparison
    duty_t sample_duty[longint];

    function new();
      model  = new();
      errors = 0;
      clear();
      err_checked = 0;
      emissions_checked = 0;
      samples_committed = 0;
      samples_emitted = 0;
      samples_dropped = 0;
      samples_skipped = 0;
      preloads_applied = 0;
      avp_updates = 0;
      clamp_hi_seen = 0;
      clamp_lo_seen = 0;
      saturated_samples = 0;
      seeds_seen = 0;
      replaced_seen = 0;
      discarded_seen = 0;
      idle_gaps_checked = 0;
      ff_applied = 0;
      ff_folded = 0;
      ff_limited_seen = 0;
      integrator_holds = 0;
      limit_holds = 0;
      limit_passes = 0;
    endfunction

    function void clear();
      history.delete();
      samples.delete();
      pending.delete();
      expected_err.delete();
      model_emit.delete();
      dut_emit.delete();
      expected_sat.delete();
      last_start = -1000;
      avp_running = 1'b0;
      avp_product_known = 1'b0;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= max_reports) $error("comp scoreboard: %s", text);
    endfunction

    // Hold or preload in a cycle drops a sample
    function logic blocked(longint cycle);
      comp_obs_t o;
      if (!history.exists(cycle)) return 1'b0;
      o = history[cycle];
      return o.hold_any || o.seq_preload.valid || o.trans_preload.valid || o.pm_preload.valid;
    endfunction

    function logic blocked_range(longint first, longint last);
      for (longint k = first; k <= last; k++) if (blocked(k)) return 1'b1;
      return 1'b0;
    endfunction

    // First cycle in which the schedule takes a new sample after the one that
    // started in cycle first: a drop in its cycle k frees it from cycle k + 1,
    // a sample not admitted in cycle 2 from cycle 3, otherwise from cycle 11
    function longint schedule_free(longint first);
      sample_rec_t s;
      s = samples[first];
      for (int k = 1; k <= 10; k++) begin
        if (blocked(first + k)) return first + k + 1;
        if (k == 2 && !s.filtered.valid) return first + 3;
      end
      return first + 11;
    endfunction

    function logic admitted(sample_rec_t s);
      return s.started && s.filtered.valid && !blocked_range(s.start + 1, s.start + 2);
    endfunction

    // A running sample takes multiplier B in its cycles 7 and 9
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

    function void reset_seen();
      model.reset();
      clear();
    endfunction

    function void observe(comp_obs_t o);
      longint c = o.cycle;
      logic   avp_was_running;

      if (!o.rst_n) begin
        if (o.err_s2.valid || o.duty_s6.valid)
          fail($sformatf("cycle %0d: output valid in reset", c));
        reset_seen();
        return;
      end
      history[c] = o;

      // Filtered sample, cycle 2
      if (expected_err.exists(c)) begin
        err_checked++;
        // The payload of a discarded sample is not specified
        if (o.err_s2.valid !== expected_err[c].valid
            || (expected_err[c].valid && o.err_s2 !== expected_err[c])) begin
          fail($sformatf(
               "cycle %0d: err_s2 {valid %0b seed %0b err %0d}, expected {%0b %0b %0d}",
               c,
               o.err_s2.valid,
               o.err_s2.seed,
               o.err_s2.err,
               expected_err[c].valid,
               expected_err[c].seed,
               expected_err[c].err
               ));
        end
        expected_err.delete(c);
      end else if (o.err_s2.valid !== 1'b0) begin
        fail($sformatf("cycle %0d: err_s2 valid with no sample in cycle 2", c));
      end

      if (o.duty_s6.valid === 1'b1) dut_emit[c] = o.duty_s6;
      else if (o.duty_s6.valid !== 1'b0) fail($sformatf("cycle %0d: duty_s6.valid unknown", c));

      // Spike filter in cycle 1, or a reference step without a sample there
      if (samples.exists(c - 1)) begin
        err_sample_t filtered = model.filter(samples[c-1].value, o.ref_step, o.cfg);
        samples[c-1].filtered = filtered;
        expected_err[c+1] = filtered;
        if (!filtered.valid) discarded_seen++;
        else if (filtered.seed) seeds_seen++;
        else if (filtered.err != samples[c-1].value) replaced_seen++;
      end else if (o.ref_step) begin
        model.step_reference(o.cfg);
      end
      model.end_cycle();

      // e[n] from the AVP correction of cycle 2
      if (samples.exists(c - 2) && samples[c-2].filtered.valid) begin
        samples[c-2].error = model.error_of(samples[c-2].filtered.err, o.cfg);
      end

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
          model.avp_update(avp_gain_taken, avp_itotal_taken);
          avp_updates++;
          avp_running = 1'b0;
          if (!o.gate_en || (history.exists(c - 1) && !history[c-1].gate_en)) begin
            fail($sformatf("cycle %0d: gate enable low in an AVP product or update cycle", c));
          end
        end
      end
      if (o.period_tick && !avp_was_running) begin
        avp_running = 1'b1;
        avp_tick = c;
        avp_product_known = 1'b0;
      end

      // New transactions, a preload ahead of a sample in the same cycle
      if (o.seq_preload.valid || o.trans_preload.valid || o.pm_preload.valid) begin
        transaction_t t;
        t.is_preload = 1'b1;
        t.key = c;
        t.duty = o.seq_preload.valid ? o.seq_preload.duty
               : o.trans_preload.valid ? o.trans_preload.duty : o.pm_preload.duty;
        pending.push_back(t);
      end
      if (o.adc_valid) begin
        sample_rec_t  s;
        transaction_t t;
        s.start = c;
        s.value = o.adc_error;
        s.started = !samples.exists(last_start) || (c >= schedule_free(last_start));
        s.filtered = '0;
        s.error = 0;
        s.committed = 1'b0;
        if (s.started) last_start = c;
        else samples_skipped++;
        samples[c] = s;
        t.is_preload = 1'b0;
        t.key = c;
        t.duty = '0;
        pending.push_back(t);
      end

      track_feed_forward(c);
      process_pending(c);
      compare_emissions(c - 12);
      check_idle_gap(c - 14);

      if (expected_sat.exists(c)) begin
        if (o.status.sat_count !== 16'(expected_sat[c])) begin
          fail($sformatf(
               "cycle %0d: sat_count %0d, expected %0d", c, o.status.sat_count, expected_sat[c]));
        end
        expected_sat.delete(c);
      end

      // Status and housekeeping
      if (o.status.busy !== !o.idle)
        fail($sformatf("cycle %0d: busy is not the inverse of idle", c));
      if (history.exists(
              c - 2
          ) && history[c-2].cfg.bank_sel == o.cfg.bank_sel && history[c-1].cfg.bank_sel ==
              o.cfg.bank_sel && o.status.bank_active !== o.cfg.bank_sel) begin
        fail($sformatf(
             "cycle %0d: bank_active %0b, bank_sel %0b", c, o.status.bank_active, o.cfg.bank_sel));
      end
      if (o.tmr_err !== 1'b0) fail($sformatf("cycle %0d: voted register disagreement", c));
      if (o.coef_rd === 1'b1 && o.coef_addr == COEF_SPARE)
        fail($sformatf("cycle %0d: SPARE read", c));

      if (history.exists(c - 64)) history.delete(c - 64);
      if (samples.exists(c - 64)) samples.delete(c - 64);
    endfunction

    // Feed-forward in real time: a step sent in c - 1 is applied at the end of
    // c, and the commit of the sample from c - 10 or a preload sent in c - 1
    // restarts F at that edge
    function void track_feed_forward(longint c);
      logic apply;
      logic restart;
      int step;
      apply = history.exists(c - 1) && history[c-1].seq_ff.valid;
      step = apply ? int'(history[c-1].seq_ff.step) : 0;
      restart = history.exists(c - 1) && (history[c-1].seq_preload.valid
          || history[c-1].trans_preload.valid || history[c-1].pm_preload.valid);
      if (samples.exists(c - 10) && admitted(samples[c-10]) && !blocked_range(c - 9, c))
        restart = 1'b1;
      history[c].ff_hold = model.ff_holding();
      history[c].ff_pending = model.ff_edge(apply, step, restart);
      history[c].limited = model.current_limited();
      model.limit_edge(history[c].period_tick, history[c].oc_fast, history[c].active);
      if (apply) begin
        ff_applied++;
        if (history[c].gate_en !== 1'b1)
          fail($sformatf("cycle %0d: gate enable low while a feed-forward step is applied", c));
      end
    endfunction

    function void process_pending(longint c);
      while (pending.size() > 0) begin
        transaction_t t = pending[0];
        if (t.is_preload) begin
          if (c < t.key + 2) return;
          apply_preload(t);
        end else begin
          if (c < t.key + 12) return;
          apply_sample(samples[t.key]);
        end
        void'(pending.pop_front());
      end
    endfunction

    function void apply_preload(transaction_t t);
      duty_preload_t out = model.preload(t.duty, history[t.key+1].cfg);
      emission_t emit;
      emit.duty = out.duty;
      emit.clamp_hi = model.status_clamp_hi;
      emit.clamp_lo = model.status_clamp_lo;
      emit.from_sample = 1'b0;
      emit.start = t.key;
      model_emit[t.key+2] = emit;
      preloads_applied++;
      if (!history[t.key+1].gate_en || !history[t.key+2].gate_en) begin
        fail($sformatf("cycle %0d: gate enable low while a preload is applied", t.key + 1));
      end
    endfunction

    function void apply_sample(sample_rec_t s);
      tk_ref_comp::sample_result_t result;
      logic emit;
      logic commit;
      longint c0 = s.start;
      coef_addr_t reads[7] = '{COEF_KD, COEF_SHIFT, COEF_KI, COEF_P1, COEF_R1, COEF_P2, COEF_R2};

      if (!admitted(s)) begin
        if (s.started && s.filtered.valid) samples_dropped++;
        return;
      end
      emit = !blocked_range(c0 + 1, c0 + 5);
      commit = !blocked_range(c0 + 1, c0 + 10);
      result = model.compensate(s.error, int'(history[c0+1].cfg.bank_sel), history[c0+5].cfg, emit,
                                commit, history[c0+6].ff_hold, history[c0+10].ff_pending,
                                history[c0+9].cfg.duty_min, history[c0+9].cfg.duty_max,
                                history[c0+6].limited);
      if (commit && history[c0+6].ff_hold) integrator_holds++;
      if (commit && history[c0+6].limited && !history[c0+6].ff_hold) begin
        if (s.error > 0) limit_holds++;
        else if (s.error < 0) limit_passes++;
      end
      if (commit && history[c0+10].ff_pending != 0) begin
        if (result.ff_limited) ff_limited_seen++;
        else ff_folded++;
      end
      if (emit) begin
        emission_t e;
        e.duty = result.duty;
        e.clamp_hi = result.clamp_hi;
        e.clamp_lo = result.clamp_lo;
        e.from_sample = 1'b1;
        e.start = c0;
        model_emit[c0+6] = e;
        samples_emitted++;
        if (result.clamp_hi) clamp_hi_seen++;
        if (result.clamp_lo) clamp_lo_seen++;
      end
      if (!commit) begin
        samples_dropped++;
        return;
      end
      samples_committed++;
      samples[c0].committed = 1'b1;
      if (result.saturated) saturated_samples++;
      expected_sat[c0+13] = model.sat_count;

      // Coefficient reads of the schedule
      for (int k = 0; k < 7; k++) begin
        comp_obs_t o = history[c0+1+k];
        if (o.coef_rd !== 1'b1 || o.coef_addr !== reads[k]) begin
          fail($sformatf(
               "sample at %0d: cycle %0d coefficient read {%0b, %0d}, expected {1, %0d}",
               c0,
               1 + k,
               o.coef_rd,
               o.coef_addr,
               reads[k]
               ));
        end
      end
      for (int k = 1; k <= 10; k++) begin
        if (history[c0+k].idle !== 1'b0)
          fail($sformatf("sample at %0d: idle high in cycle %0d", c0, k));
      end
      for (int k = 2; k <= 11; k++) begin
        if (history[c0+k].gate_en !== 1'b1) begin
          fail($sformatf("sample at %0d: gate enable low in cycle %0d", c0, k));
        end
      end
    endfunction

    // After a committed sample the schedule is idle from its cycle 12, so a
    // quiet gap must show idle in cycle 13
    function void check_idle_gap(longint c0);
      if (!samples.exists(c0) || !samples[c0].committed) return;
      for (longint k = c0 + 1; k <= c0 + 13; k++) begin
        if (!history.exists(k)) return;
        if (k > c0 && history[k].adc_valid) return;
        if (k >= c0 + 8 && (history[k].period_tick || blocked(k))) return;
      end
      if (history[c0+13].idle !== 1'b1) begin
        fail($sformatf("sample at %0d: idle low in cycle 13 of a quiet gap", c0));
      end
      idle_gaps_checked++;
    endfunction

    function void compare_emissions(longint h);
      logic dut_has = dut_emit.exists(h);
      logic model_has = model_emit.exists(h);
      if (dut_has && model_has) begin
        emissions_checked++;
        if (dut_emit[h].duty !== model_emit[h].duty) begin
          fail($sformatf(
               "cycle %0d: duty_s6 %0d, expected %0d (%s at %0d)",
               h,
               dut_emit[h].duty,
               model_emit[h].duty,
               model_emit[h].from_sample ? "sample" : "preload",
               model_emit[h].start
               ));
        end
        if (model_emit[h].from_sample) sample_duty[model_emit[h].start] = dut_emit[h].duty;
      end else if (dut_has) begin
        fail($sformatf("cycle %0d: duty_s6 %0d emitted, none expected", h, dut_emit[h].duty));
      end else if (model_has) begin
        fail($sformatf(
             "cycle %0d: duty_s6 missing, expected %0d (%s at %0d)",
             h,
             model_emit[h].duty,
             model_emit[h].from_sample ? "sample" : "preload",
             model_emit[h].start
             ));
      end

      // Status follows the last emitted duty
      if (model_emit.exists(h - 1) && !model_emit.exists(h) && history.exists(h)) begin
        emission_t e = model_emit[h-1];
        vloop_status_t s = history[h].status;
        if (s.duty !== e.duty || s.clamp_hi !== e.clamp_hi || s.clamp_lo !== e.clamp_lo) begin
          fail($sformatf(
               "cycle %0d: status {duty %0d hi %0b lo %0b}, expected {%0d %0b %0b}",
               h,
               s.duty,
               s.clamp_hi,
               s.clamp_lo,
               e.duty,
               e.clamp_hi,
               e.clamp_lo
               ));
        end
      end
      if (dut_emit.exists(h - 1)) dut_emit.delete(h - 1);
      if (model_emit.exists(h - 1)) model_emit.delete(h - 1);
    endfunction

    function void report();
      $display(
          "comp scoreboard: %0d err_s2 checked, %0d duty updates checked, %0d samples committed, %0d emitted only, %0d dropped, %0d skipped",
          err_checked, emissions_checked, samples_committed, samples_emitted - samples_committed,
          samples_dropped, samples_skipped);
      $display("comp scoreboard: %0d quiet gaps with idle checked", idle_gaps_checked);
      $display(
          "comp scoreboard: %0d feed-forward steps applied, %0d sums folded, %0d stopped at a clamp, %0d integrator holds",
          ff_applied, ff_folded, ff_limited_seen, integrator_holds);
      $display(
          "comp scoreboard: current limit held %0d positive errors and passed %0d negative ones",
          limit_holds, limit_passes);
      $display(
          "comp scoreboard: %0d preloads, %0d AVP updates, %0d seeds, %0d replaced, %0d discarded, clamp hi %0d lo %0d, %0d saturated samples, %0d errors",
          preloads_applied, avp_updates, seeds_seen, replaced_seen, discarded_seen, clamp_hi_seen,
          clamp_lo_seen, saturated_samples, errors);
    endfunction

  endclass

endpackage
