// Bit-exact voltage loop at transaction level
class tk_ref_comp;

  // Binary points of the specification
  localparam int STATE_FRAC = 10;
  localparam int OPERAND_SHIFT = 6;
  localparam int OPERAND_W = 18;
  localparam int POLE_SHIFT = 11;
  localparam int ERROR_W = 10;
  localparam int AVP_SHIFT = 15;
  localparam int FF_HOLD = 256;
  localparam int MAX_CHANNELS = 8;

  typedef struct {
    logic ref_step;
    logic hold_admit;
    logic hold_emit;
    logic hold_commit;
  } sample_ctrl_t;

  typedef struct {
    tk_pkg::err_sample_t err_s2;
    logic admitted;
    logic emitted;
    logic committed;
    tk_pkg::duty_t duty;
    logic clamp_hi;
    logic clamp_lo;
    logic saturated;
    logic ff_limited;
    int error;
  } sample_result_t;

  // Coefficient banks
  int coef[tk_pkg::COEF_BANKS][tk_pkg::COEF_WORDS];

  // Spike filter
  int last_accepted;
  int replaced_count;
  int settle_count;
  int stale_cycles;
  logic seed_pending;

  // AVP correction
  int avp_corr;

  // Branch states in 2^-10 duty LSB
  longint x0;
  longint x1;
  longint x2;

  // Reference feed-forward: pending sum F and the integrator hold timer M
  longint ff_sum;
  int ff_timer;

  // Catch-up hold after a start in CCM: C, G, S and E
  bit catch_active;
  bit catch_fell;
  int catch_stale;
  int catch_lowest;

  // Current limit: channels cut since the last period tick, channels cut in
  // the period before it, and the flag that holds positive increments
  bit cut_this_period[MAX_CHANNELS];
  bit cut_last_period[MAX_CHANNELS];
  bit limited;

  // Status
  tk_pkg::duty_t status_duty;
  logic status_clamp_hi;
  logic status_clamp_lo;
  int unsigned sat_count;

  // Set by every saturating step of the current sample
  local logic clipped;

  function new();
    reset();
  endfunction

  function void reset();
    last_accepted = 0;
    replaced_count = 0;
    settle_count = 0;
    stale_cycles = 0;
    seed_pending = 1'b0;
    avp_corr = 0;
    x0 = 0;
    x1 = 0;
    x2 = 0;
    ff_sum = 0;
    ff_timer = 0;
    catch_active = 0;
    catch_fell = 0;
    catch_stale = 0;
    catch_lowest = 0;
    foreach (cut_this_period[k]) cut_this_period[k] = 0;
    foreach (cut_last_period[k]) cut_last_period[k] = 0;
    limited = 0;
    status_duty = '0;
    status_clamp_hi = 1'b0;
    status_clamp_lo = 1'b0;
    sat_count = 0;
  endfunction

  function void load_bank(int bank, tk_pkg::coef_t words[tk_pkg::COEF_WORDS]);
    foreach (words[w]) coef[bank][w] = int'(words[w]);
  endfunction

  // Arithmetic operators
  static function longint rnd(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function longint sat(longint value, int width);
    longint top = (longint'(1) <<< (width - 1)) - 1;
    longint bottom = -(longint'(1) <<< (width - 1));
    if (value > top) begin
      clipped = 1'b1;
      return top;
    end
    if (value < bottom) begin
      clipped = 1'b1;
      return bottom;
    end
    return value;
  endfunction

  function longint add(longint a, longint b);
    return sat(a + b, tk_pkg::ACC_W);
  endfunction

  // Spike filter, cycle 1 of a sample
  function tk_pkg::err_sample_t filter(tk_pkg::adc_err_t sample, logic ref_step,
                                       tk_pkg::cfg_vloop_t cfg);
    tk_pkg::err_sample_t out;
    int value = int'(sample);
    int distance;
    out = '0;

    if (ref_step) begin
      step_reference(cfg);
      return out;
    end

    // A sample delivered within a conversion time of the step was converted against the old reference
    if (settle_count > 0 || stale_cycles > 0) begin
      if (settle_count > 0) settle_count--;
      return out;
    end

    out.valid = 1'b1;
    if (seed_pending) begin
      out.seed = 1'b1;
      out.err = sample;
      last_accepted = value;
      replaced_count = 0;
      seed_pending = 1'b0;
      return out;
    end

    distance = value - last_accepted;
    if (distance < 0) distance = -distance;
    if (distance > int'(cfg.spike_thr) && replaced_count < int'(cfg.spike_max)) begin
      out.err = tk_pkg::adc_err_t'(last_accepted);
      replaced_count++;
      return out;
    end

    out.err = sample;
    last_accepted = value;
    replaced_count = 0;
    return out;
  endfunction

  // A reference step loads the settle count and the seed flag
  function void step_reference(tk_pkg::cfg_vloop_t cfg);
    settle_count = int'(cfg.settle_samples);
    stale_cycles = tk_pkg::ADC_SAMPLE_CYCLES + 1;
    seed_pending = 1'b1;
  endfunction

  // End of every clock cycle, after the filter of that cycle
  function void end_cycle();
    if (stale_cycles > 0) stale_cycles--;
  endfunction

  // AVP update from one product
  function void avp_update(logic [17:0] avp_gain, tk_pkg::itot_t itotal);
    longint product = longint'({1'b0, avp_gain[17:1]}) * longint'(itotal);
    clipped  = 1'b0;
    avp_corr = int'(sat(rnd(product, AVP_SHIFT), ERROR_W));
  endfunction

  // e[n], cycle 2
  function int error_of(tk_pkg::adc_err_t err, tk_pkg::cfg_vloop_t cfg);
    if (!cfg.avp_en) return int'(err);
    return int'(sat(longint'(err) - longint'(avp_corr), ERROR_W));
  endfunction

  // One clock edge of the feed-forward. apply is a step applied at this edge,
  // restart a commit, preload or mirror load at it. Returns F as it was before
  // the edge, which is what a commit at this edge folds into x0.
  // extend is the catch-up hold's reload of M at this edge.
  function longint ff_edge(logic apply, int step, logic restart, logic extend = 1'b0);
    longint pending = ff_sum;
    if (restart) ff_sum = apply ? longint'(step) : 0;
    else if (apply) ff_sum = saturate(ff_sum + longint'(step), tk_pkg::ACC_W);
    if (apply || extend) ff_timer = FF_HOLD;
    else if (ff_timer > 0) ff_timer--;
    return pending;
  endfunction

  // One clock edge of the catch-up hold, from the cycle before it: start is a
  // sequencer preload with its hold high, and sample a filtered sample in its
  // cycle 2 with error err. Call it ahead of ff_edge, and pass the result to
  // it as extend.
  function logic catch_up_edge(logic run, logic start, logic ramping, logic sample, int err);
    logic counts = catch_active && ff_timer == 0;
    logic new_low = sample && err < catch_lowest;
    logic reached = sample && err <= 0 && !ramping;
    logic stays = catch_fell || catch_stale < 3;
    if (!run) begin
      catch_active = 0;
      catch_fell = 0;
      catch_stale = 0;
      catch_lowest = 0;
    end else if (start || (catch_active && ramping)) begin
      catch_active = 1;
      catch_fell = 1;
      catch_stale = 0;
      catch_lowest = 255;
    end else if (catch_active) begin
      if (new_low) catch_lowest = err;
      if (counts) begin
        catch_active = stays && !reached;
        catch_stale = catch_fell ? 0 : (catch_stale + 1) % 4;
        catch_fell = new_low;
      end else begin
        catch_active = !reached;
        catch_fell = catch_fell || new_low;
      end
    end
    return counts && stays;
  endfunction

  // Integrator hold in the cycle before the next edge
  function logic ff_holding();
    return ff_timer != 0 || catch_active;
  endfunction

  // One clock edge of the current-limit window, from the period tick, the
  // channels' oc_fast flags and their ACTIVE roles in the cycle before it
  function void limit_edge(logic tick, logic [MAX_CHANNELS-1:0] cut,
                           logic [MAX_CHANNELS-1:0] active);
    int active_count = 0;
    int uncut_count = 0;
    for (int k = 0; k < MAX_CHANNELS; k++) begin
      if (tick) begin
        cut_last_period[k] = cut_this_period[k] || cut[k];
        cut_this_period[k] = cut[k];
      end else begin
        cut_this_period[k] = cut_this_period[k] || cut[k];
      end
      if (active[k]) begin
        active_count++;
        if (!cut_this_period[k] && !cut_last_period[k]) uncut_count++;
      end
    end
    limited = active_count > 0 && uncut_count == 0;
  endfunction

  // Current limit in the cycle before the next edge
  function logic current_limited();
    return limited;
  endfunction

  static function longint saturate(longint value, int width);
    longint top = (longint'(1) <<< (width - 1)) - 1;
    longint bottom = -(longint'(1) <<< (width - 1));
    if (value > top) return top;
    if (value < bottom) return bottom;
    return value;
  endfunction

  // One compensator step on e; states move only when commit is set. hold is
  // the feed-forward's integrator hold in cycle 6, ff the pending sum at the
  // commit, fold_min and fold_max the duty limits in cycle 9, and cut the
  // current limit in cycle 6.
  function sample_result_t compensate(int e, int bank, tk_pkg::cfg_vloop_t cfg, logic emit,
                                      logic commit, logic hold = 1'b0, longint ff = 0,
                                      tk_pkg::duty_t fold_min = '0, tk_pkg::duty_t fold_max = '0,
                                      logic cut = 1'b0);
    sample_result_t result;
    longint kd = coef[bank][tk_pkg::COEF_KD];
    longint ki = coef[bank][tk_pkg::COEF_KI];
    longint p1 = coef[bank][tk_pkg::COEF_P1];
    longint r1 = coef[bank][tk_pkg::COEF_R1];
    longint p2 = coef[bank][tk_pkg::COEF_P2];
    longint r2 = coef[bank][tk_pkg::COEF_R2];
    logic [17:0] shift_word = 18'(coef[bank][tk_pkg::COEF_SHIFT]);
    int shift_d = shift_word[3:0];
    int shift_ki = shift_word[7:4];
    int shift_r1 = shift_word[11:8];
    int shift_r2 = shift_word[15:12];
    logic cascade = shift_word[16];
    longint pd, xs, u_full, r, inc, x0_next, op1, op2, in2, x1_next, x2_next, x0_commit;
    longint fold, fold_hi, fold_lo;

    result = '{default: '0};
    result.error = e;
    clipped = 1'b0;

    // Output
    pd = sat(rnd(kd * e, shift_d), tk_pkg::ACC_W);
    xs = add(add(x0, x1), x2);
    u_full = add(pd, xs);
    r = rnd(u_full, STATE_FRAC);
    result.clamp_hi = r > longint'(cfg.duty_max);
    result.clamp_lo = !result.clamp_hi && r < longint'(cfg.duty_min);
    if (result.clamp_hi) result.duty = cfg.duty_max;
    else if (result.clamp_lo) result.duty = cfg.duty_min;
    else result.duty = tk_pkg::duty_t'(r);

    // Branch updates
    inc = sat(rnd(ki * e, shift_ki), tk_pkg::ACC_W);
    if (hold || ((result.clamp_hi || cut) && inc > 0) || (result.clamp_lo && inc < 0)) x0_next = x0;
    else x0_next = add(x0, inc);

    op1 = sat(rnd(x1, OPERAND_SHIFT), OPERAND_W);
    op2 = sat(rnd(x2, OPERAND_SHIFT), OPERAND_W);
    x1_next = add(sat(rnd(p1 * op1, POLE_SHIFT), tk_pkg::ACC_W),
                  sat(rnd(r1 * e, shift_r1), tk_pkg::ACC_W));
    in2 = cascade ? op1 : longint'(e);
    x2_next = add(sat(rnd(p2 * op2, POLE_SHIFT), tk_pkg::ACC_W),
                  sat(rnd(r2 * in2, shift_r2), tk_pkg::ACC_W));

    // Feed-forward fold at the commit, stopping at the sample's clamp
    fold = x0_next + ff;
    fold_hi = longint'(fold_max) <<< STATE_FRAC;
    fold_lo = longint'(fold_min) <<< STATE_FRAC;
    if (result.clamp_hi && ff > 0 && fold > fold_hi) begin
      result.ff_limited = 1'b1;
      x0_commit = (x0_next > fold_hi) ? x0_next : fold_hi;
    end else if (result.clamp_lo && ff < 0 && fold < fold_lo) begin
      result.ff_limited = 1'b1;
      x0_commit = (x0_next < fold_lo) ? x0_next : fold_lo;
    end else begin
      x0_commit = add(x0_next, ff);
    end
    result.saturated = clipped;

    if (emit) begin
      result.emitted = 1'b1;
      status_duty = result.duty;
      status_clamp_hi = result.clamp_hi;
      status_clamp_lo = result.clamp_lo;
    end
    if (commit) begin
      result.committed = 1'b1;
      x0 = x0_commit;
      x1 = x1_next;
      x2 = x2_next;
      if (clipped && sat_count < 65535) sat_count++;
    end
    return result;
  endfunction

  // Preload: the next sample gives duty plus d * e[n]
  function tk_pkg::duty_preload_t preload(tk_pkg::duty_t duty, tk_pkg::cfg_vloop_t cfg);
    tk_pkg::duty_preload_t out;
    x0 = longint'(duty) <<< STATE_FRAC;
    x1 = 0;
    x2 = 0;
    status_clamp_hi = duty > cfg.duty_max;
    status_clamp_lo = !status_clamp_hi && duty < cfg.duty_min;
    out.valid = 1'b1;
    out.duty = status_clamp_hi ? cfg.duty_max : status_clamp_lo ? cfg.duty_min : duty;
    status_duty = out.duty;
    return out;
  endfunction

  // Whole sample in one call
  function sample_result_t sample (tk_pkg::adc_err_t value, sample_ctrl_t ctrl,
                                   tk_pkg::cfg_vloop_t cfg);
    sample_result_t result;
    tk_pkg::err_sample_t filtered;
    logic admitted;

    filtered = filter(value, ctrl.ref_step, cfg);
    admitted = filtered.valid && !ctrl.hold_admit;
    if (admitted) begin
      result = compensate(error_of(filtered.err, cfg), int'(cfg.bank_sel), cfg, !ctrl.hold_emit,
                          !ctrl.hold_commit);
    end else begin
      result = '{default: '0};
    end
    result.err_s2   = filtered;
    result.admitted = admitted;
    return result;
  endfunction

endclass
