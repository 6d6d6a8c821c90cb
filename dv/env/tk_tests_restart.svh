// First pulse of every channel after each start, checked at the shared stage pins

class tk_test_first_pulse extends tk_test;

  localparam int RING = 1024;

  tk_test inner;
  int unsigned min_starts;
  bit watching;
  int unsigned starts;
  int unsigned checked;
  int unsigned excused;
  int worst_excess;

  function new(tk_env env, tk_test inner, int unsigned min_starts);
    super.new(env, "first_pulse");
    this.inner = inner;
    this.min_starts = min_starts;
  endfunction

  // Widest on-time the DPWM may give for word w, from its on-time rule
  function int on_time_bound(int w, reg_dpwm_t dpwm);
    int raw;
    int dead;
    int min_off_eff;
    int on_max;
    raw = (w >> 4) + (((w & 15) != 0) ? 1 : 0);
    if (raw == 0) return 0;
    dead = int'(dpwm.dead_time);
    min_off_eff = (int'(dpwm.min_off) > dead) ? int'(dpwm.min_off) : dead;
    on_max = ((int'(dpwm.period) < 96) ? 96 : int'(dpwm.period)) - 2 * dead - min_off_eff - 2;
    if (raw < int'(dpwm.min_on)) raw = int'(dpwm.min_on);
    if (raw > on_max) raw = on_max;
    return raw;
  endfunction

  // From each rise of run, every channel's first high interval may be no
  // wider than the largest word its register held since the first duty
  // update of that start, up to the channel's period start. A word from
  // before the start therefore counts as 0. An all-on in the window excuses
  // the pulse, because it drives every channel high on purpose.
  task watch();
    bit run_prev;
    bit armed[MAX_CH];
    bit allon_seen[MAX_CH];
    int width[MAX_CH];
    longint rise[MAX_CH];
    int fresh_max[RING][MAX_CH];
    longint start;
    longint written_from;
    longint c;
    run_prev = 1'b0;
    written_from = -1;
    start = 0;
    c = 0;
    for (int k = 0; k < MAX_CH; k++) armed[k] = 1'b0;
    while (watching) begin
      bit run;
      env.wait_cycles(1);
      c++;
      run = env.oif.seq_ctrl.run === 1'b1;

      // New start
      if (run && !run_prev) begin
        starts++;
        start = c;
        written_from = -1;
        for (int k = 0; k < env.num_ch; k++) begin
          armed[k] = 1'b1;
          allon_seen[k] = 1'b0;
          width[k] = 0;
        end
      end
      if (!run && run_prev) begin
        for (int k = 0; k < env.num_ch; k++) if (width[k] == 0) armed[k] = 1'b0;
      end
      run_prev = run;

      // Words written since the start, as a running maximum per cycle
      for (int k = 0; k < env.num_ch; k++) begin
        int previous;
        previous = (c > start) ? fresh_max[int'((c - 1) % RING)][k] : 0;
        if (written_from >= 0 && c >= written_from && int'(env.oif.chan_duty[k]) > previous) begin
          previous = int'(env.oif.chan_duty[k]);
        end
        fresh_max[int'(c % RING)][k] = previous;
      end
      if (run && written_from < 0 && env.oif.duty_s6.valid === 1'b1) written_from = c + 1;

      // First high interval of every channel
      for (int k = 0; k < env.num_ch; k++) begin
        bit high;
        if (!armed[k]) continue;
        if (env.oif.trans_ctrl.allon === 1'b1) allon_seen[k] = 1'b1;
        high = env.rif.pad_pwm_en[k] === 1'b1 && env.rif.pad_pwm[k] === 1'b1;
        if (high) begin
          if (width[k] == 0) rise[k] = c;
          width[k]++;
        end else if (width[k] > 0) begin
          reg_dpwm_t dpwm;
          longint period_start;
          int word;
          int bound;
          armed[k] = 1'b0;
          dpwm = env.regs.active[REG_DPWM];
          period_start = rise[k] - longint'(dpwm.dead_time) - 1;
          word = 0;
          if (period_start >= start && c - period_start < RING) begin
            word = fresh_max[int'(period_start % RING)][k];
          end
          bound = on_time_bound(word, dpwm);
          if (allon_seen[k]) begin
            excused++;
          end else begin
            checked++;
            if (width[k] - bound > worst_excess) worst_excess = width[k] - bound;
            sb.check(width[k] <= bound, "first_pulse_width", $sformatf(
                     "start %0d: channel %0d first pulse %0d cycles after run is %0d counts, word %0d allows %0d",
                     starts, k, rise[k] - start, width[k], word, bound));
          end
        end
      end
    end
  endtask

  virtual task run();
    watching = 1'b1;
    starts = 0;
    checked = 0;
    excused = 0;
    worst_excess = -1000;
    fork
      watch();
    join_none
    inner.run();
    watching = 1'b0;
    env.wait_cycles(2);
    sb.info("first_pulse_starts", real'(starts), "count");
    sb.info("first_pulse_checked", real'(checked), "count");
    sb.info("first_pulse_excused_allon", real'(excused), "count");
    sb.check(starts >= min_starts, "first_pulse_starts_seen", $sformatf(
             "%0d starts, expected at least %0d", starts, min_starts));
    sb.check(checked > 0, "first_pulse_any_checked", "no first pulse checked");
    sb.measure_max("first_pulse_excess_counts", real'(worst_excess), 0.0, "counts");
  endtask

endclass

function automatic tk_test tk_first_pulse_make(tk_env env);
  string which;
  tk_test_protect short_test;
  tk_test_restart restart_test;
  tk_test_first_pulse test;
  if (!$value$plusargs("first_case=%s", which)) which = "short";
  if (which == "restart") begin
    restart_test = new(env);
    test = new(env, restart_test, 2);
  end else begin
    // Reset start, three hiccup restarts and the restart after the latch is cleared
    short_test = new(env);
    test = new(env, short_test, 5);
  end
  return test;
endfunction
